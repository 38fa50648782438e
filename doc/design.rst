Trinidad-NTB design notes
=========================

The bridge is symmetric. For each side X there is one receive pipeline (``tnb_rx`` with its table unit ``tnb_xlat``), one configuration and register unit (``tnb_cfg``), one message unit (``tnb_msg``) and one egress (``tnb_egr``). For each direction XY there is one ordering unit (``tnb_ord``) and one tag tracker (``tnb_npt``). One containment unit (``tnb_cont``) serves both sides. Every unit runs on the one clock and the one synchronous reset.

.. code-block:: text

             +---------------------- side A -----------------------+
   RX A ---> | tnb_rx A ---> tnb_ord AB ---------> tnb_egr B | ---> TX B
             |   |  ^                                  ^      |
             |   v  |                                  |      |
             | tnb_xlat A         tnb_cfg B -----------+      |
             |   |                                            |
             |   +---------> tnb_cfg A ----------> tnb_egr A  | ---> TX A
             +----------------------------------------------------+
   (side B is the mirror image: rx B, xlat B, ord BA, egr A, cfg B)

Receive pipeline
----------------

All TLPs of one RX stream travel one pipeline in arrival order, whether they are forwarded or answered locally. Table writes from BAR0 take effect at the lookup stage, so a rewrite applies to exactly the TLPs behind it.

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - work
   * - S0
     - rx
     - header beat registered. A TLP with payload waits here for its first payload beat.
   * - S1
     - rx
     - header and the first two payload DWs registered. Decode, BAR match, malformed and type checks, 4 KB check, segment index.
   * - S2
     - rx, xlat
     - segment SRAM read, VALID bit, requester-ID CAM. BAR0 table reads and writes.
   * - S3
     - rx
     - address substitution and final route. The first payload beat is written into the payload FIFO in this cycle, except for a one-beat write, whose beat is held one more cycle so that it is committed together with its header push in S4.
   * - S4
     - rx
     - header leaves for ord (posted window write, after its last payload beat is stored) or for cfg (everything answered locally).

The header enters S1 in the cycle its first payload beat is taken, so every payload beat is delayed by three register stages and reaches the payload FIFO exactly when its header's route is known in S3. Only a Length and beat count mismatch is found after S3, and the payload FIFO then rolls back to the last whole TLP. The S4 header of a forwarded write is pushed into the P header FIFO in the cycle its last payload beat is committed, or later if the header arrives later.

A configuration write stops S1 from taking the next TLP until cfg has applied it, so that the next TLP decodes with the new value. Configuration writes are rare and the cost is a few cycles.

``tnb_rx`` holds S0 and S1, the ready logic and the idle flag, and its submodules hold the rest:

- ``tnb_rx_beats``: the beat and Length state of the RX stream and the discard through ``tlast`` after a function reset.
- ``tnb_rx_route``: S1 decode (``tnb_rx_decode``), the S2 lookup, the S3 translation and route, and the arrival count.
- ``tnb_rx_output``: the payload delay, S4 and its outputs and drops, the payload paths (``tnb_rx_payload``) and the non-posted grant (``tnb_rx_grant``).

``o_rx_tready`` is registered. It is lowered when the free space in ord's header or payload FIFO, less the space that TLPs already in the pipeline may still take, falls below one maximum TLP.

The non-posted grant lives in rx (``tnb_rx_grant``). It keeps two counts, free NP queue entries and free local completion entries, both starting at 32, and grants only while both have room, so that a grant reserves one of each. At S4 a forwarded read returns its local entry, a read answered locally returns its NP entry and a malformed non-posted TLP returns both. ord returns an NP entry one cycle after it pops one, and cfg returns a local entry when the egress takes its completion. A function reset discards the TLPs in S0 to S4 and takes back the grants they used, together with a grant pulse that the reset hid at the port. rx counts them as they pass rather than decoding every stage in the reset cycle, which would put a popcount ahead of the take-back adders: S0 and S1 each flag a TLP sent on a grant (``uses_grant`` on the registered header, the same Fmt and Type rule as the S1 decode), and ``tnb_rx_grant`` counts the grants of S2 to S4 and of the held requests (``received_r``).

The controller's unused grants are handled by the cause of the reset:

- In a function reset that only an egress stall started, they are kept. ``o_fail_stall`` of cont comes with the event pulse, in the first cycle of the function reset that the stall starts, and ``tnb_rx_grant`` keeps the rule (``keep_r``) until the reset ends. The unclassified count keeps them, so they still hold their NP and local entries and, in all-ones mode, their 4 KB cost.
- In every other function reset they are taken back, and the unclassified count restarts from the held requests. A link reset or another event of the side during a stall reset also takes them back from that cycle on.

The configuration requests that rx holds through the reset of an Initiate FLR keep their grants. An event during the replay drops them and returns their grants.

In all-ones mode the grant also keeps to the answer budget of the interface specification (Flow control and the non-posted grant). ``tnb_rx_grant`` holds the total cost of the forwarded reads (14 bits, enough for 160 reads of 96 beats) and the count of grants whose TLP has not left S4. S3 computes the cost of every TLP for both MPS sizes, ``(n >> 4) + (n >> 5) + 2`` and ``(n >> 4) + (n >> 6) + 2`` with n = Length - 1 taken modulo 1,024, and S4 picks one with the current MPS. The cost travels with the read in ``np_desc_t.cost`` and in the ``npt_issue_t.cost`` of its first piece. ``tnb_npt_reads`` keeps it under the head tag, and ``tnb_npt`` XY hands it back on ``o_cost_release_valid`` and ``o_cost_release`` one cycle after the read is freed (its last tag released by the emission), at most once per cycle, to ``i_cost_release_valid`` and ``i_cost_release`` of rx X.

A classification moves the total and the unclassified count at the same edge, so their sum never dips below what is owed. The budget is sampled in two stages: the committed cost (the total plus the count times 80 or 96, a shift and a three-input add), then three compares of it against 900 less one to three worst cases. In the grant cycle the number of grants given in the two cycles since the sample selects one compare, so the cap is exact and no adder sits in the grant path. Grants wait for two cycles after an MPS change, while the sample and the reads classified since then may still carry the old size. A function reset clears the compares but not the committed cost, so the first sample after the reset already holds the grants kept through a stall reset. A release reaches the total one cycle after it arrives, and the grant pulse it allows leaves four cycles after it arrives. A grant stays in the unclassified count for about eight cycles (grant pulse, controller, S0 to S4), less than the 11.8 cycles between reads of the read target, so a read stream keeps about 80 reads of 512 bytes in flight in all-ones mode.

The P header free count that rx sees is the smaller of the free header entries and the free arrival numbers (63 less the unretired ones), so a run of writes dropped after S3 behind a stalled write can never wrap the numbering. A write that is already blocked by containment when it reaches S3 takes no number (Ordering stamps), so while the bridge is contained a write that waits on a stalled TX never holds the writes dropped at ingress behind it.

