Trinidad-NTB interface specification
====================================

The bridge joins two PCIe controllers, side A and side B, that share one clock. Each side looks to its host like an ordinary Type 0 endpoint function with a register BAR and two translated memory windows. A posted write that hits a window on side X leaves on side Y with a translated address and side Y's requester ID. Configuration requests and register accesses are answered by the bridge itself.

Everything below is written for one side X and its partner Y. It holds for both sides, and for both directions XY (A to B and B to A).

Ports
-----

Every port is synchronous to ``i_clk``. Side ports carry the prefix ``i_a_``/``o_a_`` or ``i_b_``/``o_b_``. The table lists side A; side B is identical.

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - the one clock of the block and of both controllers' transaction-layer interfaces (575 MHz)
   * - ``i_rst_n``
     - in
     - 1
     - global reset, synchronous, active low
   * - ``i_a_rx_tdata``
     - in
     - 512
     - RX stream data, controller to bridge
   * - ``i_a_rx_tkeep``
     - in
     - 64
     - RX byte enables, in groups of four
   * - ``i_a_rx_tlast``
     - in
     - 1
     - last beat of a TLP
   * - ``i_a_rx_tvalid``
     - in
     - 1
     - RX beat valid
   * - ``o_a_rx_tready``
     - out
     - 1
     - the bridge takes the RX beat
   * - ``o_a_tx_tdata``
     - out
     - 512
     - TX stream data, bridge to controller
   * - ``o_a_tx_tkeep``
     - out
     - 64
     - TX byte enables, in groups of four
   * - ``o_a_tx_tlast``
     - out
     - 1
     - last beat of a TLP
   * - ``o_a_tx_tvalid``
     - out
     - 1
     - TX beat valid
   * - ``i_a_tx_tready``
     - in
     - 1
     - the controller takes the TX beat
   * - ``o_a_np_grant``
     - out
     - 1
     - one pulse for each non-posted TLP the bridge can take on RX
   * - ``i_a_fc_ph_limit``
     - in
     - 12
     - far posted header credit limit, cumulative
   * - ``i_a_fc_pd_limit``
     - in
     - 16
     - far posted data credit limit, cumulative
   * - ``i_a_fc_nph_limit``
     - in
     - 12
     - far non-posted header credit limit
   * - ``i_a_fc_npd_limit``
     - in
     - 16
     - far non-posted data credit limit
   * - ``i_a_fc_cplh_limit``
     - in
     - 12
     - far completion header credit limit
   * - ``i_a_fc_cpld_limit``
     - in
     - 16
     - far completion data credit limit
   * - ``i_a_fc_ph_infinite`` and the five other ``_infinite`` inputs
     - in
     - 1 each
     - the matching limit is infinite and is not checked
   * - ``i_a_link_up``
     - in
     - 1
     - the side's link is up (data link layer active)
   * - ``i_a_hot_reset``
     - in
     - 1
     - the side's link is in hot reset
   * - ``i_a_flr``
     - in
     - 1
     - a function level reset of the side's function is in progress

The top-level parameters are listed below. The segment shift of a window is fixed at build time because a BAR's size must not change after enumeration.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``SEG_SHIFT_W0``
     - 20
     - window 0 segment size is 2^S bytes (20 to 36, 1 MB to 64 GB)
   * - ``SEG_SHIFT_W1``
     - 36
     - window 1 segment size
   * - ``VENDOR_ID``
     - 0xFEDC
     - Vendor ID of both functions, replaced by the integrator
   * - ``DEVICE_ID``
     - 0x0B01
     - Device ID of both functions

Stream format
-------------

A TLP is a run of beats ending with ``tlast``. Beat 0 carries only the header. Header DW *n* sits in ``tdata[32n+31:32n]`` with the bit layout of the PCIe specification, so the Fmt field is ``tdata[31:29]`` and the byte sent first on the wire is ``tdata[31:24]``. A 3 DW header leaves ``tdata[127:96]`` unused. The payload starts in beat 1. Payload DW *k* sits in beat ``1 + k/16`` at DW lane ``k mod 16``, and its bytes are in address order, so the byte at the lowest address of payload DW *k* is ``tdata[32(k mod 16)+7 : 32(k mod 16)]``. Translation between the 32-bit and 64-bit header forms therefore never moves the payload.

``tkeep`` is set for every valid DW, four bits at a time: 0x0FFF or 0xFFFF on the header beat and the payload DWs on later beats. On RX the bridge ignores ``tkeep`` and takes the payload size from the Length field. On TX the bridge drives ``tkeep`` as described.

On RX the controller delivers whole TLPs that passed its link checks, with ECRC already stripped, and may drop ``tvalid`` between beats of a TLP. On TX the bridge never drops ``tvalid`` inside a TLP, so every TLP leaves as back-to-back beats whenever ``tready`` is high.

Flow control and the non-posted grant
--------------------------------------

The credit inputs of side Y are the cumulative credit limits that side Y's link partner has advertised. The bridge keeps its own consumed counters, 12 bits for headers and 16 bits for data, and starts a TLP on TX Y only if, for every class the TLP uses, ``(limit - (consumed + needed)) mod 2^n <= 2^(n-1)``. A TLP needs one header credit and one data credit per 16 bytes of payload. A class whose ``_infinite`` input is set is not checked. The consumed counters hold, modulo their width, exactly the credits of the TLPs whose headers TX Y has taken, and they are cleared by the global reset. A link down or hot reset does not clear the consumed counters. The controller keeps its limits cumulative across it, and counts a TLP cut on TX as received, so it returns that TLP's credits. Limits may change in any cycle and only grow, modulo the counter width.

The RX stream has a single ready, so the bridge cannot let a posted write pass a non-posted TLP that it cannot take. The controller therefore holds non-posted TLPs back until it has a grant. Each pulse of ``o_np_grant`` allows one non-posted TLP on RX, and the controller counts pulses it has not used. Posted TLPs and completions need no grant and may pass held non-posted TLPs. A non-posted TLP sent without an unused grant is a protocol error of the controller. The bridge issues at most one pulse per cycle and never holds more than 32 grants unused. After the global reset it issues its 32 grants in the first cycles. A TLP with a TLP prefix or with a reserved Fmt and Type combination is sent without a grant and never uses one.

While side X's ``CONT_CTRL.ALL_ONES`` is set, the grants on RX X are also limited by an answer budget, so that the reads the bridge has taken can all be answered with all-ones data in bounded time (see Containment). The cost of a read is the number of beats of such an answer on TX X, ``ceil(B / M) + ceil(B / 64)``, where B is its Length in bytes (Length x 4, Length 0 meaning 4,096) and M is side X's Max_Payload_Size in bytes (128, or 256 for every larger code) as set by the configuration writes received on RX X before the read. A 4 KB read costs 80 at M = 256 and 96 at M = 128. The budget counts:

- every read forwarded through a window, at its cost, from its classification until its answer has been built and the first completion of the answer has started on TX X;
- every grant issued and not yet used, and every non-posted TLP received on it that the bridge has not yet classified, at the cost of a 4 KB read at side X's current M.

A request answered by the bridge itself (refused, BAR0 or configuration) costs nothing once classified. The bridge issues a grant only if the budget, with the new grant counted, stays at or below 900. Each grant pulse is decided in the cycle before it, with the ``ALL_ONES`` and M that side X holds in that cycle. When the bridge is idle the controller therefore holds 32 unused grants with ``ALL_ONES`` clear, and with it set 11 at M = 256 and 9 at M = 128 once the grants issued before it was set have been used. The cost is kept while ``ALL_ONES`` is clear too, but does not limit the grants then. Grants already issued are never taken back, so after ``ALL_ONES`` is set or M is lowered the budget may stand above 900, and no grant is issued until enough reads have been answered.

``o_rx_tready`` falls when the posted queue toward the far side is close to full, and for up to three cycles after a configuration write while it takes effect. It never waits on the far side for a non-posted TLP or a completion.

Request routing
---------------

Each TLP received on RX X is classified by its Fmt and Type and matched against side X's BARs. Exactly one outcome applies, checked in this order:

1. A malformed TLP is dropped and logged.
2. A TLP with an unsupported type is refused.
3. A Type 0 configuration request is answered by side X's configuration space.
4. A completion is handed to the tag tracker of the direction YX, which checks it against the reads that side X has forwarded for host Y (see Reads through a window).
5. A message is consumed.
6. A memory request that hits BAR0 is a register access.
7. A memory request that hits a window is forwarded to side Y after the checks of Windows.
8. Any other memory request is refused.

"Refused" means an Unsupported Request completion for a non-posted request and a drop for a posted one, logged in both cases. A memory request hits a BAR only while Memory Space Enable of side X is set, and while it is clear every memory request is refused with cause 4.

Windows
-------

BAR2/3 maps window 0 and BAR4/5 maps window 1. Both are 64-bit prefetchable BARs of 256 segments. With segment size 2^S, a window is 2^(S+8) bytes, the segment index of an address is ``address[S+7:S]`` and the translated address is ``{base[63:S], address[S-1:0]}`` where ``base`` is the segment's entry. There is no adder in the path.

A memory request that hits a window is forwarded when all of these hold, and otherwise refused with the cause of the first check that fails, in this order:

- the segment's entry is valid;
- the requester-ID table is disabled, or a valid entry holds the request's Requester ID;
- side Y's Bus Master Enable is set.

Memory writes and memory reads are forwarded. Every other request type is refused as unsupported (see Errors) before the window checks.

A forwarded posted write leaves on TX Y with:

- a 3 DW header if the translated address is below 4 GB and a 4 DW header otherwise;
- Requester ID equal to side Y's own ID (captured bus and device, function 0) and Tag 0;
- Length, First and Last DW BE, TC, EP and the payload unchanged;
- Relaxed Ordering copied only if side Y's Enable Relaxed Ordering is set, No Snoop copied only if side Y's Enable No Snoop is set, ID-Based Ordering copied;
- TH, TD, LN and AT zero.

If side Y's Max_Payload_Size is 128 bytes and the write carries more than 128 bytes, it leaves as two TLPs. The first carries payload bytes 0 to 127 at the original address with the original First DW BE and a Last DW BE of 0xF. The second carries the rest at the DW address 128 bytes higher with a First DW BE of 0xF and the original Last DW BE. A second part of one DW instead has the original Last DW BE as its First DW BE and a Last DW BE of 0. The second part follows the first with no other posted write between them, and the write counts as delivered for ordering only when the header of its second part starts.

Posted writes are forwarded in the order they were received. A write is stored whole inside the bridge before its header leaves, so a malformed length never reaches side Y.

Reads through a window
----------------------

A memory read from host X that hits a window and passes the checks of Windows is forwarded to side Y as one or more read requests, called pieces, and answered to host X with completions built by the bridge once all of its data has arrived. Each direction has 128 proxy tags and a 64 KB completion buffer, one 512-byte slot per tag, so up to 128 pieces are outstanding per direction.

Pieces
~~~~~~

Let P be side Y's Max_Read_Request_Size in bytes (code 0 is 128, code 1 is 256, codes 2 and up are 512). A read is split at every address that is a multiple of P, so a read of up to 4 KB becomes at most 4,096 / P + 1 pieces, and an aligned read of P bytes or less is one piece. The pieces of one read leave on TX Y in address order, and no piece of a later read leaves before the last piece of an earlier one. Each piece is a memory read with:

- a 3 DW header if the translated address of the piece is below 4 GB and a 4 DW header otherwise;
- Requester ID equal to side Y's own ID and a Tag of 0 to 127 chosen by the bridge, or 0 to 31 while side Y's Extended Tag Field Enable is clear;
- the translated address and Length of its part of the read;
- First DW BE equal to the read's First DW BE for the first piece and 0xF otherwise, and Last DW BE equal to the read's Last DW BE for the last piece and 0xF otherwise. A piece of one DW carries the byte enables of that DW as its First DW BE (the read's First DW BE if it is the first piece, its Last DW BE if it is the last) and a Last DW BE of 0;
- TC and ID-Based Ordering copied, Relaxed Ordering copied only if side Y's Enable Relaxed Ordering is set, No Snoop copied only if side Y's Enable No Snoop is set, and TH, TD, EP and AT zero.

A piece needs a free tag. A read waits until each of its pieces has one, and later reads of the direction wait behind it. A tag is held until no completion for its piece can still arrive and its data is no longer needed: once its data has been read out for the answer (and for the read's first piece, once the answer has started on TX X), at once for a piece whose data an ended read no longer needs, and after the quarantine for a piece that timed out. The bridge never refuses a completion on RX for lack of space.

Tags in quarantine, or held after an FLR or an egress stall, can therefore hold back every read of a direction until they are freed, up to T + T/8 after a timeout and up to 2T + T/4 after such an event, where T is side X's ``CPL_TIMEOUT``. With side Y's Extended Tag Field Enable clear and a Max_Read_Request_Size of 128 bytes on side Y, a 4 KB read needs all 32 tags at once, so a single tag in quarantine holds it back. Host software must allow for this when it chooses T against its own completion timeout.

Completions from side Y
~~~~~~~~~~~~~~~~~~~~~~~

A completion received on RX Y is matched by its Tag against the pieces of direction XY. It is accepted when all of these hold:

- its Tag is a piece that is outstanding, and its Requester ID is side Y's own ID;
- it is a Cpl with status UR or CA, or a CplD with status SC;
- for a CplD, its Lower Address equals bits 6:0 of the next byte the piece expects, its Byte Count equals the bytes the piece still expects, including this completion, and its Length does not run past the last DW the piece expects.

The first byte a piece expects is its address with the offset of its First DW BE (offset 0 when the First DW BE is 0), and the bytes it expects are counted from its Length and byte enables as for any read (a piece of one DW with byte enables 0 expects one byte). A CplD delivers the bytes from its Lower Address to the end of its last DW, or to the end of the piece if that comes first, and the next completion of the piece must start at the following DW. A piece is complete when the bytes it expects reach zero.

A completion that fails a check, a CplLk or CplDLk, and a completion with any other status is unexpected. It is dropped, logged on side Y with cause 9 and counted in side Y's ``CNT_UNEXP_CPL``, and the piece it named waits for a correct completion or its timeout. A completion that passes the checks for a piece of a read that has already been ended (by an error status, a timeout of another piece or a containment event) is dropped without a log or count. For such a piece the Requester ID is not checked, because an FLR of side Y resets side Y's ID while the piece is still outstanding. A CplD whose Length and beat count disagree is dropped by RX Y and logged as malformed. If its Length or the TLP itself has at most one payload beat, this is found before its header is checked, and the piece ignores the completion. Otherwise the header has been checked first, and a piece that accepted it expects nothing more, so later completions for it are unexpected and the piece times out. The read gets one answer either way.

Answers to host X
~~~~~~~~~~~~~~~~~

A read whose pieces have all completed with SC is answered on TX X with CplD completions that split its data at addresses that are multiples of side X's Max_Payload_Size (128 or 256 bytes, codes above 256 bytes act as 256). The first completion runs from the read's first byte to the first such boundary after it. Each completion carries:

- status SC, Completer ID equal to side X's own ID, and the read's original Requester ID, Tag (10 bits), TC and attributes (Relaxed Ordering, No Snoop and ID-Based Ordering as received);
- Byte Count equal to the bytes of the read from this completion's first byte to the end, and Lower Address equal to bits 6:0 of the address of its first byte;
- Length equal to the DWs it covers, with the data of each DW as the far side returned it;
- EP set if any completion of any piece of the read was poisoned, and BCM zero.

If a piece completes with UR, the read is answered with one Cpl with status UR, and with CA for a piece that completes with CA. This Cpl carries the read's full Byte Count, the Lower Address of its first byte and Length 0. Completions for the read's other pieces are dropped without a log as they arrive, and each such piece frees its tag with the completion that ends it (its last part or an error status) or at the end of its own timeout and quarantine. Pieces of the read not yet sent when the error completion reaches the tag tracker are not sent. At most 10 pieces of the read are sent on TX Y after the error completion's header was taken on RX Y, and their completions are dropped the same way.

Completion timeout
~~~~~~~~~~~~~~~~~~

Side X's ``CPL_TIMEOUT`` holds T in microseconds, from 1 to 50,000. A piece that has not completed more than T and at most T + T/8 after its header was taken by TX Y times out. The window is counted in clock cycles, 575 per microsecond, and its upper end is rounded up to a whole cycle, so a piece times out after more than 575 T cycles and at most 9/8 of 575 T cycles rounded up (647 cycles at T = 1 us). The prescaler's eighth-microsecond ticks of 71 and 72 cycles can reach that rounded bound when T is not a multiple of 8. T is read when the piece's header is taken, with a lag of up to two cycles, so a piece whose header is taken 7 or more cycles after RX takes the last beat of a ``CPL_TIMEOUT`` write is timed with the new value, one taken 5 or fewer cycles after it with the old value, and one taken 6 cycles after it with either. The bridge times pieces with at most two values of T at once. While pieces with two values are outstanding, a piece sent after a third value is written is timed with the value in use before it, until every piece timed with one of the two values has completed or timed out. A timeout ends the read with one synthesized answer, chosen by side X's ``CONT_CTRL.ALL_ONES``:

- 0: one Cpl with status CA, the read's full Byte Count, the Lower Address of its first byte and Length 0;
- 1: CplD completions with status SC, split and filled in exactly as a real answer, with every data byte 0xFF and EP clear.

The mode is taken from ``CONT_CTRL.ALL_ONES`` when the answer leaves the completion queue toward TX X. That is before the answer waits for completion credit on TX X, so a change of ``ALL_ONES`` after that cycle is not used for it, even while it still waits for credit. The answer is offered on TX X at most 32 cycles after the timeout, plus one cycle for each other piece of the direction that timed out at the same wheel step, provided TX X is ready and has credit and no earlier answer is waiting.

The timed-out tag is held for one more period T (more than T, at most T + T/8) before it is used again, and a completion for it in that time is dropped as unexpected. Pieces of the read whose data had all arrived free their tags at once. The pieces still outstanding free theirs when their last completion arrives (dropped without a log) or when they time out in turn, which quarantines them too.

The protocol models (Protocol models, Decisions and Findings) fixed these rules for the tag tracker:

- The tag of a piece answered with UR or CA stays held until the error completion has been sent toward the requester, so the completion queue of one entry per tag never overflows and completions are never refused on RX.
- A completion timeout that is due for a tag is dropped when the tag leaves the issued, partly arrived or orphaned states in the same cycle, so a reused tag never inherits an expiry.
- A piece issued in the cycle its read is ended (by a far error, a timeout or an event) is orphaned, and its completion is dropped without a log.
- An orphaned tag, or a tag held after an FLR, is freed by the last part of its piece, not by the first part that arrives.

Configuration space
-------------------

Each side answers Type 0 configuration reads and writes of function 0 with a successful completion. A request to another function number gets an Unsupported Request completion. Every Type 0 configuration write to function 0 that is applied captures the Bus and Device Number from its header, and the function's ID ``{bus, device, 0}`` is used as Completer ID and as Requester ID of everything the side sends. A TLP carries the ID that the side holds when its header is built. For a forwarded write, a read (for all of its pieces), a completion from the bridge and an error message, that is when the egress takes it from its queue, before it waits for credit. An answer to a read takes the ID when the tag tracker starts splitting it into completions, and an MSI-X write when its header is built (see Doorbells, scratchpads and MSI-X). A TLP built after a configuration write changed the Bus or Device Number therefore carries the new ID, as does the completion of that write itself, and one built before a function reset of its side carries the ID from before it. The completions behind an Initiate Function Level Reset are the exception (see Containment). Registers not listed read as zero and ignore writes. The extended space (0x100 and up) reads as zero. Byte enables select the bytes written. Reads return the whole DW.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - offset
     - register
     - content
   * - 0x00
     - Vendor ID, Device ID
     - ``VENDOR_ID``, ``DEVICE_ID``
   * - 0x04
     - Command, Status
     - Command: Memory Space Enable (bit 1), Bus Master Enable (2), Parity Error Response (6), SERR# Enable (8) and Interrupt Disable (10) are RW. Status: Capabilities List (bit 20 of the DW) reads 1, Signaled Target Abort (27) and Signaled System Error (30) are RW1C.
   * - 0x08
     - Revision, Class Code
     - revision 0x01, class 0x068000 (other bridge)
   * - 0x0C
     - Header Type
     - 0x00, single function
   * - 0x10, 0x14
     - BAR0/1
     - 64-bit memory, not prefetchable, 16 KB, register file and MSI-X
   * - 0x18, 0x1C
     - BAR2/3
     - 64-bit memory, prefetchable, 2^(SEG_SHIFT_W0+8) bytes, window 0
   * - 0x20, 0x24
     - BAR4/5
     - 64-bit memory, prefetchable, 2^(SEG_SHIFT_W1+8) bytes, window 1
   * - 0x2C
     - Subsystem Vendor ID, Subsystem ID
     - ``VENDOR_ID``, ``DEVICE_ID``
   * - 0x34
     - Capabilities Pointer
     - 0x40
   * - 0x3C
     - Interrupt Line, Interrupt Pin
     - Interrupt Line RW (reset 0), Interrupt Pin 0 (no INTx)
   * - 0x40
     - Power Management capability
     - ID 0x01, next 0x50, PMC version 3. PMCSR Power State (bits 1:0) RW with D0 and D3hot only, No_Soft_Reset reads 1.
   * - 0x50
     - MSI-X capability
     - ID 0x11, next 0x70, Table Size 31 (32 vectors), Function Mask (bit 30 of the DW) and MSI-X Enable (bit 31) RW. Table at BAR0 offset 0x3000, PBA at BAR0 offset 0x3800 (BIR 0 for both).
   * - 0x70
     - PCI Express capability
     - ID 0x10, next 0x00, version 2, Endpoint.
   * - 0x74
     - Device Capabilities
     - Max_Payload_Size Supported 256 bytes (001b), Extended Tag Field Supported, Function Level Reset Capability.
   * - 0x78
     - Device Control, Device Status
     - Control: Correctable, Non-Fatal, Fatal and Unsupported Request Reporting Enables (bits 3:0), Enable Relaxed Ordering (4, reset 1), Max_Payload_Size (7:5, reset 000b), Extended Tag Field Enable (8), Enable No Snoop (11, reset 1), Max_Read_Request_Size (14:12, reset 010b), Initiate Function Level Reset (15, reads 0). Status: Correctable, Non-Fatal, Fatal and Unsupported Request Detected (bits 19:16 of the DW) are RW1C, Transactions Pending (21) is RO and reads 1 while a piece that this side has sent for a read of the other host is outstanding, from the cycle TX takes its header until its last completion has arrived or it has timed out, leaving out pieces sent before the side's last function reset.
   * - 0x7C
     - Link Capabilities
     - Max Link Speed 5 (32 GT/s), Max Link Width 8
   * - 0x80
     - Link Control, Link Status
     - Link Control reads 0. Link Status: Current Link Speed 5, Negotiated Link Width 8.
   * - 0x94
     - Device Capabilities 2
     - 0
   * - 0x98
     - Device Control 2
     - 0

BAR sizing follows the PCIe rules. The writable bits of a BAR are its address bits at and above its size, so writing all ones and reading back gives the size. A Max_Payload_Size or Max_Read_Request_Size code above 256 bytes acts as 256 bytes in the payload check and in the split of writes.

A configuration write takes effect 5 cycles after RX takes its last beat, before the next TLP received on the same side is decoded. A configuration write to side X's registers and a TLP received on side Y in the same or a nearby cycle may meet either value of the register, so that order is free.

BAR0 register map
-----------------

BAR0 is 16 KB. Accesses of one or two DWs are supported. A DW is written only if all four of its byte enables are set, so partial writes are ignored. A read returns whole DWs. Offsets not listed read as zero and ignore writes. A read longer than two DWs gets a Completer Abort, and a longer write is dropped, both logged. A poisoned write is dropped and logged. A BAR0 write takes effect 5 cycles after RX takes its last beat in the general block and in ``CONT_CTRL.ALL_ONES``, ``CPL_TIMEOUT`` and ``STALL_TIMEOUT``, 6 cycles after it in the message block and the MSI-X table, and 3 cycles after it in the segment and requester-ID tables. A BAR0 read returns every DW with each BAR0 write that RX took before it already applied.

Bits not listed in a BAR0 register read as zero and ignore writes. Each side has its own BAR0. The containment block is bridge-wide and has the same content in both, except where a field is marked per side.

General block
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - offset
     - name
     - access
     - content
   * - 0x000
     - ``ID``
     - RO
     - 0x544E4201
   * - 0x004
     - ``WINDOWS``
     - RO
     - bits 5:0 segment shift of window 0, bits 13:8 segment shift of window 1
   * - 0x008
     - ``SIDE``
     - RO
     - bit 0 is 0 on side A and 1 on side B
   * - 0x020
     - ``ERR_CAUSE``
     - RW1C
     - bit 31 valid, bits 3:0 cause of the first logged error (codes below). Writing 1 to bit 31 clears it and re-arms the log.
   * - 0x024 to 0x030
     - ``ERR_HDR0`` to ``ERR_HDR3``
     - RO
     - header DWs 0 to 3 of the first logged error, held while ``ERR_CAUSE`` is valid
   * - 0x040
     - ``CNT_MALFORMED``
     - WC
     - malformed TLPs received
   * - 0x044
     - ``CNT_REFUSED``
     - WC
     - TLPs logged with causes 2 to 8, 10 and 11 (refused requests, TLPs with a prefix and poisoned requests to configuration space or BAR0), other than posted writes dropped for an invalid segment
   * - 0x048
     - ``CNT_SEG_DROP``
     - WC
     - posted writes dropped because their segment was invalid
   * - 0x04C
     - ``CNT_UNEXP_CPL``
     - WC
     - unexpected completions received on this side and dropped

WC counters are 32 bits, read without side effects, saturate at all ones and are cleared by any write to them. ``ERR_HDR3`` reads 0 when the logged TLP has a 3 DW header (a TLP with a prefix is logged as the four DWs received in its first beat), and clearing the log clears ``ERR_HDR0`` to ``ERR_HDR3`` too.

.. list-table:: Error cause codes
   :header-rows: 1

   * - code
     - cause
   * - 1
     - malformed TLP
   * - 2
     - unsupported type
   * - 3
     - no BAR hit
   * - 4
     - Memory Space Enable clear
   * - 5
     - requester-ID table miss
   * - 6
     - invalid segment
   * - 7
     - BAR0 access longer than 2 DW
   * - 8
     - poisoned request to configuration space or BAR0
   * - 9
     - unexpected completion
   * - 10
     - Bus Master Enable of the far side clear
   * - 11
     - configuration request to a function other than 0
   * - 12
     - reserved, not raised

Containment block
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - offset
     - name
     - access
     - content
   * - 0x100
     - ``CONT_STATUS``
     - RO
     - bit 0 contained, bit 1 flush finished, bit 2 side A armed, bit 3 side B armed, bit 4 side A in reset, bit 5 side B in reset
   * - 0x104
     - ``CONT_CTRL``
     - RW, per side
     - bit 0 ARM (write 1 to arm this side, reads 0), bit 8 ALL_ONES (0: synthesized responses to this side's reads are Completer Aborts, 1: all-ones data), reset 0
   * - 0x108
     - ``CONT_CAUSE``
     - RW1C
     - bit 31 valid, bit 30 ``CONT_HDR`` holds a header, bit 8 failed side (0 A, 1 B), bits 2:0 event code (see Containment). Writing 1 to bit 31 clears the record.
   * - 0x110 to 0x11C
     - ``CONT_HDR0`` to ``CONT_HDR3``
     - RO
     - header of the first TLP dropped or answered at ingress because of containment, held while ``CONT_CAUSE`` bit 30 is set, and 0 while it is clear
   * - 0x120
     - ``CONT_DROPPED``
     - WC
     - posted writes dropped by containment, both directions
   * - 0x140
     - ``CPL_TIMEOUT``
     - RW, per side
     - bits 15:0 completion timeout T in microseconds for this side's reads, 1 to 50,000, reset 50,000. Values outside the range are clamped.
   * - 0x144
     - ``STALL_TIMEOUT``
     - RW, per side
     - bits 15:0 time in microseconds after which a TLP blocked at this side's egress is a containment event, 0 disables, reset 0

Message block
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - offset
     - name
     - access
     - content
   * - 0x200
     - ``DB_STATUS``
     - RW1C
     - doorbells rung by the peer
   * - 0x204
     - ``DB_MASK``
     - RW
     - 1 masks a doorbell's interrupt, reset all ones
   * - 0x210
     - ``PEER_DB_SET``
     - WO
     - writing 1 to bit *n* rings the peer's doorbell *n*. Reads 0.
   * - 0x214
     - ``EVENT_VECTOR``
     - RW
     - bits 4:0 MSI-X vector raised on a containment event, reset 31
   * - 0x240 to 0x27C
     - ``SPAD0`` to ``SPAD15``
     - RW
     - local scratchpads, reset 0
   * - 0x280 to 0x2BC
     - ``PEER_SPAD0`` to ``PEER_SPAD15``
     - WO
     - writing sets the peer's scratchpad *n*. Reads 0.

A peer doorbell or scratchpad write travels the posted queue toward the peer and is applied when it reaches the head, after every earlier posted write of the same direction has started on the peer's TX.

Segment tables
~~~~~~~~~~~~~~

Window 0's table starts at 0x1000 and window 1's at 0x1800. Entry *n* is at ``table + 8n``.

.. list-table::
   :header-rows: 1
   :widths: 10 8 82

   * - DW
     - access
     - content
   * - 0
     - RW
     - bit 0 VALID, bits 31:20 base address bits 31:20, bits 19:1 read 0
   * - 1
     - RW
     - base address bits 63:32

Base bits below the window's segment shift are stored and read back but not used. VALID is cleared by the global reset and by side X's function reset. The base bits are not reset, so an entry must be written before it is made valid, or in the same two-DW write.

A table write that reaches the tables in the cycle of the side's function reset is lost. A table write is ordered with the lookups of the same RX stream. Every TLP received on side X before the write uses the old entry, and every TLP after it uses the new one, whatever the cycle spacing.

Requester-ID table
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 22 8 55

   * - offset
     - name
     - access
     - content
   * - 0x2000 + 4n
     - ``RID_ENTRY0`` to ``RID_ENTRY31``
     - RW
     - bit 31 VALID, bits 15:0 Requester ID
   * - 0x2080
     - ``RID_CTRL``
     - RW
     - bit 0 ENABLE, reset 0

While ENABLE is set, a window request whose Requester ID matches no valid entry is refused. The table follows the same ordering rule as the segment tables, and is cleared by the global reset and by side X's function reset.

MSI-X table and PBA
~~~~~~~~~~~~~~~~~~~

The table at 0x3000 has 32 entries of 16 bytes: Message Address low (DW 0, bits 1:0 read 0), Message Address high (DW 1), Message Data (DW 2) and Vector Control (DW 3, bit 0 Mask, reset 1). Address and data reset to 0. The PBA at 0x3800 is one read-only DW, and 0x3804 reads 0. Doorbell *n* raises vector *n*.

Doorbells, scratchpads and MSI-X
--------------------------------

Host X rings doorbell *n* of side Y by writing 1 to bit *n* of ``PEER_DB_SET`` in side X's BAR0, and writes scratchpad *n* of side Y through ``PEER_SPADn``. Such a write is a peer write. It takes its place among the posted writes from side X toward side Y. It is committed when it reaches the head of that queue once every earlier posted write from side X has started on TX Y, and it is applied on side Y after the last beats of those writes have left on TX Y, so a read by host Y before then returns the old value. An event after the commit does not drop it, but an event of side Y leaves side Y's registers unchanged. A peer write is never forwarded on a TX and uses no credit. A BAR0 write of one or two DWs is a peer write if any of its DWs is a peer register, and then only its peer DWs are applied, so a two-DW write that also covers a local register leaves that register unchanged. A peer write is counted as a posted write for ordering and for containment.

Applying ``PEER_DB_SET`` sets the given bits of side Y's ``DB_STATUS``. For each bit *n* that goes from 0 to 1 with ``DB_MASK`` bit *n* clear, vector *n* is raised. A bit already set raises nothing. Host Y clears bits by writing 1 to them in ``DB_STATUS``, and a bit set and cleared in one cycle stays set. ``DB_MASK`` only stops the interrupt, so a masked bit is still set in ``DB_STATUS`` and raises nothing when it is unmasked later.

A raised vector *n* is sent if MSI-X Enable is set, Function Mask is clear and the Mask bit of entry *n* is clear. Otherwise PBA bit *n* is set. Whenever a PBA bit is set and its vector may be sent, the bit is cleared and the vector is sent. A vector raised again while it is waiting to be sent or pending in the PBA is sent once. A vector raised in the cycle its write starts on TX, or in the cycle before, is sent again after it. The masks are checked until the egress takes the vector. The egress takes it as soon as fewer than two MSI-X writes wait there, at the earliest 4 cycles after it is raised, and before it waits for posted credit. Its header is built in the cycle before the egress can take it. A vector taken in the cycle its mask is set, or earlier, is therefore still sent, and a vector raised while TX Y has no posted credit is sent with the entry's address and data of that time, even if the entry is masked or rewritten while it waits.

An MSI-X write is a memory write of one DW leaving on TX Y with the entry's address and data as they are when its header is built, a 3 DW header if the address is below 4 GB and a 4 DW header otherwise, side Y's ID as Requester ID, Tag 0, TC 0, attributes 0, First DW BE 0xF and Last DW BE 0. A vector raised by a peer write is sent after every posted write that was received on RX X before that peer write has started on TX Y. MSI-X writes are not ordered against completions or error messages, and vectors raised together leave lowest first. They use posted credit like any write.

The containment event raises ``EVENT_VECTOR`` on the live side, by the same rules.

A function reset of side Y clears its doorbells, masks, scratchpads, MSI-X table, PBA and the vectors waiting to be sent.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 35 25 25 15

   * - case
     - non-posted
     - posted
     - cause
   * - malformed: payload over side X's Max_Payload_Size, a memory request crossing a 4 KB boundary, Length and beat count disagreeing, a length of more than 1 DW or a Last DW BE other than 0 in a configuration request, Length above 1 with a zero First or Last DW BE, Length 1 with a nonzero Last DW BE, a reserved Fmt and Type combination
     - dropped, logged
     - dropped, logged
     - 1
   * - unsupported type: I/O, locked read, AtomicOps, Type 1 configuration, a TLP prefix, a nonzero AT field
     - UR completion, logged
     - dropped, logged
     - 2
   * - no BAR hit, or Memory Space Enable clear
     - UR completion, logged
     - dropped, logged
     - 3, 4
   * - requester-ID table miss
     - UR completion, logged
     - dropped, logged
     - 5
   * - invalid segment
     - UR completion, logged
     - dropped, logged, counted in ``CNT_SEG_DROP``
     - 6
   * - BAR0 access longer than 2 DW
     - CA completion, logged
     - dropped, logged
     - 7
   * - poisoned request to configuration space or BAR0
     - UR completion, logged, nothing applied
     - dropped, logged, nothing applied
     - 8
   * - poisoned write through a window
     - n/a
     - forwarded with EP
     - none
   * - far side's Bus Master Enable clear
     - UR completion, logged
     - dropped, logged
     - 10
   * - configuration request to a function other than 0
     - UR completion, logged
     - n/a
     - 11
   * - completion with no outstanding read
     - n/a
     - dropped, logged
     - 9

A TLP with TLP prefixes has no reliable header position, so it is dropped and logged with cause 2 whatever its type. A nonzero AT field is checked only in memory requests, because it is reserved elsewhere. EP is acted on only in TLPs with data. A configuration request to a function other than 0 gives cause 11 even if poisoned, and a BAR0 access longer than 2 DW gives cause 7 even if poisoned. A memory request with a 4 DW header and an address below 4 GB is accepted. Messages from the host are consumed without a log. "Logged" means the cause and header are captured in ``ERR_CAUSE`` and ``ERR_HDR`` if the log is empty, and the matching counter is incremented.

Each logged error also sets Device Status bits and may send an error message to the host of side X. The three messages are ERR_COR, ERR_NONFATAL and ERR_FATAL, each sent at most once while it is pending on TX X, as a 4 DW message routed to the Root Complex with the side's ID as Requester ID, Tag 0, TC 0 and attributes 0.

.. list-table::
   :header-rows: 1

   * - causes
     - Device Status
     - message, when
   * - 1
     - Fatal Error Detected
     - ERR_FATAL, if Fatal Reporting Enable or SERR# Enable is set
   * - 2 to 8, 10, 11
     - Non-Fatal Error Detected (and Unsupported Request Detected unless the cause is 7)
     - ERR_NONFATAL, if Non-Fatal Reporting Enable or SERR# Enable is set, and for the UR causes also Unsupported Request Reporting Enable
   * - 9
     - Correctable Error Detected
     - ERR_COR, if Correctable Reporting Enable is set

Cause 7 also sets Signaled Target Abort, and every ERR_FATAL or ERR_NONFATAL sent sets Signaled System Error if SERR# Enable is set. Messages leave in the order their errors were raised. An error of a kind whose message is being sent in the same cycle queues a new message.

Completions from the bridge
---------------------------

Every completion that side X sends for its own configuration space or BAR0 carries side X's ID as Completer ID and the request's Requester ID, Tag (10 bits), TC and attributes.

.. list-table::
   :header-rows: 1

   * - request
     - completion
     - Length
     - Byte Count
     - Lower Address
   * - configuration read
     - CplD, SC
     - 1
     - 4
     - 0
   * - configuration write
     - Cpl, SC
     - 0
     - 4
     - 0
   * - BAR0 read
     - CplD, SC
     - request Length
     - from Length and byte enables
     - address bits 6:2 and the first enabled byte
   * - refused memory read
     - Cpl, UR or CA
     - 0
     - from Length and byte enables
     - address bits 6:2 and the first enabled byte
   * - refused locked memory read
     - CplLk, UR
     - 0
     - from Length and byte enables
     - address bits 6:2 and the first enabled byte
   * - refused AtomicOp
     - Cpl, UR
     - 0
     - operand size (Length x 4, or Length x 2 for CAS)
     - 0
   * - refused other request
     - Cpl, UR
     - 0
     - 4
     - 0

Reset
-----

``i_rst_n`` resets the whole block. While it is low, ``o_rx_tready``, ``o_tx_tvalid`` and ``o_np_grant`` are low on both sides. Every register returns to its reset value, the queues are emptied, the consumed credit counters are cleared, the segment VALID bits and the requester-ID table are cleared and the error logs and counters are cleared. Segment base bits are not reset. The bridge leaves the global reset armed (not contained). A TLP presented on RX in the first cycle after the reset is released is taken (possibly after some cycles of low ready) and handled like any other.

Side X is in function reset while ``i_link_up`` is low, while ``i_hot_reset`` or ``i_flr`` is high, and for 16 cycles after an Initiate Function Level Reset or an egress stall of side X starts it. A function reset resets side X's configuration space, BAR0 registers (the general block, ``CONT_CTRL``, ``CPL_TIMEOUT``, ``STALL_TIMEOUT``, the message block, the MSI-X table and PBA), segment VALID bits and requester-ID table, and holds ``o_rx_tready`` low and ``o_np_grant`` quiet until it ends. The bridge-wide part of the containment block (``CONT_STATUS``, ``CONT_CAUSE``, ``CONT_HDR``, ``CONT_DROPPED``) is not reset by it. The controller forgets the grants it has not used when a function reset of its side begins, and the bridge issues them again after it ends, so the controller must not send a non-posted TLP on a grant received before the reset. A function reset that an egress stall starts is not seen at the ports and does not make the controller forget its grants. The bridge keeps counting them, so the controller may use them after that reset ends, unless side X's link goes down or a hot reset or FLR of side X comes while it lasts, in which case the grants are forgotten as at the start of any other function reset. A TLP presented on RX X in the first cycle after the function reset ends is handled like any other.

The function reset of a side that never had its link up since the global reset is not a containment event, so a side may come up after the other and traffic toward it waits in the queues.

Containment
-----------

Containment keeps one host from ever hanging on, or being written by, a partner that failed. The bridge is either armed, when traffic crosses normally, or contained, when no window traffic crosses in either direction.

Events
~~~~~~

An event of side X is one of these, with its code in ``CONT_CAUSE``:

.. list-table::
   :header-rows: 1

   * - code
     - event
     - tags of the live side's reads
   * - 1
     - ``i_link_up`` of side X falls
     - freed at once
   * - 2
     - ``i_hot_reset`` of side X rises
     - freed at once
   * - 3
     - ``i_flr`` of side X rises
     - held until completion or timeout
   * - 4
     - Initiate Function Level Reset written to 1 on side X, once the completion of that configuration write has started on TX X
     - held until completion or timeout
   * - 5
     - egress stall of side X: while ``i_link_up`` is high, a TLP has waited at side X's egress for more than ``STALL_TIMEOUT`` microseconds (and at most one microsecond more) and TX X has taken no TLP header in that time (the wait is described below)
     - held until completion or timeout

An event is acted on two cycles after its input changes (for codes 4 and 5, one cycle after the condition arises). A TLP received before the event is still in the receive pipeline if it has not left it before the cycle the event is acted on. A TLP leaves the receive pipeline 3 cycles after RX takes its last beat if it has two or more payload beats, 4 cycles after if it has one and 5 cycles after if it has none, or later if it waits behind a configuration write. A completion leaves it when its header reaches the tag tracker with its first payload beat, 3 cycles after RX takes that beat, or 4 cycles after RX takes the header beat of a completion without data. Whether a TLP has left it decides whether a posted write of the failed side is counted in ``CONT_DROPPED``, whether a window TLP of the live side is handled at ingress (and can be recorded in ``CONT_HDR``) and whether a completion is discarded on a link down or hot reset. "Started" below means that the TLP's header has been taken by its TX before that cycle, or that the egress had already chosen it as the next TLP of its TX. On a TX with nothing on its port, a chosen TLP's header is presented two cycles after the choice, so it can start as late as the cycle after the event is acted on. A TLP has begun once its header is presented on the port (``tvalid`` high), whether or not ``tready`` has taken it. A TLP that has begun is always finished. Behind it, on each TX, at most one TLP not yet begun is still sent after the event while ``tready`` is high, and at most two while TX holds ``tready`` low, because one header can wait in the TX register slice behind the TLP on the port and the egress has already chosen the next (none on a failed side's TX after a link down or hot reset, where the TLP on the port is cut too). Several events of one side in one cycle count as the one with the lowest code. Side X is then the failed side and side Y the live side. Events of both sides in one cycle fail both, and side A's is recorded first. An event while the bridge is already contained is handled the same way and keeps the bridge contained.

On every event:

- The bridge becomes contained, and ``CONT_STATUS`` bits 2 and 3 (armed) are cleared.
- Every posted write in either direction whose header has not started on its TX is dropped and counted in ``CONT_DROPPED``. This includes doorbell and scratchpad writes toward the peer. A write split in two for a far Max_Payload_Size of 128 whose first part has started sends its second part if its destination is live and is dropped and counted if its destination failed.
- Every read received on the failed side and not yet answered is dropped. Its pieces already sent are orphaned, so their completions are dropped without a log when they arrive.
- Every read received on the live side whose first completion toward its host has not started gets one synthesized response from the live side, a Completer Abort or all-ones data as its ``CONT_CTRL.ALL_ONES`` selects, even if all its data has arrived. A read whose first completion has started finishes with its real data. Once the first piece of a read has been sent, only the tag tracker answers the read, and its pieces not yet sent are never sent.
- Completions, local completions, error messages and MSI-X writes toward the failed side that have not started on its TX are dropped, except the completions owed to requests behind an Initiate Function Level Reset (below). An Initiate Function Level Reset starts only after the completion of its own configuration write has started, so that completion is always sent.
- On codes 1 and 2 the failed side's TX stops at once, and a TLP in the middle of its beats is cut short (its controller discards it, as for any TLP in flight when its link resets). Completions still in the failed side's receive pipeline are discarded without a log. On codes 3 and 4 the failed side's TX stops once the TLPs that had started are sent, and on code 5 once the TLPs that an egress stall finishes are sent, as described below. On codes 3 to 5, on RX the remaining beats of a TLP interrupted by the reset are discarded through ``tlast`` before a new header is parsed.
- TLPs received on the failed side before its function reset ended, and not yet handled, are discarded without a response, except the configuration requests behind an Initiate Function Level Reset (below). Posted writes discarded this way from the failed side's receive pipeline are not counted in ``CONT_DROPPED``, while those already queued are.
- Window traffic received on the live side while contained, or received before the event and still in the receive pipeline, is handled at ingress: a posted write (or doorbell or scratchpad write toward the peer) is dropped and counted in ``CONT_DROPPED``, and a read gets the synthesized response. RX of the live side takes such traffic whether or not TX of the failed side takes beats, because the writes the event dropped leave the queues toward the failed side without waiting for the TLP on its port. Configuration requests and BAR0 accesses are handled normally on both sides. Containment comes before the checks of Windows, so such a request is dropped or answered this way even if its segment is invalid or side Y's Bus Master Enable is clear (as it is during side Y's function reset), and it is not logged with a window cause.
- The live side gets an MSI-X write on its ``EVENT_VECTOR`` (see Doorbells, scratchpads and MSI-X). No interrupt is raised when both sides failed.

Requests behind an Initiate Function Level Reset are the TLPs taken on RX X after the configuration write that set Initiate Function Level Reset and before the function reset it starts. The last of them can be taken in the cycle after that write's completion starts on TX X, because RX X ready is low from the next cycle on. They are handled as follows:

- Every configuration request among them is completed after the reset has ended, in the order received and with the Completer ID that side X had before the reset. A second Initiate Function Level Reset write is one of them, so it starts no reset of its own.
- A BAR0 read or a refused non-posted request among them is completed the same way if it had left the receive pipeline before the reset began, and is otherwise discarded without a response. A host should therefore not send one behind an Initiate Function Level Reset write.
- None of these completions is sent before the reset has ended.
- Nothing that such a request does outlasts the reset. A configuration write or BAR0 write is applied before the reset begins or not at all, and a configuration read returns the register either as it was before the reset or as the reset left it. Only errors of requests handled before the reset are logged, and the reset clears that log.
- A configuration request still in the receive pipeline when the reset begins is held there without its payload and is handled after the reset, ahead of any TLP taken after it. Its Length is not checked against its beats.

Another event of side X (a link down, hot reset, FLR or egress stall) before one of these completions has started drops it with the rest.

On an egress stall of side X, TX X finishes the TLP on its port. If the beat on the port is the last of its TLP, or TX X presents no beat, the TLP chosen to follow it is sent too, because its header has already entered the egress's output register. Every other TLP at side X's egress is dropped, including one chosen to follow a TLP whose middle beat is on the port. A posted write dropped this way is counted in ``CONT_DROPPED``, and completions, local completions, error messages and MSI-X writes are dropped as for any failed side. A read piece dropped this way keeps its tag until its timeout, counted from the event, and its quarantine have ended. TX X presents no other TLP until side X's function reset has ended.

The wait of an egress stall is counted from the later of the last TLP header taken by TX X and the cycle in which a TLP began to wait at side X's egress while none waited there before. A TLP waits there from the cycle it can be chosen for TX X until its header is taken, and a peer write toward side X waits there until it is applied. The wait does not begin while side X is in function reset or ``STALL_TIMEOUT`` is 0. A link that has been idle is therefore not reported on its first TLP, and a TLP held on the port in the middle of its beats, with nothing waiting behind it, raises no event. A TLP that reaches the egress later starts the wait.

The stall condition of side X is re-armed only after TX X takes a TLP header again, or after side X's link goes down. The end of the function reset that the stall started does not re-arm it, so a partner that stays stalled raises one event and not one after each function reset.

The event record is the first event's ``CONT_CAUSE`` and the header of the first TLP dropped or answered at ingress because of containment in ``CONT_HDR0`` to ``CONT_HDR3`` (DW 3 zero behind a 3 DW header). Writes dropped from the queues are counted but not logged. The record is kept until software writes 1 to ``CONT_CAUSE`` bit 31, which clears the cause and the header, and a later event is then recorded again. A header is recorded only while an event is, so a TLP handled at ingress while no event is recorded (after the global reset, or after a clear and before the next event) leaves ``CONT_HDR`` as it is. ``CONT_CAUSE`` bit 30 reads 1 when ``CONT_HDR`` holds a header.

Re-arm
~~~~~~

While contained, a write of 1 to ``CONT_CTRL.ARM`` on side X sets the armed bit of side X in ``CONT_STATUS``. The write is taken in the cycle RX X takes its last beat, and one taken before the cycle an event is acted on is lost (see Ordering). The bridge re-arms in the first cycle in which both armed bits are set, neither side is in function reset, both links are up and the flush has finished (``CONT_STATUS`` bit 1). The flush has finished when no window or peer TLP received before the latest event or while contained is left in the receive pipelines, the queues or the egress stages, and no synthesized response is still owed. Configuration and BAR0 accesses, which are served while contained, do not hold it open, except in the two cycles after their header beat is taken on RX, before their BAR is matched. On re-arm both armed bits clear. An arm write while armed has no effect. TLPs received before re-arm, even those still in a receive pipeline at re-arm, are handled as while contained, so no write accepted before the event is delivered after re-arm.

After an egress stall of side X, re-arm waits for the TLPs left to TX X (the TLP on its port, and the one that follows it as described above) to complete, because the partner takes their remaining beats, or for side X's link to go down, which cuts them. Every other TLP at side X's egress was dropped at the event, so nothing else there waits for TX X. The writes dropped behind that TLP are counted in ``CONT_DROPPED`` by the time the flush has finished.

Tags held after an FLR or an egress stall stay held across re-arm until their completion arrives (and is dropped) or their timeout and quarantine end.

Bound
~~~~~

Every outstanding read of the live side is answered within 1,000 cycles of the event, provided the live side's TX is ready and has completion credit. In Completer Abort mode every answer is one beat. In all-ones mode the answer budget of Flow control and the non-posted grant keeps the beats owed at or below 900.

The protocol models (Protocol models, Decisions and Findings) fixed these further rules:

- On a link down or hot reset of a side, completions still in that side's receive pipeline are discarded without a log, because the tags they answer are freed at once.
- The containment epoch advances at the event and again at re-arm, and every TLP is judged by the epoch stamped when its header was captured.
- A split write whose first part has started sends its second part if its destination is live, and is dropped and counted if its destination failed. Re-arm waits for it.

Ordering
--------

Posted writes received on RX X are sent on TX Y in the order they were received, none lost or duplicated, unless dropped as this document states. Local completions and error messages of side Y are not ordered against the writes from side X.

A piece of a read received on RX X starts on TX Y only after every posted write received on RX X before the read has started on TX Y, and for a write split in two, after its second part has started. A completion toward host X starts on TX X only after every posted write received on RX Y before the last far completion of its read has started on TX X, unless the read had Relaxed Ordering set. Such a completion is not held behind those writes, so it passes a write that waits for credit. A synthesized or error answer is not ordered against posted writes. Posted writes pass reads and completions that wait for credit, tags or earlier completions, so posted writes in one direction drain whenever posted credit is available. The completions of one read leave in address order. Local completions of one side leave in the order their requests were received, so a completion without data waits behind an earlier one that waits for data credit. ID-based ordering is not implemented.

Where two operations meet on one resource, the outcome is:

.. list-table::
   :header-rows: 1

   * - operations
     - outcome
   * - a segment table write and window writes on the same RX
     - TLPs before the table write use the old entry, TLPs after it use the new one
   * - a configuration write and the next TLP on the same RX
     - the next TLP is decoded with the new value
   * - side Y's Bus Master Enable cleared while writes from X are queued
     - writes decoded on RX X before the clear is applied are forwarded, later ones are refused
   * - a peer doorbell set and a local clear of the same bit
     - the order is free, and if both are applied in one cycle the bit stays set
   * - a peer scratchpad write and a local write of the same scratchpad
     - the order is free, and if both are applied in one cycle the peer write wins
   * - writes from both hosts to a bridge-wide register in one cycle
     - side A's write is applied first, then side B's
   * - writes from side A and from side B that reach the same far address
     - the two links are independent and the order is free
   * - a read and an earlier posted write from the same host to the same far address
     - the read returns the written data, because its pieces leave after the write
   * - answers to two reads of one host
     - free, an answer may pass an earlier read's answer
   * - a completion timeout and the last completion of the same piece in one cycle
     - the completion wins only if its check comes first, and the read gets exactly one answer either way
   * - an event and the last completion of a read in one cycle
     - the read gets the synthesized response, because its first completion has not started
   * - an event and the header of a TLP taken by TX in one cycle
     - the TLP has started and is sent whole, unless the event is a link down or hot reset of that TX's side
   * - an arm write taken on RX before the cycle an event is acted on
     - lost, on either side
   * - a clear of the event record (``CONT_CAUSE`` bit 31) and an event
     - a clear taken on RX before the cycle the event is acted on comes first, so the event is recorded, with the header of the first TLP handled at ingress from that cycle on
   * - a write to ``CONT_DROPPED`` and an event
     - a write taken on RX before the cycle the event is acted on comes first, so the writes dropped from that cycle on are counted
   * - a peer write and an event in one cycle
     - the peer write is applied if it had reached the head of its queue before that cycle, otherwise it is dropped and counted