Unit interfaces
---------------

The types are in ``tnb_pkg``. All valid signals are single-cycle pushes unless the interface has a pop. Show-ahead interfaces present their head while valid is high and advance on pop.

rx to xlat
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``lookup_valid``, ``lookup_window``, ``lookup_index``, ``lookup_rid``
     - 1, 1, 8, 16
     - window lookup in S2
   * - ``table_valid``, ``table_write``, ``table_dw``, ``table_dw_en``, ``table_data``
     - 1, 1, 12, 2, 64
     - BAR0 access in S2, every BAR0 access is offered. ``table_dw`` is the BAR0 DW offset of the first DW.
   * - ``seg_valid``, ``seg_base``, ``rid_ok``
     - 1, 44, 1
     - lookup result, registered, in S3. ``seg_base`` is base bits 63:20.
   * - ``table_hit``, ``table_rdata``
     - 2, 64
     - per DW, whether the DW is a table register, and its read data, registered, in S3

rx to ord
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``p_hdr_valid``, ``p_hdr``
     - 1, ``p_desc_t``
     - push of a complete posted write
   * - ``pld_valid``, ``pld_data``, ``pld_commit``
     - 1, 512, 1
     - payload beat, with commit on the last beat of its TLP
   * - ``pld_abort``
     - 1
     - discard the beats written since the last commit (no beat in that cycle)
   * - ``p_hdr_free``, ``pld_free``
     - 6, 8
     - free header entries (or arrival numbers, if fewer) and free payload beats, counting uncommitted beats as used
   * - ``p_drop``
     - 1
     - a write numbered at S3 was dropped after S3 (Length mismatch, or blocked by an event while in S4)
   * - ``np_valid``, ``np_desc``
     - 1, ``np_desc_t``
     - push of a forwarded read at S4
   * - ``np_release``
     - 1
     - from ord, one NP entry popped

rx to cfg
~~~~~~~~~

``loc_valid`` and ``loc_req`` (``loc_req_t``) push one request per cycle at most, and cfg always takes it. ``loc_release`` from cfg pulses once per local completion popped by the egress. Received completions go to the tag tracker, so cfg sees only the malformed ones.

ord to egr
~~~~~~~~~~

``p_valid``, ``p_desc`` and ``p_pop`` show the head posted write. The egress pops it when it takes the write into its staging register. ``pld_valid``, ``pld_data`` and ``pld_pop`` show the payload beats in order, one pop per beat the egress takes toward TX. Payload beats count as used in ``pld_free`` until they are popped, and both free counts are exact for the current cycle. In the cycle after an event the egress pulses ``pld_trim`` with ``pld_owed``, the beats it still reads, and ord drops every beat behind them (Containment in the other units).

cfg to egr
~~~~~~~~~~

``cpl_valid``, ``cpl_tlp`` and ``cpl_pop`` show the head local completion. ``msg_valid``, ``msg_tlp`` and ``msg_pop`` show the head error message. Both are ``loc_tlp_t`` with a complete header and at most two payload DWs. The egress pops both when it takes the TLP into its staging, so one source can supply a TLP every cycle. cfg frees a message kind on ``msg_started``, in the cycle the message's header is taken by TX, because a message waiting in the egress is still pending.

cfg to other units
~~~~~~~~~~~~~~~~~~

``cfg_state`` (``cfg_state_t``) carries BAR bases, Memory Space and Bus Master Enable, MPS, MRRS, Extended Tag, Relaxed Ordering and No Snoop enables and the captured ID. rx X, xlat X and egr X follow their own side's state, and rx X also reads side Y's Bus Master Enable.

Egress
------

The egress of side Y has six sources: posted writes (with their split and the peer-write markers), read pieces, local completions, forwarded completions, error messages and MSI-X writes. Each has a two-entry stage (``tnb_egr_stage``), a head offered to the arbiter and a spare behind it. The arbiter picks round-robin among staged sources with enough credit and decides the next TLP while the second-to-last beat of the current one is pushed toward the port, so TLPs leave back to back. Credit sums are projected over the TLP already chosen and computed a cycle ahead. The posted source reads the head of ord's header FIFO, builds the 3 DW or 4 DW header with side Y's ID and splits writes longer than 128 bytes when side Y's MPS is 128. A marker is applied to ``tnb_msg`` Y, as described below, and never reaches TX. The TX register slice sits in ``tnb_egr_tx`` and the stall timer in ``tnb_egr_stall``.

TX ready moves only a two-entry register slice at the TX output. Its out entry drives the port, and its skid entry takes a pushed beat while out keeps its own. The egress pushes a beat in every cycle that starts with the skid entry empty, so a port that takes every beat gets one per cycle, and on an idle port the first beat of a TLP appears in the cycle after its header is pushed, with no cycle added. A TLP starts when the port takes its header beat. ``p_retire``, ``np_started``, ``fcpl_started``, ``cpl_started``, ``msg_started``, ``msix_started`` and the stall timer all count that handshake. A link down or hot reset of side Y empties both entries in the cycle it cuts the TLP on the port. While TX holds ``tready`` low, a one-beat TLP on the port can have a second chosen header behind it in the skid entry, so up to three TLPs can be chosen and not yet started: two in the slice and the one chosen to follow. The payload of a write can be in the slice while its header still waits there, so the posted source reads the beat of a marker only once no chosen write waits in the slice or still owes a FIFO beat. While side Y is live, it also retires a dropped write only once no chosen write waits in the slice, so writes retire in order. After side Y fails they need not (Ordering stamps).

A marker is applied in the first cycle in which it is at the head of the posted stage and no posted write chosen before it waits for its header to be taken (``o_posted_started`` of ``tnb_egr_tx``). From then on no event drops it. A write ahead of it may still owe payload beats, for example while TX holds ``tready`` low in the middle of that write, and the marker's DWs are in the payload FIFO behind those beats. We therefore move the applied marker from the stage into a due queue, and its DWs reach side Y's registers and the marker retires when its beat is read, right after the last beat of the writes ahead. Consecutive markers behind a started write pass the head one per cycle in this way. The writes behind them are not offered while the due queue holds a marker, because their payload follows the marker beats. Every due marker is unretired and ord keeps at most 63 writes unretired, so the 64-entry due queue never fills.

At an event the due markers are kept, and so is a marker at the head of the posted stage in the event cycle even if a write chosen before it has not started, because a chosen write counts as started for containment. Every marker behind them is dropped and counted like a write. If side Y failed, the kept markers retire one per cycle without reading their beats, without reaching ``tnb_msg`` Y and without waiting for the writes left on TX Y, because side Y's function reset clears what they wrote.

The credit gate (``tnb_egr_credit``) charges a TLP's header credit and data credits to its class when the arbiter grants it, so the check of the next grant already counts every TLP that is chosen and not yet started. A granted TLP can still be dropped before TX takes its header. A link down or hot reset empties the register slice, and a failure by link or by the side's own stall discards the chosen TLP. ``tnb_egr_tx`` reports each such TLP one cycle later on one of three refund ports (out entry, skid entry and chosen TLP) with its source and the Length of its header, and the gate gives its credits back to the consumed counters of its class. A TLP whose header was taken stays charged even when the rest of it is cut, because the link partner has received it. Whenever the egress holds no granted TLP and the gate holds no refund in flight, the consumed counters therefore hold exactly the credits of the headers that TX has taken. Only the global reset clears them.

The refund is pipelined so that no stage holds more than one adder. In the cycle ``r`` in which the refunds are reported, we round each one up to data credits and add the first two refunds of every class, with the round-up of the first on the carry input of the adder. The third is rounded up on its own. The cycle after adds the two partial sums, and cycle ``r+2`` subtracts the result from the consumed counters, so a refunded TLP is no longer counted from cycle ``r+3``.

.. list-table::
   :header-rows: 1

   * - cycle
     - refund step
     - ``o_ok``
   * - ``r``
     - round-up and sum of the first two refunds of a class (``refund_pair_r``, ``refund_third_r``)
     - as the credit checks give
   * - ``r+1``
     - sum of the partial sums (``hdr_refund_r``, ``data_refund_r``)
     - as the credit checks give
   * - ``r+2``
     - consumed counters lowered (``refund_due_r``)
     - low
   * - ``r+3``
     - per-source sums prepared from the lowered counters
     - low

The gate takes no grant in the cycle a refund is applied or in the cycle after it, because a grant would meet the refund in the first and would be charged from per-source sums prepared from the old count in the second. This block is kept in its own flop (``refund_hold_r``), so ``o_ok`` depends on flops only. A grant in cycle ``r`` or ``r+1`` is charged as usual and the refund is applied on top of its charge. The margins reloaded in cycle ``r+2`` still stand on the old count, which only understates them. Refunds follow events only, so the throughput of normal traffic is unchanged.

The arbiter grants nothing from the cycle before an event is acted on to the cycle after it. The cycle before is given by ``o_event_early`` of cont, which is the event decoded from cont's registered inputs one cycle ahead of ``o_event``. A chosen header reaches an idle port two cycles after its grant, so the last TLP granted before the block has begun by the event or is the one TLP allowed to follow the TLP on the port. While TX holds ``tready`` low, a second chosen header can wait in the skid entry. This gives the limits of the specification (Containment, Events) for every source and every event code.

Storage
-------

.. list-table::
   :header-rows: 1

   * - unit
     - array
     - wrapper
   * - xlat
     - four 256 x 32 segment base tables (window 0 and 1, low and high DW)
     - ``tnb_ram_1p`` on ``fakeram7_256x32``
   * - ord
     - payload FIFO, 128 x 512
     - ``tnb_ram_1r1w`` on eight ``fakeregfile_128x64``
   * - ord
     - P header FIFO, 32 entries
     - ``tnb_fifo`` in flops
   * - cfg
     - local completion queue, 32 entries, stored compact
     - ``tnb_fifo`` in flops
   * - ord
     - NP queue, 32 entries, and Cpl queue, 128 entries
     - ``tnb_ord_queue`` in flops, one sticky eligible flag per entry
   * - npt
     - completion buffer, four banks of 256 x 512 (2 ``TAGS`` x 512)
     - ``tnb_ram_1p`` on two ``fakeram7_256x256`` per bank, or on two ``fakeram7_64x256`` per bank up to 32 tags
   * - npt
     - tag context, 128 x 64 (``TAGS`` x 64, read fields of the first piece)
     - ``tnb_ram_1r1w`` on one ``fakeregfile_128x64``, or in flops up to 64 tags
   * - npt
     - next-piece links and last lines, emission payload FIFO of 8 beats
     - flops

The RAM wrappers keep an array of at most 4,096 bits in flops, because the flow maps no memory of that size to a macro, and put a larger one on macros. A 256-bit wide array of at most 64 words takes ``fakeram7_64x256`` and leaves its upper words unused.

``tnb_fifo`` and ``tnb_ord_queue`` take their write pointer, read pointer and entry count from one module, ``tnb_fifo_ptr``, which also carries the overflow and pointer assertions of both.

Read path
---------

A window read from host X travels rx X, xlat X and the NP queue of ord XY like a write, and egr Y sends it as pieces. The tag tracker of the direction, ``tnb_npt`` XY, holds the tags of those pieces, takes the completions that come back on rx Y, writes their data into its completion buffer and, once a read is whole or ended, pushes one answer descriptor into the Cpl queue of ord YX. The Cpl queue orders the descriptor against the posted writes from side Y, and its eligible head goes back to ``tnb_npt`` XY, whose emission reads the buffer and builds the completions that egr X sends. So ``tnb_npt`` XY talks to rx Y, egr Y, ord YX, egr X and cfg X and cfg Y.

.. code-block:: text

   rx X --NP--> ord XY --NP head--> egr Y --pieces--> TX Y
                                      | issue, started
                                      v
   rx Y --completion parts-------> npt XY --descriptor--> ord YX (Cpl queue)
                                      ^                        |
                                      +--eligible head---------+
                                      |
                                      +--completion TLPs--> egr X --> TX X

Ordering stamps
~~~~~~~~~~~~~~~

rx X counts every posted write it routes to the P queue at S3, except one that containment has already blocked, which S4 drops whatever follows and nothing waits for. Each counted write ends in exactly one push (``p_hdr_valid``) or one drop after S3 (``p_drop``, a Length mismatch found after S3 or a block by an event while the write is in S4), and ord XY numbers writes in that order, so its number for a write equals rx X's count when the write passed S3. A read or a completion part takes the count at S3 as its stamp, the number of the first write it must not pass. Numbers are ``ARRIVAL_W`` bits and at most 63 writes are ever unretired.

A write retires when egr Y pulses ``p_retire`` (the header of its only or second part is taken by TX Y) or when it is dropped. ord registers ``p_retire`` before it marks the write retired, because the pulse follows the TX handshake. The retire pointer and the header room therefore see a started write one cycle after its start, and the reads and completions behind it become eligible one cycle later, which ordering always allows. While side Y is live, egr Y retires writes in number order. Once Y has failed, the writes the event dropped retire without waiting for the writes left on TX Y, which its partner may hold for good. ord takes every ``p_retire`` as the retire of its oldest pushed write, so the numbers of those TX writes can retire before they start. Nothing in ord XY needs the order then, because the event drops or answers its reads and makes its completions eligible, and until re-arm, which waits for TX Y, the reads that rx X blocks need no eligibility and the completions of Y's orphaned reads are never sent. ord keeps a retired flag per number so that later drops at ord can retire out of order. An NP or Cpl entry is eligible once every number below its stamp has retired, or at once if its ``bypass`` bit is set. Because numbers wrap, every entry keeps a sticky eligible flag that is set in the first cycle the retire pointer is at or past its stamp, and every entry is checked in every cycle.

Tags and pieces
~~~~~~~~~~~~~~~

The NP source of egr Y takes the eligible NP head, splits it at multiples of ``piece_bytes_max(mrrs)`` of side Y and stages one piece at a time. A piece is offered to the arbiter only while ``tag_ready`` is high, and the tag is put into the header when the arbiter grants it. In that cycle the egress pulses ``issue_valid`` with the ``npt_issue_t`` of the piece, and ``tnb_npt`` records it under ``tag``. The tag shown in the next cycle is never the one just issued. The NP entry is popped when its last piece is issued, or when ``np_abandon`` says that the read was ended by the tag tracker while pieces were still unissued. A piece issued in the cycle of ``np_abandon`` is orphaned by the tag tracker.

The completion timer of a piece starts when egr Y pulses ``np_started`` with the piece's tag, in the cycle its header is taken by TX Y.

Tag tracker
~~~~~~~~~~~

``tnb_npt`` is built from four units:

- ``tnb_npt_tags``: tag state flops, request state, the ready-tag pick, the completion check, the timer wheel and quarantine, and the descriptor push. It follows the tag pipeline model (Protocol models, Tag pipeline model and Decisions).
- ``tnb_npt_buf``: the completion buffer (four banks, each two 256 x 256 macros through ``tnb_ram_1p``) with the rotator that puts each completion DW on its address lane, a write port that is never refused and a read port for the emission.
- ``tnb_npt_emit``: the tag context RAM (``tnb_ram_1r1w``, 128 x 64), the next-piece links, and the emission that turns an eligible descriptor into completion headers for egr X and one payload command per completion.
- ``tnb_npt_emit_data``: the payload datapath of the emission, which walks the buffer lines of each command in address order and puts the payload beats into an 8-line FIFO for egr X.

The tag count is a parameter of ``tnb_npt`` and of its units: ``TAGS``, ``TAG_W`` and ``SHORT_TAGS``, which default to the 128, 7 and 32 of ``tnb_pkg``. ``TAGS`` must be ``2**TAG_W``, from 8 to 128, and ``SHORT_TAGS`` at most ``TAGS``. The buffer has 8 ``TAGS`` lines of ``TAG_W + 3`` address bits, and the ports toward the other units keep the widths of the package. Tags at or above ``TAGS`` are never shown ready, so a completion that names one fails the check and is unexpected. The product is built at the default size. ``make pnr`` lays the unit out at 8 tags, the fewest it accepts, in four pieces, its units, because the emission's payload datapath does not shrink with the tags and keeps the unit past the cell limit of the layout. The payload datapath is a unit of its own for that reason, and each piece is under the limit (doc/synthesis.rst, Sizes of the units). At a reduced size a read of more pieces than the unit has tags never finishes, because each piece holds its tag until its read is answered.

The per-read state and the descriptor push sit in ``tnb_npt_reads`` under ``tnb_npt_tags``, and the prescaler and the timer wheels in ``tnb_npt_wheel``. Under ``tnb_npt_emit`` sit the take stage and read split (``tnb_npt_emit_take``), the completion stage (``tnb_npt_emit_cpl``), and the head ring with the started headers and the release port (``tnb_npt_emit_heads``). The types they share are in ``tnb_npt_pkg``.

A bank conflict between a fill write and an emission read stalls the emission read for that cycle. The write has priority because completions are never refused on RX and there is no input FIFO in front of the buffer. This differs from the plan, which stalls the write side, and does not change any property of the tag pipeline model, where the stall only delays one of the two.

There are two timer wheels, because T is read when a piece's header is taken. A new T is loaded into a wheel that holds no piece that can still time out, and pieces move to it. While both wheels hold such pieces with other values, new pieces stay on the wheel in use. Quarantined tags do not hold a wheel. The prescaler also counts its eighth-microsecond ticks, and a tag that times out stores the tick at which its quarantine ends, 8 T ticks of its own wheel's T after its entry, in its expect and byte count flops, which a quarantined tag no longer needs. Quarantine therefore lasts more than T and at most one tick (72 cycles) longer, whatever T the wheel takes meanwhile.

``o_far_pending`` drives Transactions Pending in side Y's Device Status. A tag counts from the cycle its piece's header is taken by TX Y until its last part is written or it times out, so orphaned pieces count and quarantined ones do not. Each tag has an ``own`` flag, set when the tag is issued and cleared by an event in which side Y fails, so pieces issued before a function reset of side Y no longer count even while their tags are held or a late ``np_started`` comes for them. The OR over the tags is registered.

The emission reads only the read fields of the first piece from the context RAM, and keeps the next-piece link and the line of each piece's last DW in flops, so the walk never waits on a RAM read at a piece boundary. It releases a later piece's tag once its last line has been read, and the first piece's tag only once the answer has been read or built and its first completion has started on TX X. The first tag therefore stays held while an answer waits at the egress, as containment needs and as finding 2 of the tag model requires for error answers. Each taken answer has a slot in a 16-entry head ring, and the walk and the start set a done flag and a started flag in that slot. The head tag is released from the ring head once both are set.

The emission mirrors the forwarded-completion stage of egr X in pop order. ``fcpl_chosen`` pulses when the arbiter grants a header from that stage, and the mirror entry moves to a chosen FIFO, which ``fcpl_started`` pops. The FIFO has room for the three headers that can be chosen and not yet started. The answer kind of a read is final once its first completion is chosen (``commit``), because the egress sends a chosen TLP even after an event.

The egress reports every flush of that stage on ``fcpl_flush``, which is high in the event cycle of a failed side X and through side X's function reset, and the mirror then drops its entries and the header popped in that cycle, as the stage does. Nothing is shown to egr X while it flushes. A header shown then would be dropped by the egress without starting, so its answer would stay in the head ring and the flush would never finish. An answer-only read of side X is not popped from ord XY in the cycle side X fails, because ord XY marks it for drop in that cycle and drops it itself.

When the requester side fails, the staged mirror is emptied together with the egress stage, but the chosen FIFO keeps its entries. A TX that holds ``tready`` low can start up to three chosen completions after the event, and each start still pops one entry. The discard therefore lasts until the FIFO is empty. The reads behind those completions are let go by the drop releases of the discard, whether or not their completions start, so their tags and buffer slots are freed either way and no ``answer_started`` is reported for them. A failure by link or hot reset of the requester side (``event_cut``) empties the FIFO one entry per cycle instead, because TX X drops every chosen TLP then. On an egress stall egr X reports the chosen completion that it discards with a late ``fcpl_started``, as it does for the other sources.

A completion part from rx Y is checked in the cycle it arrives (tag state and expected address in flops), and its beats are rotated and written in the next two cycles. The fill reports ``part_written`` for each accepted part after its last line is written, and the tag tracker counts a piece as arrived only then, so a descriptor is never pushed before its data is in the buffer. The buffer reports parts in order, and an 8-entry queue in the tag tracker pairs each report with its part. A descriptor is pushed two cycles after its read is whole, the lowest head tag first when several reads end in one cycle, and ``np_abandon`` is registered, one cycle after the read ends. A part that rx Y aborts (Length and beat count disagree) puts its tag back in the partly arrived state with nothing more expected, so later parts of the piece are unexpected and the piece waits for its timeout.

Ports of tnb_npt
~~~~~~~~~~~~~~~~

The near side is X (the requester's side) and the far side is Y.

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - configuration
     - ``i_near_cfg``, ``i_far_cfg`` (``cfg_state_t``), ``i_timeout_us`` (16), ``i_all_ones``
     - side X's MPS and ID for answers, side Y's ID and Extended Tag for the checks and the pick, side X's ``CPL_TIMEOUT`` (already clamped) and ``CONT_CTRL.ALL_ONES``
   * - tag and issue, with egr Y
     - ``o_tag_ready``, ``o_tag`` (7), ``i_issue_valid``, ``i_issue`` (``npt_issue_t``), ``i_np_started``, ``i_np_started_tag`` (7), ``o_np_abandon``
     - ready tag, issue of a piece under ``o_tag``, header taken by TX Y, the read being issued has ended
   * - completion parts, from rx Y
     - ``i_cpl_valid``, ``i_cpl_hdr`` (``tlp_hdr_t``), ``i_cpl_stamp``, ``i_cpl_beat_valid``, ``i_cpl_beat_data`` (512), ``i_cpl_beat_last``, ``i_cpl_abort``
     - header at S3 together with the first payload beat of a CplD, the following beats one per cycle at most, ``i_cpl_beat_last`` on the last beat when Length agrees, ``i_cpl_abort`` alone after the last beat when it does not. A Cpl without data has a header and no beats.
   * - answer budget, to rx X
     - ``o_cost_release_valid``, ``o_cost_release`` (``COST_W``)
     - the cost of a read handed back once the read is freed
   * - unexpected completions, to cfg Y
     - ``o_unexp_valid``, ``o_unexp_hdr`` (``tlp_hdr_t``)
     - one pulse per logged unexpected completion, with its header
   * - Transactions Pending, to cfg Y
     - ``o_far_pending``
     - registered, a piece issued for side Y's function is outstanding
   * - descriptors, to ord YX
     - ``o_desc_valid``, ``o_desc`` (``cpl_desc_t``)
     - push into the Cpl queue, never refused (one entry per tag)
   * - eligible head, from ord YX
     - ``i_head_valid``, ``i_head`` (``cpl_desc_t``), ``o_head_pop``
     - show-ahead head of the Cpl queue, valid only when eligible
   * - completions, to egr X
     - ``o_fcpl_valid``, ``o_fcpl_hdr`` (``tlp_hdr_t``), ``o_fcpl_beats`` (``BEATS_W``), ``o_fcpl_last_dw`` (16), ``i_fcpl_pop``, ``o_fcpl_pld_valid``, ``o_fcpl_pld_data`` (512), ``i_fcpl_pld_pop``, ``i_fcpl_chosen``, ``i_fcpl_started``, ``o_fcpl_recall``, ``i_fcpl_flush``
     - show-ahead completion TLPs like the P queue: a 3 DW header with DW 3 zero, shown only when all its payload beats are in the FIFO. ``i_fcpl_chosen`` pulses when the arbiter grants a header from this source, and ``i_fcpl_started`` when TX X takes one. ``o_fcpl_recall`` (registered) tells the egress to drop the head of its stage without sending it, with its payload beats. ``i_fcpl_flush`` is high while the egress drops its stage (an event of side X, or side X in function reset), and nothing is shown then.

Internal interfaces of tnb_npt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - from, to
     - signals
     - meaning
   * - tags to buf
     - ``fill_valid``, ``fill_tag`` (7), ``fill_dw`` (7, address bits 8:2 of the part's first DW), ``fill_dws`` (7, 1..64)
     - registered, one cycle after the header of an accepted CplD. The buffer registers the beats itself and drops the beats of parts without ``fill_valid``.
   * - buf to tags
     - ``part_written``, ``part_written_tag`` (7)
     - the last line of an accepted part has been written
   * - tags to emit
     - ``issue`` as received, ``tag`` of the issue
     - the emission writes the context row and the link from the previous piece
   * - emit to emit_data
     - ``cmd_valid``, ``cmd`` (``seq_cmd_t``), ``cmd_hold``, and ``cmd_pop`` and ``seq_busy`` back
     - the head of the 2-entry command FIFO, one command per completion, held while the requester side fails or the emission discards
   * - emit_data to emit
     - ``link_tag`` (7), and ``link_next`` (7) and ``link_last_line`` (3) back
     - the walk looks up the links of the piece after the current one in the emission's flops
   * - emit_data to emit
     - ``tag_done``, ``head_done``, ``done_tag`` (7), ``done_slot`` (4)
     - a later piece's last line was read, or the head tag is no longer read, for the head ring
   * - emit_data to emit
     - ``cpl_done``, ``cpl_done_beats``, ``pld_valid``, ``pld_count`` (4), ``data_idle``, and ``pld_pop`` back
     - the last beat of a completion is in the payload FIFO (with its beats, or skipped for a recalled answer). ``pld_pop`` is the egress pop or a drop of the discard.
   * - emit_data to buf
     - ``rd_valid``, ``rd_line`` (10) and ``rd_stall`` back
     - one line read per cycle, data one cycle after an accepted read
   * - emit to tags
     - ``release_valid``, ``release_tag`` (7)
     - a tag whose lines the emission has read, or the head tag of an answer without data once its Cpl is built
   * - emit to tags
     - ``answer_started``, ``answer_started_tag`` (7)
     - the first completion of an answer was taken by TX X
   * - emit to tags
     - ``take``, ``take_tag`` (7)
     - the emission took the answer of a read
   * - emit to tags
     - ``commit``, ``commit_tag`` (7), registered
     - the first completion of a read was chosen by the egress, so its answer kind is final
   * - tags to emit and emit_data
     - ``read_gen`` (one bit per head tag)
     - answer generation, flipped when an event recalls the read's answer

Other units
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - change
   * - rx
     - Forwarded reads push ``np_valid``, ``np_desc`` into ord XY at S4. The grant counter becomes two counts, NP entries and local completion entries, both reserved by a grant. A forwarded read returns its local entry at S4 and a read answered locally returns its NP entry, and ord returns an NP entry with ``np_release`` when it pops one. Completions go to ``tnb_npt`` YX with the stamp, and ``p_drop`` reports a counted write dropped after S3.
   * - ord
     - NP queue (``NP_DEPTH``) and Cpl queue (``CPL_DEPTH``) with sticky eligible flags, the retire flags, ``p_retire`` from the egress and ``np_release`` to rx.
   * - egr
     - One stage module (``tnb_egr_stage``) for every source. New sources: NP pieces and forwarded completions. Started pulses: ``p_retire`` to ord, ``np_started`` to ``tnb_npt``, ``fcpl_chosen`` and ``fcpl_started`` to ``tnb_npt``, with ``fcpl_flush`` for each flush of the forwarded-completion stage, and ``msg_started`` to cfg, which frees a message kind on it, so the message source pops on take like the others.
   * - cfg
     - ``CPL_TIMEOUT`` and ``CONT_CTRL.ALL_ONES`` as outputs, and ``unexp_valid``, ``unexp_hdr`` from ``tnb_npt`` as a second log input. A local event and an unexpected completion in one cycle are both counted, and the local one is logged first. ``pending`` from ``tnb_npt`` YX is read as Transactions Pending.

Containment
-----------

``tnb_cont`` is one unit for the whole bridge. It registers the link-state inputs, turns edges into events, keeps the armed or contained state, the event record and ``CONT_DROPPED``, and tells every other unit what happened with a few level and pulse signals. Every unit handles its own part of the flush, and reports when it holds nothing left from before the event, so the flush needs no central sequencer.

.. code-block:: text

   link state, Initiate FLR, stall --> tnb_cont --> func_reset, link_reset (per side)
                                          |     --> event, fail, fail_link, fail_stall, epoch, contained
   drops, first header, idle --------->   |     --> event interrupt (per side), us_tick
                                          +-----> CONT_STATUS, CONT_CAUSE, CONT_HDR, CONT_DROPPED to both cfg

Signals of tnb_cont
~~~~~~~~~~~~~~~~~~~

All outputs are registered, except ``o_event_early``. ``x`` stands for ``a`` or ``b``.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``o_x_func_reset``
     - 1
     - side X in function reset (link down, hot reset, FLR indication, or 16 cycles after an Initiate FLR or egress stall). Level.
   * - ``o_x_link_reset``
     - 1
     - side X's link is down or in hot reset. Level. Its TX stops at once and its RX beat state is cleared.
   * - ``o_event``, ``o_fail``, ``o_fail_link``
     - 1, 2, 2
     - one-cycle pulse of an event, the sides that failed in it (bit 0 side A), and per failed side whether it was a link down or hot reset (tags freed at once) rather than an FLR, Initiate FLR or stall (tags held)
   * - ``o_event_early``
     - 1
     - the ``o_event`` pulse of the next cycle, decoded from the registered link-state inputs and the Initiate FLR and stall inputs. The egresses stop granting on it.
   * - ``o_fail_stall``
     - 2
     - per failed side, the event was its own egress stall (code 5 recorded for it), with the ``o_event`` pulse
   * - ``o_epoch``
     - 1
     - pulse when the epoch advances (every event and the re-arm)
   * - ``o_contained``
     - 1
     - level, the bridge is contained
   * - ``o_x_irq``
     - 1
     - pulse to msg X to raise ``EVENT_VECTOR`` (side X live, side Y failed)
   * - ``o_us_tick``
     - 1
     - one pulse every 575 cycles, for the egress stall timers
   * - ``o_status``, ``o_cause``, ``o_hdr``, ``o_dropped``
     - 32, 32, ``tlp_hdr_t``, 32
     - bridge-wide register images for both cfg units
   * - ``i_x_init_flr``
     - 1
     - from cfg X, pulse once the completion of the configuration write that set Initiate FLR has started on TX X
   * - ``i_x_stall``
     - 1
     - from egr X, pulse when a TLP has waited past ``STALL_TIMEOUT`` with the link up, once until TX X takes a header or its link resets
   * - ``i_x_arm``, ``i_x_cause_clear``, ``i_x_dropped_clear``
     - 1 each
     - from cfg X, register writes (``CONT_CTRL.ARM``, 1 to ``CONT_CAUSE`` bit 31, any write to ``CONT_DROPPED``), five cycles after rx X took the write's last beat
   * - ``i_x_drop_rx``, ``i_x_drop_egr``
     - 1 each
     - a posted write dropped because of containment, at rx X ingress or by egr X, at most one per source per cycle
   * - ``i_x_hdr_valid``, ``i_x_hdr``
     - 1, ``tlp_hdr_t``
     - from rx X, a TLP dropped or answered at ingress because of containment, with its header as received. The first one after the record was cleared is kept.
   * - ``i_idle``
     - 1
     - AND of every unit's ``o_idle``, built in ``tnb_top``

Events are taken from the inputs registered once, so an event pulse comes two cycles after the input edge. ``tnb_top`` also gates ``o_rx_tready``, ``o_np_grant`` and ``o_tx_tvalid`` of a side with its raw link-state inputs (like the global reset), so no transfer is taken in the cycles before the units see the function reset.

The drop pulses are registered before they reach the ``CONT_DROPPED`` adder, because the ones from rx follow the RX handshake and with it the raw link-state inputs. A drop therefore shows in ``CONT_DROPPED`` two cycles after its pulse. A register write to ``CONT_DROPPED`` clears the count together with the registered pulses, which came before it, so the drops of the write's own cycle are counted after the clear.

The register writes are judged by the cycle rx took their last beat, not by the cycle their pulse arrives. A BAR0 write leaves S4 four cycles after its last beat is taken, because S1 to S3 never stall, S4 takes every TLP from S3 and the write's one payload beat reaches S4 with its header. cfg registers the pulse, so ``WRITE_LAG`` is 5. We keep the event pulses of the last five cycles (``late_event_r``) with the side and code of each, and every event among them was acted on after the arriving write was taken:

- An arm pulse is dropped if any of them is set, so an arm write taken before the event is lost on both sides.
- A record clear leaves the oldest of them recorded, with the first header offered from its acted-on cycle on (the last four offers are kept for this).
- A ``CONT_DROPPED`` clear starts the count from the drops pulsed from that cycle on (the last three steps are kept).

With no event among them the clears act as before, so a TLP handled at ingress ahead of a clear on the same RX is cleared with it. The lag is a property of the rx and cfg pipelines. A stage added between the RX handshake and the pulse must change ``WRITE_LAG`` and ``WRITE_LAG`` of ``tnb_cont_props``.

The flush has finished once ``i_idle`` has been high for two cycles after the last event. A unit holds ``o_idle`` low in the cycle of each drop pulse, so the flush cannot finish before the last registered pulse has been added, and ``CONT_DROPPED`` is complete whenever ``CONT_STATUS`` bit 1 reads 1 (assertion ``a_flushed_counted``). Re-arm is registered and pulses ``o_epoch``.

Containment in the other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the table X is the unit's own side (for rx, cfg, egr and msg) or the source side of its direction XY (for ord and npt). "Own side failed" means the event's ``fail`` bit of that side.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - unit
     - what it does
   * - rx X
     - Every TLP in S0 to S4 carries a ``blocked`` flag, set at header capture while ``contained`` and set on every TLP in the pipeline by ``epoch``. At S4 a blocked window write or peer write is dropped (payload rolled back with ``pld_abort``, and its number retired with ``p_drop`` if it took one, which a write blocked before S3 did not) and pulses ``o_drop``; a blocked window read is pushed into the NP queue with ``answer_only`` set; each pulses ``o_hdr_valid`` with its header. In function reset, ready is low, every TLP in the pipeline is discarded without a response (reservations and costs returned to the grant counts, the budget total cleared), and the grants not yet used are taken back unless only an egress stall started the reset. On ``link_reset`` the beat state is cleared and completions in the pipeline are discarded without a log. On an FLR or stall the beat state is kept and the rest of an interrupted TLP is discarded through ``tlast``. A function reset that follows ``init_flr`` from cfg X keeps the configuration requests in S0 to S4 instead, as headers in five held slots, together with their grants. Once the reset ends they are replayed into S1 oldest first, one per cycle, with no payload, while S0 waits, and they leave S4 with ``o_loc_kept``. A link reset or another event of X (``fail``) drops them. BAR0 writes with a peer DW (``PEER_DB_SET``, ``PEER_SPAD0`` to ``PEER_SPAD15``) become markers in the P queue. ``o_idle``: no blocked TLP in S0 or S1 and no blocked window or peer TLP in S2 to S4.
   * - xlat X
     - ``i_func_reset`` clears the segment VALID bits and the requester-ID table (already built).
   * - ord XY
     - On ``event`` every P entry in the header FIFO is marked ``drop`` (a drop-until pointer). NP entries are marked ``drop`` if X failed and ``answer_only`` if only Y failed, except the head while ``i_np_head_issued`` says a piece of it has been issued (the tag tracker answers that read and the egress pops it on ``np_abandon``). ord pops dropped NP entries itself, one per cycle, with ``np_release``. ``answer_only`` heads go to npt XY on ``o_ans_valid``, ``o_ans_desc`` (``np_desc_t``), ``i_ans_pop``, never to the egress, and need no eligibility. Every Cpl entry becomes eligible. One cycle after ``pld_trim`` from egr Y the write and commit pointers of the payload FIFO go back to the end of the ``pld_owed`` beats, which drops the beats of every write the event dropped and of the write rx X is receiving, since rx X drops that one too. Beats past that point that the RAM has already read stay behind the owed ones as stale beats, ord pops them itself when they reach the head, and no RAM read is issued until they are gone. Dropping them at once would leave a gap in the TLP on the port. ``o_idle``: P, NP and Cpl queues empty, and no trim or stale beat left.
   * - npt XY
     - On ``event`` with X failed every read of X is orphaned (data dropped, tags freed on arrival or timeout, at once if Y failed by link), descriptors reaching the emission are popped without an answer, no cost is handed back, and the emission finishes only the TLP it is writing into its FIFO. With only Y failed every read whose first completion has not been chosen by egr X gets ``ANSWER_SYNTH`` (a read not yet whole pushes its descriptor, one already whole is answered with the synthesized response when its descriptor comes out, and one whose answer the emission already took is recalled, see below), its outstanding tags are freed at once if Y failed by link and held otherwise, and the read being issued is ended with ``np_abandon``. ``answer_only`` reads from ord XY are answered with the synthesized response of X's ``ALL_ONES`` from the fields in ``np_desc_t`` and hand back their cost. ``o_idle``: no read owes an answer and the emission is empty.
   * - egr Y
     - The P source marks its staged entries as dropped on ``event`` and discards every dropped write (staged or marked by ord) without reading its payload: it pulses ``p_retire`` and ``o_drop``, one write per cycle, once no due marker is left and, while Y is live, every write granted before it has started. If Y failed, it does not wait for the writes left on TX Y and only skips a cycle in which TX Y drops a write itself, because cont counts one drop per cycle. Retires that then meet in one cycle (a header taken by TX Y, a chosen write it discards, and a drop or a kept marker) reach ord one per cycle through a count (``retire_wait_r``, at most two), because ord takes one retire per cycle. In the cycle after the event it pulses ``pld_trim`` with ``pld_owed``, the beats that the TLPs it still sends and the markers it keeps will read (the TLP loading into the slice, a chosen write that is kept, a kept second part, and the due markers and a kept marker at the head unless Y failed), so ord XY drops the beats of everything else. The second part of a started split write is sent if Y is live and dropped otherwise. The NP source drops its staged read if no piece of it was issued. If Y failed, the local completion, message, MSI-X and forwarded-completion stages are dropped (their payload beats popped; local completions were released to cfg Y when they were taken), TX stops at once on ``link_reset`` (payload of the cut TLP popped) or after the TLP on the port otherwise, and nothing is sent while ``link_reset`` is high. On its own stall (``fail_stall``) the chosen TLP is discarded as after a link failure, unless its header enters the TX register slice in the event cycle, while the beats already in the slice are finished. The header enters only when every beat of the TLP ahead of it is in the slice and the skid entry is free, so the chosen TLP follows a TLP whose last beat is on the port and is dropped behind a middle beat. A discarded read piece, local completion, error message or forwarded completion gets a late ``np_started`` (with the tag kept from its grant), ``cpl_started``, ``msg_started`` or ``fcpl_started`` pulse in the first cycle after the event without a real start, so its tag timer runs and cfg Y stops counting it as granted. A chosen write that the event discards leaves without reading its beats in the cycle after the event, or a cycle later if a cut drops a write header then, so neither it nor the writes behind it wait for the TLPs in the slice. ``o_idle`` stays low from the stall until the slice is empty or ``link_reset`` is seen, so the flush waits for the TLPs in the slice. A marker at the head of the P stage is applied once every write granted before it has started, and is handed to msg Y and retired when its payload beat is read, after the beats of those writes. The due markers and a marker at the head in the event cycle are kept, and if Y failed they retire at once without reading their beats and without reaching msg Y. The stall timer counts ``us_tick`` while a TLP waits with the link up and no header is taken, and pulses ``o_stall`` once past ``STALL_TIMEOUT``. A TLP waits from the cycle it is staged until its header is taken, and that includes a write held behind due markers, a pending second part and a forwarded completion held behind the beats of a dropped one, none of which is offered. The posted source and each queue source (``tnb_egr_queue``) report their own waiting entries on ``o_waiting``. A marker waits too, at the head until the writes granted before it have started and in the due queue until its beat is read. A dropped write does not wait. It then stays quiet until a header is taken or ``link_reset`` is seen, so the function reset that the stall starts does not re-arm it. ``o_cpl_chosen`` pulses when the arbiter grants a local completion and ``o_cpl_started`` when its header is taken, and ``o_msg_chosen`` likewise for an error message. ``o_idle``: P, NP and forwarded-completion stages empty, no due marker, no drop in progress and no retire held.
   * - cfg X
     - Function reset of the configuration space and BAR0 registers. On ``event`` with X failed the local completions and error messages still queued are dropped and their entries returned with ``loc_release``. The Initiate FLR write is held until its completion has started (``cpl_started``), then pulses ``o_init_flr``. Every request that arrives while the Initiate FLR waits, or in the cycle after its completion started, is covered by that reset. Its completion is queued with a ``keep`` flag and the ID of that time, and it is never offered before the event of that reset, and a covered Initiate FLR write starts no wait of its own. That event (``flr_event_r`` and not ``fail_link``) spares kept entries, so the drop walk stops at each one, which is offered once the function reset ends and then sent with its stored ID. Any other event drops them with the rest. A request that rx X held through the reset (``loc_kept``) is neither applied nor logged, and its completion carries the ID saved at that event. Decodes the containment block (status images from cont, ``CONT_CTRL.ARM`` and clears to cont, ``STALL_TIMEOUT`` to egr X) and passes message block, MSI-X table and PBA accesses to msg X. A local completion granted before an event (``cpl_chosen``) is still sent unless the side's link went down, so the drop keeps it in the count of completions in flight that the Initiate FLR wait is measured against. In the same way a message granted before an event (``msg_chosen``) keeps its slot and its kind pending through the drop until its header starts.
   * - msg X
     - Doorbells, scratchpads, MSI-X table and PBA, markers from egr X, the MSI-X writes toward TX X as a sixth egress source, and ``irq`` from cont.

A read of a failed requester whose answer the emission had already taken can have released its head tag while later pieces still wait to be read. The discard stops the walk, so once it is over the emission frees each such read with one drop release, lowest head tag first, and the tracker reports idle. The read state reaches the emission two cycles after a release leaves it, and the pick is one cycle older, so a stranded read is dropped only when no release of any kind has left in the last three cycles. A head or piece release issued just before the event can free a read that the event has just stranded, and its pick must not be used.

On an event that fails only Y, a read whose answer the emission took but whose first completion egr X has not chosen, and whose answer is not already synthesized, is recalled. The read goes back to the due state with ``ANSWER_SYNTH`` and flips its generation bit, and a new descriptor is pushed like those of the other reads outstanding at the event. Every piece of the emission compares the generation it took with the read's current one, so the recalled answer is dropped wherever it is:

- the split stops in the cycle after the event;
- completions still in the command FIFO are skipped by the walk, without a buffer read or a payload beat, and a walk under way finishes its completion but reports no more tags;
- headers are dropped at the head of the header FIFO once their completion has left the walk, with their payload beats if any, and the next header is shown only after those beats are popped. The recall check of that head is a registered flag, computed for the next head from the current head, the entry behind it or the header being pushed. The generations move in the cycle after a far-side event, when the flag is still the old one, so in that cycle the head is neither shown nor dropped;
- headers in egr X's stage are dropped by ``fcpl_recall`` and their beats popped by the egress, which grants nothing in the event cycle and the next, so the flag (computed from the updated generation) is in place before a recalled header could be chosen;
- the ring entry leaves the ring without a release.

Releases that were already on their way when the read was recalled reach a read in the due state and are ignored, and its pinned tags are freed with the release of its new answer. The cost is handed back once, with that release. A read whose first completion was chosen keeps its kind and finishes with its real data, including the completions still in the emission or the egress stage.

The emission's take stage takes an answer-only read only while no descriptor is offered. The descriptors of every read outstanding at an event are pushed one per cycle from the event, so they are answered before any read that the freed answer budget lets in afterwards, which is what keeps the all-ones answers within the bound.

Where the containment build differs from the plan:

- A window read blocked at ingress is not answered by cfg. It keeps its place in the NP queue with ``answer_only`` set, and ord hands it to the tag tracker, whose emission already builds Completer Abort and all-ones answers split at the near MPS. The NP entry reserved by its grant is used, so the grant counts are unchanged, and the answer is not ordered against posted writes.
- The egress treats a TLP as started once the arbiter has chosen it, so on an event every chosen TLP is still sent (except on a failed side's TX after a link down or hot reset). While TX takes every beat that is at most one TLP ahead of the port, and while TX holds ``tready`` low a second chosen TLP can wait in the skid entry of the TX register slice. Dropping it would mean handing back a read tag that was already issued. The specification states this (Containment, Events).

Messages
--------

``tnb_msg`` of side Y holds ``DB_STATUS``, ``DB_MASK``, ``EVENT_VECTOR``, 16 scratchpads, the 32-entry MSI-X table and the PBA in flops. cfg Y decodes BAR0 and passes accesses in the message block (0x200 to 0x2FF) and the MSI-X region (0x3000 to 0x3FFF) on a register port. cfg gives the DW index of a read in the cycle the request arrives, msg registers its decode, and the data is a multiplexer of the flops in the next cycle, the cycle in which cfg samples every other register.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``reg_write_en``, ``reg_dw``, ``reg_wdata``
     - 2, 12, 64
     - from cfg, a BAR0 write of one or two DWs whose first DW is at ``reg_dw``, write enable per DW (all four byte enables set)
   * - ``reg_read_dw``, ``reg_rdata``
     - 12, 64
     - read of two DWs starting at ``reg_read_dw``, the index in the arrival cycle and the data in the next
   * - ``marker_valid``, ``marker_dw``, ``marker_dw_en``, ``marker_data``
     - 1, 12, 2, 64
     - from egr Y, a peer write reaching the head, with the BAR0 DW offset of its first DW and the DWs with all byte enables set. msg applies only its peer DWs.
   * - ``msix_valid``, ``msix_tlp``, ``msix_pop``, ``msix_started``
     - 1, ``loc_tlp_t``, 1, 1
     - show-ahead MSI-X write for the egress, built from the table when it is shown
   * - ``irq``
     - 1
     - from cont, raise ``EVENT_VECTOR``
   * - ``event``, ``fail``
     - 1, 1
     - the own side failed: drop the MSI-X writes waiting to be sent

A marker is a P queue entry with ``p_desc_t.marker`` set, Length 1 or 2, one payload beat with the written DWs in lanes 0 and 1, and the BAR0 DW offset in address bits 13:2. It is numbered and retired like any posted write, and is dropped and counted by containment like one.
