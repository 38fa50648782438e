Trinidad-NTB verification
=========================

The block is verified at its top level, ``tnb_top``, with cocotb on Verilator. Every test drives both sides through a model of each PCIe controller and checks what leaves the two TX streams against a transaction-level reference model written from the interface specification. The tests and the model are written from the specification and the top's ports, never from the RTL.

Testbench
---------

The environment (``dv/tb``) builds one ``Env`` per test. It contains:

- a controller model per side, which drives RX with a cocotbext-axi stream source, takes TX with a sink, counts NP grant pulses and holds non-posted TLPs back until it has one, and returns far credits on the ``_limit`` inputs a few cycles after each TLP it receives;
- a host per side, which enumerates its side through configuration TLPs and issues configuration, BAR0 and window requests;
- a far memory per side, written by the memory writes that leave that side's TX, which also answers the read pieces that leave that side's TX as a completer would, with a latency, a completion size (64-byte RCB splits up to whole pieces), an order across tags, a status, poison, a hold or a drop chosen per test or per request;
- the reference model, which predicts the outcome of every RX TLP at the moment it takes its place on the stream: the TLPs forwarded to the far TX, the local completion, the logged cause, counters, Device Status bits and the error messages that may follow;
- a scoreboard that matches every TX TLP against the model, keeps posted writes in order per direction and compares the far memories at the end. For reads it checks the three invariants of the requirements: every forwarded read gets completions that total exactly its byte count or one error or synthesized completion, never both; posted writes arrive in order, never lost or duplicated; and no piece or answer passes an earlier posted write of its direction, except an answer to a read with Relaxed Ordering. Tags are checked for range and for reuse while outstanding.

Every TLP is built and parsed with the ``Tlp`` class of cocotbext-pcie, extended for message headers, so header encoding is checked against an independent implementation. Raw header DWs are used only for headers that class cannot build (reserved Fmt and Type values, TLP prefixes) and for beat counts that disagree with Length.

Every simulation starts from random state (``+verilator+rand+reset+2``), with a seed derived from the module name. Each test names its own random seed (``"malformed_garnet"``, for example), so a run repeats exactly. Each test has a cycle watchdog in ``Env`` that fails it. ``Env.backpressure`` turns on random backpressure on TX and random gaps on RX, and most test modules call it. Tests that place an event or a request at a chosen cycle run without it or hold TX by hand, and so do the three tests in ``test_perf.py`` that measure a target, where the figure would otherwise measure the testbench.

Expected values come from the reference model and, in the error, reset and performance tests, also from the specification directly: the completion for a refused request is built with ``Tlp.create_completion_for_tlp`` and the specification's byte count and lower address rules, and the logged header is the header the test drove, with DW 3 zero behind a 3 DW header.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - command
     - what it runs
   * - ``make test``
     - every module in ``dv/tests``, on the Verilator build of ``tnb_top`` or, for ``test_npt`` and ``test_wheel``, of their unit
   * - ``make test MODULE=test_errors``
     - one module
   * - ``make test MODULE=test_perf TESTCASE=test_posted_latency_unloaded_every_size``
     - one test of a module
   * - ``make formal``
     - every proof in ``dv/formal`` (see Formal)
   * - ``make test coverage``
     - the tests, then the line, branch and cover point figures (see Coverage)
   * - ``make summary``
     - the summary of what has run so far
   * - ``make test MODULE=test_read_timeout TESTCASE=test_timeout_window_50000_us_both_modes FREE_CLOCK=1 SIM_COVERAGE=0 TEST_TIMEOUT=43200``
     - the completion timeout at 50 ms, on the build whose wrapper clocks the bridge through idle waits (outside CI, see Long completion timeouts)

A test listed in ``dv/known_issues.txt`` is reported as a known failure and does not fail the run. The measured figures are printed by ``test_perf`` as lines starting with ``RESULT`` in ``build/results/test_perf.log``.

Tests
-----

Configuration space (``test_config.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_enumeration_through_config_requests``
     - both hosts size and program the BARs and set Memory Space and Bus Master Enable, and the BARs read back
   * - ``test_fixed_registers_read_back``
     - all ones, then all zeros, written to every register of 0x00 to 0xFC and a sample of the extended space, and every register read back as the model gives
   * - ``test_bar_sizing_by_writing_all_ones``
     - the size and type bits of BAR0, BAR2/3 and BAR4/5, also with each half written alone
   * - ``test_bus_device_captured_from_config_writes``
     - reads never capture the bus and device, a write does, and the new ID is used on completions and forwarded writes
   * - ``test_config_byte_enable_writes``
     - all 16 byte enable patterns on the writable registers
   * - ``test_config_request_to_other_function_gets_ur``
     - reads and writes of functions 1 to 7 get UR and are logged with cause 11, and nothing is written
   * - ``test_bar0_id_windows_and_side_read``
     - ``ID``, ``WINDOWS`` and ``SIDE``, one and two DW reads, partial byte enables and 10-bit tags with TC and attributes
   * - ``test_transactions_pending_while_a_piece_is_outstanding``
     - far latency 3,000 cycles: 50 cycles after the piece of a 16-DW read of host A leaves TX B, Transactions Pending reads 1 on side B, whose function sent the piece, and 0 on side A. It reads 0 on both once the piece has completed, and the same again with a piece that times out

The model decodes a configuration read before it knows when pieces leave, so the scoreboard leaves Transactions Pending open in every configuration read, and only this test checks it, against ``Model.transactions_pending``.

Posted writes (``test_posted.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_posted_sizes_and_unaligned_starts_both_directions``
     - every size from 1 to 256 bytes at every byte offset in a DW, both directions
   * - ``test_posted_byte_enable_patterns_both_directions``
     - every First and Last DW BE pair at 2 and 3 DW, and contiguous patterns up to 64 DW
   * - ``test_posted_header_forms_3dw_and_4dw_ingress_and_egress``
     - 3 and 4 DW headers on RX and on TX, chosen by the translated address
   * - ``test_poisoned_write_forwarded_with_ep``
     - poisoned window writes leave with EP set and nothing is logged
   * - ``test_relaxed_ordering_and_no_snoop_gated_by_far_enables``
     - RO and NS are copied only when the far side enables them, IDO always
   * - ``test_mps128_far_side_splits_writes_both_directions``
     - writes over 128 bytes toward a side with Max_Payload_Size 128 leave in two parts
   * - ``test_random_mixed_traffic_lantern`` and ``test_random_mixed_traffic_quarry``
     - 1,500 random writes per side with random attributes, poison and invalid segments, mixed with register reads, at MPS 256/256 and 256/128

Windows and tables (``test_windows.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_first_and_last_byte_of_segments_0_and_255``
     - translation at both ends of the first and last segment of each window, up to the last DW of the 64-bit space
   * - ``test_segment_entry_written_in_either_dw_order_or_as_one_write``
     - a segment entry written low then high, high then low, or as one 2 DW write, then used
   * - ``test_segment_rewritten_while_writes_in_flight``
     - table writes queued right behind window writes on the same RX apply exactly from the next TLP
   * - ``test_write_to_unprogrammed_segment_dropped_counted_and_logged``
     - writes to invalid segments are dropped, counted in ``CNT_SEG_DROP`` and logged, and valid ones around them arrive
   * - ``test_requester_id_table_hit_miss_and_disabled``
     - the requester-ID table disabled, enabled with hits and misses, and disabled again

Errors (``test_errors.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case in the first four tests runs twice, once with every reporting enable and SERR# Enable set and once with all of them clear, on alternate sides. A case clears the log, counters and status bits, sends a good window write, the bad TLP and another good write, and then checks:

- the completion field by field (type, status, Completer ID, Requester ID, 10-bit tag, TC, attributes, BCM, Byte Count, Lower Address, Length), or that none was sent;
- that exactly the two good writes, and nothing from the bad TLP, reached the far TX, and arrived intact;
- ``ERR_CAUSE`` and ``ERR_HDR0`` to ``ERR_HDR3`` against the cause and the header driven;
- all four counters, Device Status bits 19:16, Signaled Target Abort and Signaled System Error;
- the error messages on the near TX (code, routing to the Root Complex, Requester ID, TC, Length and reserved DWs) and none on the far TX;
- that the controller holds all 32 grants again once the side is quiet.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_malformed_tlps_dropped_and_logged``
     - payload over MPS 128, over 256 and over a code of 512, a write and two reads crossing 4 KB, Length against beat count in both directions for writes, a read and configuration writes, configuration Length 2 and Last DW BE, Length 1 with a Last DW BE, Length above 1 with a zero First or Last DW BE, and five reserved Fmt and Type values
   * - ``test_unsupported_types_refused``
     - I/O read and write, MRdLk with 32 and 64-bit addresses, FetchAdd, Swap and CAS, Type 1 configuration read and write, a write and a read behind a TLP prefix, and AT nonzero on a write and a read
   * - ``test_routing_and_window_refusals``
     - no BAR hit below and above 4 GB and with the unused header lanes ``tdata[127:96]`` driven, Memory Space Enable clear for a window write, a BAR0 read and a BAR0 write, a requester-ID miss, an invalid segment, far Bus Master Enable clear, and two window reads forwarded as one piece each and answered with the far data, with no log, counter or message
   * - ``test_register_poison_function_and_completion_errors``
     - BAR0 read and write of 3 DW, poisoned configuration and BAR0 writes (nothing applied, no bus and device capture), configuration read and write of function 1, a poisoned window write forwarded with EP and not logged, two messages from the host consumed without a log, and completions with and without data that match no read
   * - ``test_error_message_enables_every_combination``
     - all 32 combinations of the four reporting enables and SERR# Enable for a fatal, a non-fatal UR, a non-fatal CA and a correctable error: the message sent or not, Device Status and Signaled System Error
   * - ``test_error_log_holds_first_until_rearmed``
     - the log keeps the first of several errors, ignores writes without bit 31 and to ``ERR_HDR``, clears ``ERR_HDR`` and re-arms on a write of bit 31, and then takes the next error. Counters count every error, keep their value when read and clear on any write
   * - ``test_error_messages_back_to_back_all_three_kinds``
     - errors of all three message kinds back to back in every order, in bursts with TX held and with repeats under backpressure: one message per kind while pending, in the order of the errors, with its code, routing and Requester ID, Device Status, and ``CNT_MALFORMED``, ``CNT_REFUSED`` and ``CNT_UNEXP_CPL`` counting every error. The gap between messages is printed, because the specification states no rate.
   * - ``test_error_message_sent_once_while_pending``
     - with TX held, twelve errors of three classes give exactly one message of each code, in the order of the first error of each, and an error after they have gone sends again

Reset (``test_reset.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~

A watcher samples ``o_rx_tready``, ``o_tx_tvalid`` and ``o_np_grant`` of both sides at every clock edge that samples ``i_rst_n`` low, including the first reset out of random state, and fails the test at its end if any of them was high.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_global_reset_in_mid_traffic_both_directions``
     - Every kind of state is set away from its reset value (segments, RID table, RID_CTRL, error log, counters, Command, Status, Device Control and Status, Interrupt Line, PMCSR, MSI-X control). Forty 256-byte writes per side are then queued under heavy TX backpressure, and the reset is asserted once both RX streams are inside a TLP and a TX TLP is held by tready. In the cycle of release a posted write is presented on one RX, and a configuration read on the other as soon as its first grant arrives. After the reset we check the configuration space against its reset values, the read's completion, the write refused with cause 4 and logged, BAR0 after re-enumeration (constants, log, counters, RID table and RID_CTRL clear, segment VALID clear with base bits kept), that writes to the segments valid before the reset are dropped and forwarded again once programmed, and that no write from before the reset leaves after it. The sequence runs twice with the sides swapped.
   * - ``test_segments_invalid_from_random_start``
     - out of the first reset from random state, every VALID bit of both tables on both sides reads clear, and writes to twelve unprogrammed segments per window are dropped and counted

Reset edges (``test_reset_edges.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests assert each reset input, and ``i_rst_n``, in the middle of traffic and check the handshakes around the reset and the first TLP after it. Unless a row says otherwise, both hosts send window writes of up to 256 bytes and reads of 4 bytes to 4 KB (40 writes and 12 reads each), configuration reads, BAR0 reads and writes and doorbell rings, with TX backpressure of 0.3 and RX gaps of 0.2. The far completers answer in 64-byte completions shuffled across tags, and MSI-X is enabled on both sides with vectors 0, 1 and 31 programmed and doorbells 0 and 1 unmasked. Peer writes stop and drain before each event, and before an FLR the far completer of the failed side holds its completions through the reset, because the model cannot place either against the event.

A watcher samples both sides at every edge and fails the test at its end if one of these rules is broken:

- RX ``tready`` and the NP grant are low at every edge that, with the two edges before it, samples a reset input of the side asserted, and from the second to the 16th edge after TX takes the header of an Initiate FLR completion.
- TX ``tvalid`` is low at every edge that, with the two edges before it, samples a link down or hot reset of the side.
- While an FLR input is held, at most one TLP is first presented on that side's TX from the second edge after the input is first sampled, or two when ``tready`` was low at the first sampling edge or the next.

The first TLP after a reset is driven on RX by the test itself, with the controller's source stopped, and each beat is held until ``tready`` takes it. A posted one (a one-DW BAR0 write of ``SPAD0``, a broadcast message with code 0x19, or a two-DW CplD with tag 0x15) is presented from the event on. A non-posted one (a one-DW BAR0 read of ``SPAD0``, a configuration read of Command, or a configuration write of Interrupt Line) is presented in the cycle after the first grant pulse sampled after the release. The model judges each. Once idle after a reset, the controller of every side that was reset must hold 32 unused grants. Except in the global reset tests, the failed side is then enumerated again, both hosts must read its event in ``CONT_CAUSE``, ``CONT_DROPPED`` is checked against the writes that went missing, and both hosts arm. Every test ends with 30 writes and 8 reads per host, every read answered with data, and the scoreboard and watcher checks.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_link_down_mid_traffic_quiet_ports_and_first_tlp``
     - Six link downs alternating between A and B, each held 40 to 400 cycles at random and followed by a different one of the six first TLPs. For a posted first TLP the event comes while the failed RX is between TLPs. ``ALL_ONES`` is set on the live side at the start of each of the last three rounds, because the round before resets that side. The live host's reads must be answered with data or with the synthesized response of its mode, those taken before the event within 1,000 cycles of it, and the first TLP must not be taken before the edge that samples the release.
   * - ``test_hot_reset_mid_traffic_quiet_ports_and_first_tlp``
     - the same six rounds with a hot reset, the first TLPs in another order
   * - ``test_flr_mid_traffic_quiet_ports_and_first_tlp``
     - the same six rounds with an FLR, then an FLR of each side raised while its RX is inside a TLP, whose remaining beats the controller keeps presenting through the reset, with no first TLP offered after it
   * - ``test_initiate_flr_quiet_ports_and_first_tlp``
     - Six rounds, three per side, each with a different first TLP. One host stops its own traffic, waits for its reads to be answered and its RX to be idle, and writes Initiate Function Level Reset while the other host keeps sending. The write must complete with SC. A posted first TLP is presented from the second edge after TX takes the header of that completion, and a non-posted one in the cycle after the first grant sampled after the 16th edge. The record must show code 4.
   * - ``test_one_and_two_edge_pulses_of_each_input``
     - The specification gives no minimum length for ``i_link_up``, ``i_hot_reset`` or ``i_flr``, so each is asserted in mid-traffic for one edge (link down of A, hot reset of B, FLR of A), two edges (link down of B, hot reset of A, FLR of B) and three (link down of B, FLR of A). Each pulse must give a full function reset, with Command reading 0 and the event recorded, the bridge must re-arm, and the live host's reads taken before the pulse must be answered within 1,000 cycles of it. The watcher's rules first apply at the third edge of a reset, so the one- and two-edge pulses are judged by their outcome only.
   * - ``test_global_reset_short_pulses_mid_traffic``
     - ``i_rst_n`` low for one edge, one edge again and two edges, each once both hosts have sent 12 window requests and an RX is inside a TLP, with traffic stopped at once. In the cycle of each release a completion, a message or a BAR0 write is presented on one RX, and a BAR0 read, a configuration write or a configuration read on the other in the cycle after its first grant. After enumeration both sides must read armed with no record. The watcher of ``test_reset.py`` must count four resets, the first one out of random state included, and at least 12 edges in reset, with no handshake output high.
   * - ``test_global_reset_while_side_in_reset``
     - An FLR of B in mid-traffic, held through a global reset of 1 to 6 edges that comes 30 to 120 cycles later, then a hot reset of A held the same way. The other side is enumerated alone and must read armed with no record and the held side in reset, and its 8 window writes and 4 reads toward the held side must be answered within 4,000 cycles. A BAR0 write is offered on the held RX 20 cycles before the input is released and must not be taken before the edge that samples the release. The held side is then enumerated.
   * - ``test_link_down_held_while_other_host_reenumerates``
     - Link B drops in mid-traffic with a BAR0 write offered on RX B, and stays down while A goes through a hot reset of 50 to 150 cycles, is enumerated again and sends 20 window writes and 8 reads with configuration, BAR0 and doorbell traffic. Every window read of A must get a CA, ``CONT_STATUS`` must show contained with B in reset, and the record must keep B's link down. Once B's link returns the write must not be taken before the edge that samples the return, and the bridge re-arms.
   * - ``test_request_at_first_grant_after_flr``
     - With no other traffic, an FLR of each side is held for 100 cycles, and a configuration write, a configuration read or a BAR0 read of that side's host is then presented in the cycle after a grant. Each class and side has three rounds: the first grant after the release, the same with pieces held, and the first grant 40 or more edges after the release with pieces held. With pieces, four 512-byte reads of the other host have pieces held at the far completer of the failed side until RX has taken the request, and those reads must be answered before the release. Each request must get its completion within 2,000 cycles of the far completer resuming, judged by the model. A failed round is reported and followed by a global reset and a fresh enumeration, so that every failing round is listed when the test fails at its end.
   * - ``test_request_at_first_grant_after_hot_reset``
     - the same after a hot reset of each side

Performance and flow control (``test_perf.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_posted_throughput_both_directions``
     - 10,000 writes of 256 bytes in each direction at once, windows alternating so both header forms leave, no backpressure and credits returned 2 to 12 cycles after each TLP. The figure is (last header cycle minus first) / 9,999 on each TX. Every write is matched by the scoreboard.
   * - ``test_posted_latency_unloaded_every_size``
     - one write at a time for every size from 1 to 64 DW, both windows and both directions, from the cycle of the RX header handshake to the cycle of the TX header handshake
   * - ``test_one_beat_tlps_leave_back_to_back``
     - 32 reads of an unmapped segment per side with TX held until well after all are accepted; once TX is released their 32 UR completions must take 32 consecutive cycles
   * - ``test_write_waits_for_posted_data_credit``
     - with far posted data credit at zero, writes wait while completions on the same TX and writes the other way flow. With 16 credits exactly the first 256-byte write leaves, and all drain once credit returns
   * - ``test_writes_pass_reads_waiting_for_grants``
     - with TX held, 40 reads of an unmapped segment use every grant and leave reads waiting in the controller, and 16 writes sent after them still cross to the far side. Once TX is released all 40 completions arrive and the grants return

Reads (``test_reads.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~

Every test runs with random TX backpressure and RX gaps, both directions at once where it says so, and ends with the scoreboard's invariant checks and a comparison of both far memories.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_reads_both_directions_with_writes_mixed``
     - random reads up to 4 KB and writes from both hosts at once, random far completion sizes
   * - ``test_split_completions_interleaved_many_tags``
     - 64-byte far completions shuffled across tags, with more than 32 reads outstanding and the interleaving asserted
   * - ``test_unaligned_512_byte_and_4kb_reads``
     - unaligned 512-byte reads, whole 4 KB pages and reads that end near a page boundary, with 10-bit tags
   * - ``test_every_size_1_to_64_dw_at_several_offsets``
     - every Length of 1 to 64 DW at four offsets with trimmed byte enables, and all 16 byte enables of a one-DW read
   * - ``test_far_mrrs_128_256_and_512``
     - far MRRS 128, 256, 512 and a code above 512, with the number and size of pieces checked
   * - ``test_near_mps_128_and_256``
     - near MPS 128, 256 and a code above 256, with the number and length of the answers checked
   * - ``test_reads_wait_behind_writes_with_zero_posted_credit``
     - no posted header credit on TX Y: no piece passes the held writes, the writes drain once credit returns and the reads return the new data
   * - ``test_reads_wait_behind_writes_after_arrival_numbers_wrap``
     - the same after 300 writes per direction, so the ordering numbers have wrapped
   * - ``test_writes_drain_with_far_np_credit_zero``
     - 40 reads and then 16 writes from each host with far NP credit at zero in both directions: the writes drain
   * - ``test_write_then_read_same_bytes``
     - a read right behind a write of the same bytes returns the new data, also at far MPS 128
   * - ``test_write_then_far_completion_on_one_rx_with_destination_credit_zero``
     - a write and a far completion back to back on one RX with the destination's posted credit at zero: the write leaves first
   * - ``test_split_write_then_read_same_256_bytes``
     - far MPS 128 and posted data credit for one half of a 256-byte write: the read of the same bytes waits for the second part
   * - ``test_relaxed_ordering_answer_passes_blocked_write``
     - an answer to a read with Relaxed Ordering passes a write held by credit, and an answer without it waits
   * - ``test_unexpected_completions_dropped_logged_and_counted``
     - nine kinds of bad completion and three in the middle of a piece, with reporting on and off: cause 9, the header log, ``CNT_UNEXP_CPL``, Device Status, ERR_COR, and the read still completes
   * - ``test_poisoned_completion_sets_ep_on_every_answer``
     - EP on all 16 answers of a 4 KB read with one poisoned far completion, and on a one-piece read
   * - ``test_far_ur_and_ca_answered_as_one_cpl``
     - a far UR or CA on any piece gives one Cpl with the read's Byte Count, Lower Address and Length 0, the unsent pieces are not sent, and every tag is usable afterwards
   * - ``test_extended_tag_off_uses_tags_0_to_31``
     - with side Y's Extended Tag Field Enable clear only tags 0 to 31 are used, 32 at most outstanding, and 48 once it is set
   * - ``test_128_reads_outstanding``
     - exactly 128 pieces outstanding per direction at the peak
   * - ``test_invalid_segment_then_read``
     - a read and a write to an invalid segment, each followed by a good read: UR or drop, then data

Completion timeout and read throughput (``test_read_timeout.py``, ``test_read_perf.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_timeout_window_1_7_and_10_us_both_modes``
     - a dropped piece at T = 1, 7 and 10 us in Completer Abort and all-ones mode: the answer comes no earlier than T after the piece's header left TX Y and within the specification's bound, and a completion just under T is delivered as data
   * - ``test_timeout_window_50000_us_both_modes``
     - the same at T = 50,000 us, with side A in Completer Abort mode and side B in all-ones mode waiting at once. It is marked skip in ``make test`` and runs only when named, on the ``FREE_CLOCK=1`` build (see Long completion timeouts)
   * - ``test_timeout_window_5000_us_both_modes``, ``test_timeout_window_10_us_both_modes_at_once``
     - the sequence of the 50,000 us test at 5,000 and 10 us, also marked skip. The 10 us test runs on both builds
   * - ``test_completion_in_quarantine_dropped_and_logged``
     - a completion for a timed-out piece during its quarantine is dropped, logged with cause 9 and counted
   * - ``test_third_value_after_both_quarantined``
     - for each host, reads that the far side never answers at T = 2 us and then T = 1 us, each answered before the next is sent, so only their two tags are in quarantine when T = 3 us is written. The next read must be answered more than 1,725 and at most 1,973 cycles after its piece
   * - ``test_multi_piece_timeout_one_answer_late_data_dropped``
     - one piece of a split read times out: exactly one answer, and the other pieces' late data dropped without a log
   * - ``test_timeout_not_early_on_reused_tag``
     - tag model finding 3 at the top level
   * - ``test_far_ur_while_next_piece_issues``
     - tag model finding 4 at the top level
   * - ``test_far_ur_with_completions_blocked``
     - tag model finding 2 at the top level
   * - ``test_read_throughput_far_latency_1_5_us``
     - the read target: 512-byte reads against 863 cycles of far latency, 256-byte far completions, far MRRS 512, no backpressure
   * - ``test_read_throughput_both_directions_at_once``
     - the same reads from both hosts at once, checked against the target in each direction
   * - ``test_read_throughput_far_mrrs_256``, ``test_read_throughput_64_byte_far_completions``
     - the same with far MRRS 256 and with 64-byte far completions, measured and printed only

Long completion timeouts
~~~~~~~~~~~~~~~~~~~~~~~~

At T = 50,000 us a dropped piece is answered between 28,750,000 and 32,343,750 cycles after it leaves, and for nearly all of that time no TLP moves. The cycle loop of ``Env`` then has nothing to do, but cocotb's ``Clock`` is a Python coroutine that still wakes twice a cycle. The long tests of ``test_read_timeout.py`` therefore run on a build of their own, made with ``FREE_CLOCK=1`` and used by no other test. Its top is ``dv/tb/tnb_top_free_clock_tb.sv``, which has the ports of ``tnb_top`` and two more:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - port
     - function
   * - ``i_free_clock``
     - while low, the bridge runs on ``i_clk`` from cocotb as in every other build. While high, it runs on a clock generated in the wrapper (``--timing``), whose edges fall on the same multiples of 1,740 ps
   * - ``o_cycles``
     - rising edges of the bridge's clock from either source, read as differences because the count starts from a random value

The tests start the environment on a multiple of the period, so that both clocks agree, and spend every idle stretch of more than 1,000 cycles in ``fast_forward``:

- It starts at a rising edge, and only if both streams are idle, no credit return or far completion is due before its target cycle, and no TX valid or NP grant is high.
- It stops the cycle loop, both TX sinks and cocotb's clock, and a quarter period after the edge, with both clocks high, sets ``i_free_clock``. No Python runs from then until it wakes.
- It wakes at the target cycle (200 cycles before the next far completion or the end of the window) or when a TX valid or an NP grant rises, and adds the periods that passed to the cycle count.
- Three quarters of a period after the last edge, with both clocks low, it clears ``i_free_clock`` and restarts the loops, and cocotb's clock at the next edge time. The restarted loop samples the valid that woke it at that edge, as it would have without the fast forward.
- The edges counted by ``o_cycles`` over the stretch must equal the cycles added, or the test fails.

The build has no public signals other than the wrapper's ports, its model is compiled with -O2, and the command turns line coverage off (``SIM_COVERAGE=0``). None of these changes a cycle, and the assertions and bound property modules are in it as in every build.

``test_timeout_window_10_us_both_modes_at_once`` runs the sequence of the 50,000 us test at T = 10 us. The normal build runs it cycle by cycle, so the two builds must give the same cycles. On commit 86bc774 they did (``make test MODULE=test_read_timeout TESTCASE=test_timeout_window_10_us_both_modes_at_once``, once with ``FREE_CLOCK=1 SIM_COVERAGE=0``). The wrapper build spent 5,997 of the 6,323 cycles of the wait with the bridge clocked alone, in one stretch ended by its target cycle and one ended by the TX valid of an answer.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - cycle of
     - normal build
     - ``FREE_CLOCK=1``
   * - both pieces on TX
     - 426
     - 426
   * - both completions just under T taken on RX
     - 6,130
     - 6,130
   * - Completer Abort answer offered on TX A
     - 6,783
     - 6,783
   * - all-ones answer offered on TX B
     - 6,785
     - 6,785

The long runs below were made on commit 86bc774 with ``make test MODULE=test_read_timeout TESTCASE=<test> FREE_CLOCK=1 SIM_COVERAGE=0 TEST_TIMEOUT=43200``, outside CI, on the shared machine with other jobs running, the two tests at the same time. Both sides time a piece from cycle 426, and the window is given in cycles after the piece, answer delay included.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - test
     - result
     - cycles (clocked alone)
     - wall clock
   * - ``test_timeout_window_5000_us_both_modes``
     - passed. Window (2,875,000, 3,234,375 + 32]. Answers 3,234,267 cycles (Completer Abort, TX A) and 3,234,269 cycles (all-ones, TX B) after their pieces. Both completions just under T were taken on RX 46 cycles before T and delivered as data.
     - 3,234,755 (3,233,903)
     - 28 min

The 50,000 us test has no result yet. Its first run, started with the 5,000 us test, was stopped unfinished after 2 hours 36 minutes. With the bridge clocked alone a cycle took 0.52 ms here. About half of that is spent in the bound property module of ``tnb_npt_tags`` (``tnb_npt_tags_props``), because Verilator rebuilds the 256-bit stream of ``read_state_r`` for each of the 128 tags in its unpacking loop every cycle. At this rate the 50,000 us test takes about 4.7 hours.

Completion behind a burst of timeouts (``test_read_stamp_wait.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests look for a completion that waits so long behind synthesized answers that its arrival stamp falls more than half the stamp ring behind the retired writes. Host X fills all 128 tags with reads through window 0 at ``CPL_TIMEOUT`` = 1 us in Completer Abort mode. The far completer drops every piece but the last (tag 127), whose completion it holds until a set number of cycles after the first synthesized answer has started on TX X. Host Y then sends one-beat writes of 4 to 64 bytes back to back on the RX stream of that completion, and nothing is sent after them. TX backpressure and RX gaps are off, so that the writes arrive back to back.

Pieces of one-piece reads leave TX Y about every 4 cycles, so at most 18 of them time out on one wheel step. The split variants use three 4 KB reads and one of 3,968 bytes at far MRRS 128, which puts 64 pieces on one wheel step.

We check that every read gets exactly one answer (one Cpl with CA for a timed-out read, the far data for the answered one), counted on TX X as well as by the scoreboard. The answered read's completion may wait behind writes received before it and be delayed by later ones. It must start on TX X within 2,000 cycles of the last of these: the last write of the run started, the last synthesized answer started, and the completion credit returned. Where completion credit on TX X is held, the scoreboard's check of each synthesized answer against its timeout window is waived, because the specification bounds that answer only while TX X has credit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - case
   * - ``test_stamp_wait_40_writes``, ``test_stamp_wait_70_writes``, ``test_stamp_wait_100_writes``
     - one-piece reads, completion released at the first synthesized answer, 40, 70 or 100 writes behind it
   * - ``test_stamp_wait_100_writes_late_in_timeouts``
     - the same with 100 writes, released 400 cycles later, near the last wheel step
   * - ``test_stamp_wait_100_writes_side_b``
     - host B reads, released after 40 cycles, 100 writes from host A
   * - ``test_stamp_wait_split_100_writes``, ``test_stamp_wait_split_70_writes_between_steps``
     - split reads, released at the first wheel step with 100 writes, or 60 cycles later with 70 writes
   * - ``test_stamp_wait_credit_held_70_writes_side_b``, ``test_stamp_wait_credit_held_100_writes``
     - completion credit of TX X held from the last piece until 32 cycles after the last write, completion released 100 cycles after the first synthesized answer, so every write passes it
   * - ``test_stamp_wait_writes_stop_nothing_after``
     - the 100-write credit case, watched for 30,000 cycles if the answer does not come
   * - ``test_stamp_wait_64_writes``, ``test_stamp_wait_credit_held_64_writes``
     - 64 writes, without and with the credit held, so that a synthesized answer is pushed while the retire pointer stands exactly 64 numbers from its stamp
   * - ``test_stamp_wait_70_writes_mid_timeouts``
     - 70 writes, released 200 cycles after the first answer, so the answered read waits in the descriptor pick behind synthesized answers

With ``make test MODULE=test_read_stamp_wait`` all thirteen tests pass. The answered read started 23 or 24 cycles after its completion had been taken on RX Y, after 6 of the later writes. With the credit held it started 31 to 33 cycles after the credit returned, after all 70 or 100 writes had passed it. The suspected hold was not seen at these sizes.

The two 64-write tests first stopped on ``a_inputs_legal`` of the completion queue (cycles 1236 and 1308), where a synthesized answer carrying the bypass bit and stamp 0 is pushed while the retire pointer stands exactly 64 numbers from that stamp. The queue never compares the stamp of a bypass entry, so the input rule of ``tnb_ord_queue_props`` now leaves it free, and the queue proof passes with the rule so changed. Both tests pass since.

``test_stamp_wait_70_writes_mid_timeouts`` first stopped on ``a_stamps_legal`` of the ordering properties in ``u_ord_ba`` (cycle 1254). The answered read's completion, without the bypass bit, reaches ``tnb_ord`` 6 numbers behind the write numbering, past the lag of 4 that the ordering proof then assumed, after waiting behind synthesized answers in the descriptor pick. A completion may always wait behind later writes, and the queue compares stamps without ambiguity up to half the ring, so the proof now allows a completion stamp to trail the numbering by less than half the ring (63 numbers at the package size) and passes at both reduced sizes with that window. The test passes since.

The same three cases were first run on a build without the bound properties (``SIM_PROPS=`` with a separate ``BUILD``), outside CI. There every read got one answer and the scoreboard was clean. In the 70-write case the answer started 67 cycles after its completion, after 19 of the later writes, which is the start of the suspected hold and well short of 64 numbers.

Grant budget (``test_read_budget.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Side A runs at MPS 256, where a 4 KB read costs 80 beats, and side B at MPS 128, where it costs 96. A monitor checks every grant pulse in all-ones mode against a lower bound of the bridge's budget built from the reads the test has sent and not yet seen answered.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_grants_at_rest_in_both_modes``
     - 32 grants at rest in Completer Abort mode, 11 or 9 in all-ones mode once the earlier grants are used, and 32 again when the mode is cleared
   * - ``test_held_large_reads_stay_within_budget``
     - 4 KB reads held by the far completer: exactly 11 or 9 accepted, one more for each read answered, and posted writes delivered both ways meanwhile
   * - ``test_small_reads_allow_more_outstanding``
     - 60 reads of 64 bytes all accepted, and a mix of 4 KB and 64-byte reads admitted exactly as the budget allows
   * - ``test_switch_to_all_ones_above_budget_stops_grants``
     - all-ones mode set with 14 large reads outstanding: no grant for over 1,000 cycles, and grants return only as reads are answered, never over the cap

Tag tracker unit testbench (``test_npt.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tnb_npt`` has a testbench of its own, built as a second Verilator group with ``tnb_npt`` as its top. It plays the egress of the far side (issues pieces with the ready tag and reports their start), the far completer (completion parts as rx presents them), the Cpl queue of ord and the egress of the near side, and checks every output against its own model of the specification on every cycle: answers field by field with their data, descriptors, tag use, unexpected-completion reports, abandons, and the timeout window.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - adds
   * - ``test_read_sizes_offsets_and_byte_enables``
     - every size of 1 to 128 DW at every DW offset of a 512-byte block at MRRS 128 and MPS 128, a share of offsets at the other five MRRS and MPS settings, and all 16 byte enables of one-DW reads
   * - ``test_four_kilobyte_reads``
     - 4 KB reads with four byte enable pairs at all six settings
   * - ``test_interleaved_completions_64_byte_splits``
     - 750 random reads, 64-byte splits in random order across tags, full backpressure
   * - ``test_all_tags_busy_and_reused``, ``test_far_extended_tag_off_uses_32_tags``
     - all 128 (or 32) tags held, ready low, then reuse
   * - ``test_poisoned_completion_sets_ep_on_every_answer``
     - EP on every answer of a read with a poisoned part
   * - ``test_far_ur_and_ca_on_one_piece``
     - UR or CA on the first, a middle or the last piece, also after data: one answer, orphan data dropped without a report, unissued pieces abandoned
   * - ``test_unexpected_completions_logged``
     - 19 kinds of unexpected completion and a duplicate after the last part, each reported with its header, and the read then completes
   * - ``test_completion_timeout_1us``, ``_7us``, ``_10us``
     - a silent read, a missing middle piece, a half-answered piece and a timeout with pieces unissued, in both answer modes
   * - ``test_timeout_value_taken_when_piece_starts``
     - a change of T applies only to later pieces
   * - ``test_third_value_with_only_quarantined_tags``
     - reads at T = 2 us and then 1 us time out, and with only their tags in quarantine T = 3 us times the next read. With every other tag held, each quarantined tag returns within 2(T + T/8) of its own T
   * - ``test_far_pending_while_pieces_outstanding``
     - ``o_far_pending`` is high from a few cycles after a piece starts until its read is answered or it times out, and low otherwise, through the quarantine of the timed-out tag
   * - ``test_late_completion_dropped_in_quarantine``, ``test_quarantine_ends_within_window``
     - a late completion is reported, an orphan's is not, and the timed-out tag returns after more than 2T and by 2(T + T/8)
   * - ``test_aborted_part_waits_for_timeout``
     - a part aborted by rx does not count, and the read times out
   * - ``test_far_ur_with_completions_blocked``, ``test_timeout_not_early_on_reused_tag``, ``test_far_ur_while_next_piece_issues``
     - tag model findings 2, 3 and 4
   * - ``test_emission_bank_conflict``, ``test_read_tags_back_to_back``
     - the bank conflict and back-to-back issue decisions of the tag model
   * - ``test_read_throughput_512_bytes``
     - cycles per 512-byte read answered with 256-, 128- and 64-byte far completions, printed only

Timer wheel unit testbench (``test_wheel.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tnb_npt_wheel`` runs under a small wrapper (``dv/tb/tnb_npt_wheel_tb.sv``) that makes its clock with a 2 ns period, so that the 28.75 million cycles of a 50 ms timeout need no Python work per cycle. It is a third Verilator group, built with ``--timing``. Time is counted in cycles at 575 per microsecond. The test plays the tag tracker: a piece issued in a cycle joins the wheel that ``o_active`` shows, is stamped with that wheel's slot plus 9 (Design review, First review, case 1), and expires in the first cycle in which the wheel shows its stamp. ``i_busy`` of a wheel is high from the cycle after its first piece until the cycle after its last expiry. Every piece must expire more than 575T and at most 575 x 9T/8 cycles after its issue, from the arithmetic of Completion timeout.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_window_1_and_7_us_from_every_cycle_of_a_slot``
     - a piece issued in every cycle of eight slots at T = 1 us and at T = 7 us, which meet every phase of the prescaler, and in the first cycle after T is loaded, against the window rounded up to a whole cycle
   * - ``test_window_8_us_from_every_cycle_of_a_slot``
     - a piece issued in every cycle of two slots at T = 8 us, where a slot is one microsecond
   * - ``test_window_50000_us_early_and_late_in_a_slot``
     - T = 50,000 us: pieces in the first cycle after reset and in the first, second, a middle and the last cycle of a slot and the first of the next. The run simulates about 39.5 million cycles and prints its wall time.
   * - ``test_two_wheels_and_a_third_value``
     - pieces at T = 3 us, then 5 us while those are out, then a third value of 2 us written while both are out: those pieces are timed with 5 us, and pieces issued once the 3 us ones have expired get 2 us on the freed wheel
   * - ``test_quarantine_end_from_every_cycle_of_a_microsecond``
     - at T = 1, 7 and 3 us, loaded in turn into the active wheel, a tag entering quarantine in each cycle of a microsecond leaves at the tick that ``o_quar_until`` names, more than 575T and at most 575 x 9T/8 cycles after its entry

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - target
     - figure
     - measured by
   * - posted throughput, each direction at once, 10,000 writes of 256 bytes, prompt credit return
     - at most 5 cycles per write
     - ``make test MODULE=test_perf``, ``test_posted_throughput_both_directions``
   * - posted latency, unloaded, first beat in to first beat out
     - at most 12 cycles
     - ``make test MODULE=test_perf``, ``test_posted_latency_unloaded_every_size``
   * - 512-byte reads against 1.5 us of far latency
     - at least 85 % of the posted figure
     - ``make test MODULE=test_read_perf``, ``test_read_throughput_both_directions_at_once`` and ``test_read_throughput_far_latency_1_5_us``
   * - every outstanding request completed after a link-down
     - within 1,000 cycles
     - ``make test MODULE=test_cont``, ``test_containment_bound_all_tags_and_budget``

Cover points
------------

Directed stimulus hits most points by construction. The points that depend on timing or random choices are asserted in the test that needs them, so a run that misses one fails.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - cover point
     - test
     - asserted
   * - every cause 1 to 12 that applies to this release, posted and non-posted where both exist
     - ``test_errors`` cases
     - by construction
   * - each of ERR_COR, ERR_NONFATAL and ERR_FATAL both sent and held back
     - ``test_error_message_enables_every_combination``
     - yes
   * - a second error of a class while its message is pending on TX
     - ``test_error_message_sent_once_while_pending``
     - by construction
   * - Length against beat count, tlast early and late, posted and non-posted
     - ``test_malformed_tlps_dropped_and_logged``
     - by construction
   * - Max_Payload_Size 128, 256 and a code above 256
     - ``test_malformed_tlps_dropped_and_logged``
     - by construction
   * - global reset with both RX streams inside a TLP and a TX TLP held by tready
     - ``test_global_reset_in_mid_traffic_both_directions``
     - yes
   * - a TLP presented on RX in the cycle of reset release, and a read at the first grant
     - ``test_global_reset_in_mid_traffic_both_directions``
     - by construction
   * - all 32 grants in use with reads waiting in the controller
     - ``test_writes_pass_reads_waiting_for_grants``
     - yes
   * - far posted data credit for exactly one write
     - ``test_write_waits_for_posted_data_credit``
     - yes
   * - 32 one-beat TLPs waiting at one egress
     - ``test_one_beat_tlps_leave_back_to_back``
     - yes

Tables and length errors (``test_tables.py``, ``test_length.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_table_registers_read_back``
     - segment entries of both windows and the whole requester-ID table written as one- and two-DW writes, including writes across the window 0 and window 1 tables and across the last entry and ``RID_CTRL``, read back against the field layout, then the table in use with invalid entries holding live IDs
   * - ``test_length_mismatch_by_several_beats``
     - window, configuration and BAR0 writes whose beat count misses Length by two or more beats, early and late, each logged once, none of its beats forwarded or applied, and the writes on either side of it intact
   * - ``test_length_mismatch_back_to_back_bursts``
     - random bursts of good writes and bad-length TLPs with no RX gaps on both sides, with far MPS 128 in one round

Credits (``test_credits.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_completion_credits_tight_mixed``
     - CPLH 2 to 4 and CPLD 1 to 3, returned slowly or held, with a full local completion queue of mixed completions with and without data. CPLD held at zero lets completions without data leave, and CPLH held at zero stops the class while posted writes keep leaving. Covers a local completion queue full and headers offered with exactly the credit they need.
   * - ``test_posted_credits_tight_mixed_sizes``
     - PH 1 to 3 and small PD windows with random writes of 1 DW to 256 bytes, including far MPS 128, and a write one credit short that leaves only once the credit that makes it fit returns

Credit return across a link reset (``test_credit_return.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each test gives one TX a credit window of a single TLP in one class and returns the credits of every TLP a few cycles after TX takes it. TX tready falls at the end of a TLP, so the next header of the class waits on the port, and the side of that TX then goes through a link down or hot reset. The controller returns credits only for TLPs whose headers it took. After the side is enumerated again and both hosts arm, the class must flow again. A failure prints the credits that the controller model holds free on the TX.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_posted_header_credit_after_hot_reset_side_a``, ``..._side_b``
     - one posted header credit, 54-DW writes from the other host held on the header at a hot reset, then 8 writes that must all leave
   * - ``test_completion_header_credit_after_link_down_side_b``, ``..._side_a``
     - one completion header credit, an answer to the side's own read held on the header at a link down, then the re-enumeration and 8 reads that must be answered with data
   * - ``test_piece_header_credit_after_hot_reset_side_b``, ``..._side_a``
     - one non-posted header credit, a piece of the other host's read held on the header at a hot reset, then 8 reads through that side that must be answered with data
   * - ``test_posted_data_credit_after_hot_reset``
     - wide header credit and posted data credit for one 256-byte write on TX A, a 256-byte write held on the header at a hot reset of A, then a 16-DW write from host B that must leave
   * - ``test_reenumeration_after_link_down_with_two_completion_credits``
     - two completion header credits on TX B, held while idle so that an answer waits on the port with another behind it, then a link down of B. Every configuration request of the re-enumeration must complete

With each window one credit wider (PH 2, CPLH 2, NPH 2, PD 20, and CPLH 3 in the last test) every sequence completes even if the credits of the dropped TLP never come back, so each test depends on exactly the credits it checks.

Credits across events (``test_credit_events.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every credit class of both TXs is checked, none infinite. A watch in the test takes every header taken on each TX and checks it against the ``_limit`` and ``_infinite`` inputs driven in that cycle, with consumed counters of its own that only the global reset clears. A header taken before a link down or hot reset cuts its TLP counts as consumed, as the controller model counts it. At the end of each round the watch's counters must equal the controller model's.

The class tests narrow one class on one TX and leave the others wide. Each round causes one event of the side of that TX at one moment: a header of the class waiting on the port with tready low, the payload held after TX took the header, the class run dry with its credit returned 4 to 6 cycles before the event, and nothing in flight. An egress stall has no idle moment, and its third moment is credit starvation. After each event the failed side is enumerated again, ``CONT_DROPPED`` is checked, both hosts arm, and writes and reads both ways must be delivered and answered with data, with the scoreboard and far memories clean. Reads of the live host outstanding at the event must be answered within 1,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_posted_header_window_one_each_event``, ``test_posted_data_window_two_each_event``
     - PH 1 on TX B, and PD 2 on TX A with writes of 1 to 8 DWs, 15 rounds of link down, hot reset, FLR, Initiate FLR and egress stall at the four moments
   * - ``test_np_header_window_one_each_event``, ``test_np_data_window_zero_each_event``
     - NPH 1 on TX A, and NPD 0 with NPH 2 on TX B, so pieces, which carry no data, need no data credit. The payload moment is replaced by the port, because pieces have no payload
   * - ``test_completion_header_window_one_each_event``, ``test_completion_data_window_two_each_event``
     - CPLH 1 on TX B, and CPLD 2 on TX A with reads of 1 to 8 DWs, answers to the narrow side's own reads
   * - ``test_posted_header_credit_return_sweep``, ``test_np_header_credit_return_sweep``, ``test_completion_header_credit_return_sweep``
     - one header credit that lets the waiting TLP out returned 2 to 9 cycles before a link down, hot reset or FLR, so the header is granted, presented or taken around the cycle the event is acted on
   * - ``test_writes_drain_with_zero_posted_while_reads_wait``
     - PH 0 and NPH 0 on TX B, 12 reads then 24 writes from host A, and host B's reads whose answers wait behind those writes. With two PH credits back every write and answer leaves and no piece does, then one NPH credit answers every read with data
   * - ``test_credits_in_one_large_step_after_long_stall``
     - no credit returned on TX B for 10,000 cycles under writes and reads of both hosts, then a window of 2,048 header and 32,768 data credits in every class in one cycle, the most the rule admits
   * - ``test_other_side_event_while_tx_starved``
     - header windows of two on both TXs, one TX used up and held with writes, pieces and answers waiting, then a link down, hot reset, FLR or Initiate FLR of the other side. The starved side's reads get one synthesized answer each once its credit comes back
   * - ``test_bound_after_link_down_live_tx_posted_starved_ca``, ``..._all_ones``
     - PH 0 on TX A with tready high and 24 reads of host A waiting at a slow far completer, for NP credit on TX B and behind host B's writes when link B goes down. All are answered within 1,000 cycles
   * - ``test_consumed_counters_wrap_then_link_down``
     - 4,200 writes of 256 bytes toward B, so the PH and PD consumed counters of TX B wrap, then a link down of B and traffic after re-arm
   * - ``test_all_ones_grants_after_events``
     - host A in all-ones mode at MPS 256 holds exactly 11 unused grants at rest before and after each of eight events of either side, with its reads of 4 KB, 512 and 64 bytes waiting at the event
   * - ``test_stall_with_class_credit_never_returned``
     - PH 1 on TX B and NPH 1 on TX A, the one credit used and never returned. The egress stall of that side leaves nothing waiting for the credit, so the bridge re-arms without it, reads flow, and the class flows once the credit comes back

With ``make test MODULE=test_credit_events`` all 17 tests pass. In the sweeps the waiting header is taken 4 cycles after the edge that first samples the returned limit. Across a link down or hot reset it is taken only if that falls before the edge that samples the event input, and is never sent otherwise, which the rule for a failed side's own TX allows. Across an FLR it is always sent, as late as 2 cycles after that edge. In the bound tests the last answer came 37 cycles after the link down in Completer Abort mode and 252 cycles after it in all-ones mode.

Doorbells, scratchpads and MSI-X (``test_msg.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The message model (``dv/tb/msg_model.py``) keeps, per side, ``DB_STATUS``, ``DB_MASK``, ``EVENT_VECTOR``, the 16 scratchpads, the MSI-X table and the PBA, and reads MSI-X Enable and Function Mask from the configuration model. A function reset or the global reset gives a side a new set of registers at their reset values. The model decodes BAR0 accesses in 0x200 to 0x2FF and 0x3000 to 0x3FFF, and passes the other DWs of a two-DW access to the general register model.

A BAR0 write that covers ``PEER_DB_SET`` or a ``PEER_SPADn`` becomes a peer write holding only its peer DWs with all byte enables set. The scoreboard stamps it with the number of posted writes predicted on TX Y so far and applies it once that many have been seen there, so it never reaches TX. Applying a doorbell raises a vector for each bit that rises while unmasked in ``DB_MASK``. A raised vector is owed as an MSI-X write on TX Y, or sets its PBA bit while it may not be sent, and every RX TLP of a side lets that side's PBA vectors go once they may be sent. The scoreboard recognises an MSI-X write by its address, keeps it out of the far memory and the posted-write order, and checks that:

- it matches an owed write field by field (address, data, header form, Requester ID, Tag, TC, attributes and byte enables);
- at least as many posted writes had been seen on TX Y as were stamped on its peer write;
- vectors raised together leave lowest first.

The moment the RTL applies a peer write cannot be seen at the ports. A read of a register that a peer write may still change (queued, or applied fewer than 64 cycles ago) leaves the bits it touches open, and the tests read exact values only once the streams are quiet. A vector raised again while its MSI-X write is owed may give a second write, because the first may already have been built, and the model accepts one or two.

Every test also checks its results directly from the specification: it recognises the MSI-X writes of the entries it programmed in the TX log and compares the vectors and their order, and it compares register reads with the values the specification gives.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_msix_never_passes_doorbell_data_both_directions``
     - 96 rounds per direction, both at once, in batches of eight. Each round writes 1 to 5 random window writes and then rings its own doorbell, with TX backpressure of 0.4 and posted credit (PH 4, PD 48) held for 20 to 400 cycles at random. When each MSI-X write is seen, every byte written before its doorbell must already be in the far memory.
   * - ``test_msix_masks_pba_and_doorbell_mask``
     - a vector masked in its entry, under Function Mask and with MSI-X Enable clear sets its PBA bit, sends nothing and fires once on unmask. A vector raised twice while pending is sent once. ``DB_MASK`` sets the doorbell without the interrupt and unmasking it sends nothing. Three bits in one write give three MSI-X writes, lowest first, and bits already set give none. Both directions.
   * - ``test_db_status_clear_and_peer_set_meeting_clear``
     - write 1 to clear with 0, with some bits and with all ones. Then host Y clears bit 12 back to back with no RX gaps while host X sets it 24 times, each set after the previous interrupt: every set gives its MSI-X write, so none was lost to a clear in the same cycle. Both directions.
   * - ``test_scratchpads_local_and_peer_behind_data``
     - local scratchpads written and read as one and two DWs, a partial write ignored, then 24 rounds per direction of data followed by a ``PEER_SPADn`` write under posted credit stalls. Host Y polls the scratchpad, and when the new value appears all the data must be in its far memory.
   * - ``test_two_dw_peer_writes_and_peer_aliases_read_zero``
     - two peer scratchpads in one write, a local ``SPAD15`` with ``PEER_SPAD0``, ``PEER_SPAD15`` with the DW after it, ``PEER_DB_SET`` with the local ``EVENT_VECTOR`` and with the DW before it: only the peer DWs apply. ``PEER_DB_SET`` and ``PEER_SPADn`` read 0 on both sides, alone and in two-DW reads.
   * - ``test_msix_table_pba_read_back_and_reset_values``
     - reset values out of random state, all 32 entries written in random order as one- and two-DW writes and read back (address bits 1:0 and Vector Control bits 31:1 read 0), a read across two entries, PBA writes ignored, ``EVENT_VECTOR`` bits 4:0, then the reset values again after a global reset
   * - ``test_global_reset_with_doorbells_in_flight``
     - a global reset while doorbells, scratchpad writes and data drain under TX backpressure of 0.6 in both directions: reset values after it, no MSI-X write from before it, and doorbells working once programmed again
   * - ``test_peer_writes_toward_contained_side_dropped_and_counted``
     - a window write and two peer writes held by zero posted credit toward B when B's link drops, then eight peer writes from A while contained: ``CONT_DROPPED`` counts all eleven and nothing reaches B
   * - ``test_event_vector_on_live_side_after_link_down``
     - a link down of each side in turn raises ``EVENT_VECTOR`` (set to 9, with vector 31 also programmed) on the other side, and both links down in one cycle raise nothing


The two containment tests of ``test_msg.py`` drive ``i_link_up`` and tell the message model of the event themselves.

Message register reads (``test_msg_reads.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests read the message block (0x200 to 0x2FF) and the MSI-X region (0x3000 to 0x3FFF) of both sides and compare every DW with the completion the model predicted for that read. The scoreboard keeps that prediction on the request, so a test can report the DWs that differ. MSI-X Enable stays clear, so a doorbell rung by the peer sets its PBA bit unless ``DB_MASK`` masks it, and no MSI-X write leaves. A two-DW read at 0x2FFC or 0x3FFC would cross a 4 KB boundary, which makes it malformed, so neither is sent.

A read is sent behind a write with no idle cycle between them when both are queued on RX in the same cycle with RX gaps and TX backpressure off. The test checks at the port that RX took the read's header in the cycle after the write's last beat, and fails the case otherwise. The read must return the written value, because the specification has a BAR0 read see every BAR0 write that RX took before it (Interface specification, BAR0 register map). A write right behind a read of the same DW is not sent, because a posted write may pass a read and the specification leaves that order free.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_every_dw_one_and_two_dw_reads``
     - distinct values written to every DW of both regions but the peer registers, doorbells rung by the peer so that ``DB_STATUS`` and the PBA are not zero, then every DW read as a one-DW read and as a two-DW read starting at it, from 0x1FC to 0x2FC and from 0x3000 to 0x3FF8. The spans cover the edges of each register group, the DWs after the table and after the PBA, and 0x300 after the message block. Offsets not listed must read zero.
   * - ``test_write_then_read_back_to_back``
     - a one-DW write to ``DB_STATUS``, ``DB_MASK``, ``EVENT_VECTOR``, ``SPAD0``, ``SPAD9``, ``SPAD15`` and each DW of MSI-X entries 0, 17 and 31, each followed at once by a one-DW read of it and by two-DW reads that cover it with the DW after and before it. Every value written changes the DW in the model. A two-DW write of the DW and the one after it, read back at once as two DWs, unless that DW is a peer register. Both sides, 138 pairs.
   * - ``test_write_then_read_after_idle_cycles``
     - the same write and one-DW read with 1 to 8 idle cycles between them, measured at the port, for ``SPAD0``, ``DB_MASK``, ``EVENT_VECTOR`` and each DW of entry 31 on both sides
   * - ``test_random_mix_both_sides``
     - 700 operations per side on both sides at once, with RX gaps and TX backpressure of 0.3: one- and two-DW writes anywhere in both regions, peer doorbell and scratchpad writes, and one- and two-DW reads, many of them of a DW written just before and queued behind that write. At least one read per side must have followed a write of a DW it covers with no idle cycle. Every DW is read again once the peer writes have settled.

With ``make test MODULE=test_msg_reads`` all four tests pass.

Containment (``test_cont.py``, ``test_cont_events.py``, ``test_cont_regs.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller model drives ``i_link_up``, ``i_hot_reset`` and ``i_flr``. On a link down or hot reset it cuts the TLP in flight on RX, discards a partial TLP on TX and drops what it had queued, and the far memory of that side forgets its requests. On an FLR it keeps presenting the TLP in flight once ready rises and keeps the far completions it holds, but drops its host's queued requests. It forgets its unused grants at the start of every function reset of its side, ignores grant pulses in the two cycles after the input changes, counts a TLP whose header TX took before the cut as received and returns its credits as for any other, and keeps its credit limits cumulative across the reset. For an Initiate FLR the reset starts when the completion of the write is seen on TX. The non-posted TLPs it had queued on grants from before the reset are never sent, and their host is told that no completion will come. One already presented on RX and not yet taken is withdrawn too, because the bridge may have forgotten its grant by the next edge. A count of more than 32 unused grants fails the test. An egress stall starts a reset that the controller is not told of, so in that test a 33rd grant pulse restarts the count.

The model applies an event when the test drives its input, resets the failed side's configuration space, BAR0 registers, tables and per-side containment registers, and handles window traffic received while contained at ingress (a write dropped and counted, a read answered with one Completer Abort or all-ones answer as the requester side's ``ALL_ONES`` selects). Containment comes before the window checks, so while contained a window request is dropped or answered even if its segment is invalid, its Requester ID misses or the far side's Bus Master Enable is clear. Re-arm is taken from the first ``CONT_STATUS`` read that shows the bridge armed after both sides armed.

The model decides most TLPs when they take their place on the RX stream, but a far completion only in the cycle RX takes its header, from the state of that cycle. The far memory keeps its completions across an FLR, and the bridge takes them after the function reset, when a completion longer than the reset Max_Payload_Size of 128 bytes is malformed (cause 1, Fatal Error Detected) and never reaches the tag tracker. TLPs queued behind such a completion wait for it, so the model still decides in RX order. A completion whose header RX takes in the three cycles after an FLR input rises or an Initiate FLR completion starts may still be in the receive pipeline when the function reset begins, and the model takes it as discarded without a log. A completion dropped before the tag tracker is not sent again by the far memory, so its piece is left to time out. After an FLR the read of that piece has already had its synthesized response at the event, so nothing more is sent to its host, and the tag stays held until the timeout and quarantine of the piece end. For a piece of a read that has ended the Requester ID of the completion is not checked.

Requests taken behind an Initiate FLR write are decided when they take their place on the stream, like any other TLP, from the state before the reset. At the event the model holds their completions through the reset:

- a configuration request is completed exactly once, after the reset has ended, with the Completer ID from before it. A configuration read may return the register as it was before the reset or as the reset left it;
- a BAR0 read or a refused request is completed the same way or not at all, because the model cannot see whether it had left the receive pipeline when the reset began;
- a BAR0 write of segment base bits, which the reset keeps, leaves the half it wrote at either value until a BAR0 read shows which. A write of ``CONT_CAUSE`` or ``CONT_DROPPED`` leaves the record or the count open until software clears it again;
- window requests are dropped as for any failed side.

A completion of such a request before the reset has ended is an error. The last request behind the write can be taken in the cycle after the Initiate FLR completion starts, so the model settles the queue after that cycle. A posted TLP that RX had not taken by then is taken after the reset, and the model decides it again from the reset state, ahead of any TLP queued after it. A non-posted TLP not taken by then was withdrawn by the controller and owes nothing.

The timing of an event against TLPs in flight is not fixed at the ports. The scoreboard takes as the event's boundary the edge two cycles after the one that samples the input, or one cycle after the edge at which the completion of the Initiate FLR write is taken or the egress stall arises, and a TLP whose header is taken by then has started. A TLP whose header was presented on the port by the boundary (``tvalid`` high, taken or not) has begun, and it is accepted whenever ``tready`` takes it. The controller model records the edge at which each header was first presented. Behind that TLP, the first TLPs to start after the boundary may still be ones from before the event, because the egress may have chosen them already. The controller model reports ``tready`` at every edge, and behind the TLP on the port the scoreboard allows:

- one such TLP on a TX whose ``tready`` was high at the boundary edge and the edge before it;
- two on a TX whose ``tready`` was low at either of those edges, because a second chosen header can then wait in the TX register slice;
- none on a TX cut by a link down or hot reset of its own side, where the TLP on the port is not accepted either;
- on the TX of a side that stalled, the number that the beat on its port allows, which here counts the TLP on the port too (see the stall tests below).

These are counted over every kind of TLP on that TX, so a TLP from before the event must be among the first ones to start. On codes 3 and 4 the failed side's TX gets the same allowance as the live side's. At an event the scoreboard turns what it still expects into what may happen:

- a write from before the event may arrive only if its first part has started, the writes that arrive keep their order and are never duplicated, and the rest are dropped. None arrives after re-arm. The second part of a split write to a failed side must not arrive late either;
- a read of the live side gets its real answer only if the first completion has started, and otherwise exactly one synthesized answer. A real answer in its place is reported as real data after the event. A read of the failed side gets nothing that starts later. No piece of a read from before the event starts later;
- the model builds a timeout answer only when it is seen on TX, so at an event the scoreboard builds the timeout answer of each read of a failed side whose timeout window has opened by the boundary, with the Completer ID and ``ALL_ONES`` that the side held before its reset, and accepts it if it started by the boundary;
- local completions, error messages and MSI-X writes toward the failed side may not start later, and no beat is taken on a TX whose link is down;
- ``CONT_DROPPED`` is checked against the writes that went missing since it was last read or cleared: writes received whole and not delivered are counted, and writes cut on RX or TX, or received on the failed side within 64 cycles of the event (possibly still in its receive pipeline, where the function reset discards them uncounted), may be counted.

The egress stall event has no input at the ports. It comes between ``STALL_TIMEOUT`` and ``STALL_TIMEOUT`` plus 1 us after the last header on the stalled TX when a TLP waits at its egress from that header on, as in the stall tests, so the stall test keeps the live host quiet over that window, applies the event to the model at its start and takes the edge after its end as the boundary.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_link_down_each_side_mid_traffic_then_rearm``
     - link down of A, then of B, with writes and reads from both hosts and the failed RX inside a TLP. Every read of the live side answered within 1,000 cycles with data or a CA, the failed side's reads never answered, ``CONT_STATUS``, ``CONT_CAUSE`` from both sides, a posted write presented in the cycle the link returns refused with cause 4, re-enumeration, ``CONT_DROPPED`` against the writes lost, re-arm from both sides in both orders, and traffic after it against the model
   * - ``test_hot_reset_and_flr_each_side_mid_traffic``
     - the same for a hot reset and an FLR of each side alone, with side B in all-ones mode. A far completion kept across the FLR and longer than 128 bytes is logged as malformed after the reset, so the first cause logged after it may be 1 instead of the 4 of the write in the first cycle
   * - ``test_link_down_in_split_read_partly_issued``
     - a 4 KB read in eight pieces with three issued (far NP credit 3, held), two 64-byte completions back for each. The far link drops: one all-ones answer. The requester's link drops: no answer, and the far completions that follow dropped without a log or count. After each re-arm a read reusing the tag gets its own data
   * - ``test_containment_bound_all_tags_and_budget``
     - with TX X held until the far link drops: 128 arrived 512-byte reads and 32 more in the NP queue in CA mode, and 4 KB reads at the grant budget in all-ones mode at near MPS 256 and 128. In all-ones mode the grants issued before ``ALL_ONES`` was set are first used by register reads, and the controller must then hold 11 or 9 unused grants. The figure from the event to the last answer beat is printed as ``RESULT`` and must be at most 1,000 cycles. A real answer to a read whose first completion had not started is reported as the known limitation of the tag tracker
   * - ``test_link_down_with_completions_queued_toward_failed_side``
     - host B's window and BAR0 reads answered into a held TX B when link B drops: nothing from before the event leaves on TX B after the link returns, and reads that reuse the tags get their own data
   * - ``test_link_down_with_unstarted_writes_ahead_of_completion``
     - writes from A held by zero posted credit at B, and B's read of A whose answer waits behind them: link A drops, the writes are counted and the read is still answered within the bound
   * - ``test_link_down_while_write_payload_trickles``
     - a 256-byte write under 85 % RX gaps cut after two payload beats by link A dropping: never delivered, counted or not
   * - ``test_both_sides_fail_in_one_cycle``
     - both links drop in one cycle under traffic: side A recorded, no read answered, both re-enumerated and re-armed
   * - ``test_second_event_while_contained_keeps_record``
     - a hot reset of B while contained after link A dropped and A armed: the record keeps A's event and A's armed bit clears
   * - ``test_rearm_in_each_order_and_with_one_side_missing``
     - one side armed (twice) leaves the bridge contained for 2,400 cycles, then re-arm with A first and with B first
   * - ``test_window_traffic_while_contained``
     - five writes and four reads of the live host while contained and quiet: ``CONT_DROPPED`` exactly 5, CA and all-ones answers, ``CONT_HDR`` the first write's header
   * - ``test_long_writes_while_contained_counted``
     - six writes of two to four payload beats from the live host while contained and quiet: ``CONT_DROPPED`` exactly 6 and nothing delivered
   * - ``test_flr_in_mid_write_discards_rest_of_tlp``
     - FLR of B after the header and two payload beats of a 256-byte write whose last beats hold a configuration write and a BAR0 write header, presented after the FLR ends: nothing applied or logged
   * - ``test_flr_then_late_completion_for_held_tag``
     - a far FLR with a piece held at the completer: one CA, then the completion after the FLR dropped without a log or count
   * - ``test_initiate_flr_completion_first``
     - host B writes Initiate Function Level Reset under traffic from A: the completion arrives, then code 4 is recorded for B
   * - ``test_egress_stall_contains_and_live_host_keeps_access``
     - B's far credits frozen with ``STALL_TIMEOUT`` 4 us after A's writes and reads: ``CONT_STATUS`` polled from A shows the event no earlier than 4 us and no later than 5 us after the last header on TX B, A's reads are answered within the bound, writes and reads from A after the window are dropped and answered with CA, and A's BAR0 reads back
   * - ``test_segments_invalid_after_global_reset_and_flr``
     - out of the global reset from random state the bridge is armed and a write to a never programmed segment is dropped and logged, and after an FLR, re-enumeration and re-arm so are writes to the three segments valid before it
   * - ``test_cont_regs_reset_values_with_one_link_late``
     - one side's link held down through the global reset. The other side places BAR0 and sets Memory Space Enable with configuration writes queued at the release and reads the containment block in its first cycles: armed, not contained, the late side's reset bit set, record, ``CONT_HDR``, ``CONT_DROPPED`` and the per-side registers at reset values. The late side reads the same once its link is up, which is not an event, both sides agree, and window traffic then crosses
   * - ``test_cont_regs_across_link_down_and_reenumeration``
     - link down of each side in turn with both sides' ``CONT_CTRL``, ``CPL_TIMEOUT`` and ``STALL_TIMEOUT`` programmed, writes from the live host while contained and the live side armed. In its first reads after the link returns and after re-enumeration the failed side reads its per-side registers at reset values, and both sides read the record, ``CONT_HDR``, ``CONT_DROPPED`` and ``CONT_STATUS`` unchanged and alike. Writes to read-only bits change nothing, ``CPL_TIMEOUT`` is clamped to 1 to 50,000 and ignores a partial write, a write clears ``CONT_DROPPED``, bit 31 clears the record and ``CONT_HDR`` then reads 0, and an arm write after re-arm changes nothing. ``CONT_STATUS`` bit 1 is not checked, because the specification defines it only for the flush after an event

Egress stall in the middle of a TLP (``test_cont_stall.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stalled side has ``STALL_TIMEOUT`` of 4 us and its TX backpressure off. The other host sends a 256-byte write toward it and six 64-byte writes behind that, and the partner of the stalled side holds ``tready`` low once a chosen number of the first write's beats have been taken. Behind the stalled write wait two 512-byte reads of the live host, two reads of the stalled host with Relaxed Ordering whose far completions reach its egress, and a BAR0 read of the stalled host. The live side has MSI-X enabled with its ``EVENT_VECTOR`` entry programmed, so every event shows as one MSI-X write on its TX. The event is placed as in the stall test of ``test_cont_events.py``. At the start of the event window the test reads the beat on the stalled port, which must be the beat the test stopped on and must not change through the window, and tells the scoreboard how many TLPs from before the event may still start on that TX: none behind a middle beat, the chosen TLP behind a last beat, and the TLP on the port and the one chosen to follow it when the port holds a one-beat TLP whose header has not been taken. Every test then checks:

- one MSI-X write on the live TX and ``CONT_CAUSE`` code 5 for the stalled side;
- one CA for each read of the live host within 1,000 cycles of the event, and no answer to the stalled host's reads or its BAR0 read;
- ``CONT_STATUS`` contained with the flush not finished four times over 1,200 cycles, and nothing completed on the stalled TX;
- ``CONT_DROPPED`` exactly 6 when the flush has finished (5 behind a last beat, where the first write behind is sent) and against the writes the scoreboard saw go missing, exactly the stalled write and behind a last beat the first write behind it on the stalled TX, none after re-arm, and traffic after re-arm against the model.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_stall_mid_write_then_partner_resumes``
     - TX B stops after the write's header, then TX A after two beats. Each time the partner resumes, the write completes, the flush finishes and both hosts re-arm.
   * - ``test_stall_on_last_and_middle_beat_after_next_tlp_chosen``
     - TX B stops with the last beat of the write on its port, then TX A with the second-to-last, then TX B with the second-to-last and TX A with the last. Behind the last beat the first write behind is sent after the partner resumes and five writes are counted. Behind the middle beat it is dropped with the rest and six are counted.
   * - ``test_stall_with_writes_behind_a_peer_write``
     - TX B stops after the header with one ``PEER_SPADn`` write and four writes behind it and nothing else queued. The peer write is applied once the write has started, and the writes behind it wait behind its beat without being offered. The event must still come in its window, four writes are counted, and B's scratchpad reads 0 after its function reset.
   * - ``test_stall_mid_write_then_link_down``
     - TX B stops after the header and B's link goes down instead: the flush finishes with the write cut, the record keeps code 5, and the write is never delivered.
   * - ``test_persistent_stall_raises_one_event``
     - TX B stays stopped for eight ``STALL_TIMEOUT`` periods after host B, once its function reset has ended, enables BAR0 and writes ``STALL_TIMEOUT`` and ``SPAD0`` again, with its configuration completions waiting at B's egress. ``CONT_CAUSE`` is cleared after the event and polled every 100 cycles: it stays clear, side B is never seen in reset and no second MSI-X write comes. After the partner resumes, B's ``STALL_TIMEOUT`` and ``SPAD0`` still hold the values written, so no second function reset came.
   * - ``test_stall_drops_chosen_piece_and_holds_its_tag``
     - side B with Extended Tag Field Enable clear and side A's T of 20 us. A 512-byte read of host A follows the stalled write directly, with nothing else queued and no other write, and TX B stops on the write's second-to-last beat. The read gets one CA, and no piece leaves TX B. After re-arm, 32 reads of 64 bytes are held at the far completer: 31 distinct tags are used, and the 32nd piece must take the missing tag more than 2T after the earliest event cycle and at most 2(T + T/8) plus 64 cycles after the latest.
   * - ``test_stall_sends_chosen_piece_behind_last_beat``
     - the same read with TX B stopped on the write's last beat. The read gets one CA, and exactly its piece leaves TX B after the partner resumes, with side B's Requester ID from before the event. The far completer answers it, and once that completion has been taken on RX B, 32 held reads of 64 bytes must get all 32 tags within 2,000 cycles and before T has passed since the piece was sent.
   * - ``test_stall_condition_rearmed_by_link_down``
     - TX B stops after the header, and its partner keeps ``tready`` low through a link down and up of side B. ``CONT_CAUSE`` is cleared, and host B enables BAR0 and writes ``STALL_TIMEOUT`` again with three configuration completions waiting at its egress. A second stall event must be recorded from that write to 5 us after it (polled every 40 cycles), with a third MSI-X write on TX A. At that event TX B must present the first completion, a single beat, so when the partner resumes exactly the completions of the first two configuration writes leave TX B and the third is dropped.
   * - ``test_stall_requests_on_old_grants_after_reset``
     - TX B stops after the header with only the six writes behind it. Host B queues eight configuration reads on grants received before the stall while its RX stream is paused, and the model decides them when RX B is released after the function reset has ended. The reads must be taken then and answered with SC once the partner resumes, and neither controller may hold more than 32 unused grants.

The controller model keeps its unused grants across the function reset that a stall starts, because that reset is not seen at the ports, and the bridge keeps counting them (Reset). A 33rd unused grant fails the test.

Writes held behind a stalled write (``test_cont_stall.py``, ``test_cont_stall_port.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Side B has ``STALL_TIMEOUT`` of 2 us unless a row says otherwise, and nothing else queued. Its partner holds ``tready`` low once TX B has taken the header of a write from A (or the beats a test names), and host A then sends peer writes toward B and window writes behind them. Peer writes, where a test sends them, are committed because the write ahead of them has started, and they wait for its last beats, so every TLP at B's egress sits behind a peer write. In ``test_cont_stall_port.py`` TX B instead takes a 64-byte write from A whole and then holds ``tready`` low, so the header of the next write is presented and not taken, and the first write behind it is chosen to follow. These tests are a module of their own because a property that fails there ends the simulation before cocotb writes its results file, and every test of the module is then reported without a result. The module also holds ``test_stall_one_dw_write_presented_on_port``, which is described with the containment hunt below. Each test uses the event placement, beat check and live-side checks of the stall tests above, and then checks:

- the event within ``STALL_TIMEOUT`` plus 1 us of the last header taken on TX B, by ``CONT_STATUS`` polls from A every 40 cycles until 400 cycles past the window, all answered within 2,000 cycles after that;
- while TX B stays stopped, 300 one-DW window writes from host A toward B and a BAR0 read behind them, which RX A must all take and answer within 4,000 cycles, because they are dropped at ingress;
- once the partner resumes, the held write, the write chosen behind its last beat if any, and nothing else of the stall completes on TX B, and ``CONT_DROPPED`` is exactly the other writes behind plus the 300, and matches the model;
- side B's registers that the peer writes named read as B's function reset left them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - stimulus
   * - ``test_stall_with_small_writes_behind_held_write``
     - control without a peer write: a 256-byte held write and four writes of 1 to 16 DW behind it
   * - ``test_stall_with_peer_spad_between_held_write_and_writes_behind``
     - the same with a ``PEER_SPADn`` write between
   * - ``test_stall_with_peer_doorbell_between_held_write_and_writes_behind``
     - the same with a ``PEER_DB_SET`` write between
   * - ``test_stall_with_several_peer_writes_between_held_write_and_writes_behind``
     - the same with four peer writes between: ``PEER_SPADn``, ``PEER_DB_SET``, a two-DW write of two ``PEER_SPADn`` and another ``PEER_SPADn``
   * - ``test_stall_with_peer_write_between_and_split_writes_behind``
     - side B with Max_Payload_Size 128 bytes, a 128-byte held write that leaves whole, a ``PEER_SPADn`` write between and four writes of 33 to 64 DW behind, each split in two and counted once
   * - ``test_stall_with_full_posted_queue_toward_stalled_side``
     - 40 writes of 256 bytes behind the held write, more than the P queue toward B holds. RX A must still hold some of them 500 cycles after TX B stopped, so the P queue toward B is full when the event comes, and it takes the rest once the event has dropped the queued ones
   * - ``test_stall_with_write_chosen_behind_last_beat``
     - TX B stops with the last beat of the held write on its port, so the first of four small writes behind it is chosen and its header waits in the TX register slice until the partner resumes
   * - ``test_stall_with_only_peer_writes_behind_held_write``
     - 48 peer writes behind the held write and no window write, seven of every eight ``PEER_SPADn`` and the eighth ``PEER_DB_SET``. They all wait at B's egress, so the event must come in its window with nothing else queued, and none is counted
   * - ``test_stall_with_write_chosen_behind_last_beat_and_full_queue``
     - ``STALL_TIMEOUT`` of 1 us. TX B stops with the last beat of the held write on its port, and host A sends 40 writes of 1 to 16 DW behind it, the first of them chosen to follow. RX A must still hold some of them 150 cycles after they were queued, so the P queue toward B is full when the event comes, and it must take the rest once the event has come, at the latest 4,000 cycles after the checks made while TX B is stopped. The chosen write is sent after the held one and the other 39 are counted
   * - ``test_stall_with_write_waiting_behind_last_beat_then_full_queue``
     - the same with a ``STALL_TIMEOUT`` of 2 us and a 64-byte write sent first, which is chosen behind the last beat, and 40 writes of 1 to 16 DW sent 40 cycles after RX A has taken it. The 64-byte write is sent after the held one and the 40 are counted
   * - ``test_stall_with_write_header_on_port_and_write_chosen_behind`` (``test_cont_stall_port.py``)
     - the header of a 256-byte write on the port and four writes of 1 to 16 DW behind it. The first of them is chosen to follow, and because the beat on the port is not the last of its TLP it is dropped with the other three. The 256-byte write is sent whole, the four are counted, and no property fails
   * - ``test_stall_with_write_header_on_port_and_full_queue`` (``test_cont_stall_port.py``)
     - ``STALL_TIMEOUT`` of 1 us, the header of a 256-byte write on the port and 40 writes of 1 to 16 DW behind it, with the fill and take checks of the full-queue tests above. Only the 256-byte write is sent, and all 40 writes are counted
   * - ``test_stall_with_one_beat_write_header_on_port_and_write_chosen_behind`` (``test_cont_stall_port.py``)
     - the first header-on-port test with a 64-byte write, a header and one payload beat, on the port

Answers held toward a stalled side (``test_cont_stall_cpl.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Host B has up to 32 reads outstanding through its windows toward A, one for each grant it holds, and side A's far completer answers the pieces (side A's Max_Read_Request_Size is 512 bytes). The first read, 256 bytes at the start of a page, is answered at once, a group of reads behind it in full before the event, and the last group only in part, with their other completions held at the completer until after the event. B's partner holds ``tready`` low with a chosen beat of the first answer on TX B, or before that answer is presented, so the answers to the other reads wait at B's egress. Side B has ``STALL_TIMEOUT`` of 2 us unless a row says otherwise and no TX backpressure. Side A has MSI-X enabled with its ``EVENT_VECTOR`` entry programmed.

The wait of the stall is counted from the later of the last header TX B took and the first TLP that waits at B's egress (interface specification, Containment, Events). We bound the start of the wait from the ports. An answer can be chosen no earlier than the cycle in which RX A takes the last beat of the far completion that completes its read. It can be chosen no later than ``ANSWER_PATH`` (32) cycles after that, and an answer whose header waits on the port no later than the cycle it was presented. Behind a middle or last beat the first answer's header has been taken, so only the answers to the other reads can start the wait. The specification gives no figure for the path from a far completion to its answer, so ``test_answer_path_unstalled`` measures it at the ports, and the bound adds 6 cycles to the largest value seen.

The event window runs from ``STALL_TIMEOUT`` after the earliest start of the wait to 1 us after the latest, and the model takes the event at the earliest cycle. The test waits for every far completion due before the event and pauses the completer at least 150 cycles before the window, so nothing is taken on RX A or RX B while the event may come. Each stall test checks:

- the event in its window, by ``CONT_STATUS`` polls from A sent 8 cycles after the previous one is answered (about 22 cycles apart) until 400 cycles past the window. A poll answered before the window that reads contained fails the test, and so does one sent after the window that does not;
- the beat on TX B at the start and the end of the window is the one the test stopped on, and ``CONT_CAUSE`` holds code 5 for B, with one MSI-X write on TX A;
- while TX B stays stopped, RX A takes host A's 48 window writes toward B, a scratchpad write and read and a 512-byte window read toward B within 2,000 cycles, and the read gets a CA (all-ones data in all-ones mode);
- RX A takes the held far completions, which are dropped without a log (``ERR_CAUSE`` and ``CNT_UNEXP_CPL`` of A stay zero), and at most two pieces of host B's reads leave TX A after the event;
- once the partner resumes, only the answer on the port finishes, and behind a last beat or an untaken one-beat Cpl also the answer chosen to follow it. ``CONT_DROPPED`` reads 48 when the flush has finished;
- after B is enumerated again and the bridge re-arms, 32 reads of 2 KB from host B held at the completer take 128 distinct tags, so every tag of the orphaned pieces came back, and 20 writes and 6 reads from each host match the model.

The link-down row runs the same rounds and ends them with a link down of B, which cuts the first answer on TX B. The scoreboard counts a completion whose header TX took before such a cut as the start of its read's answer, so the tag of the read's first piece may be taken again from the cycle of that header (interface specification, Reads through a window, Pieces).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - stimulus
   * - ``test_stall_in_middle_of_answer_toward_b``
     - the second payload beat of the first answer on the port, 19 reads of 4 to 640 bytes answered in full and 12 reads of 512 bytes to 4 KB held in part
   * - ``test_stall_on_last_beat_of_answer_with_next_chosen``
     - the last beat on the port, so the next answer is chosen behind it, with side A in all-ones mode
   * - ``test_stall_with_answer_header_not_taken``
     - the first answer's header presented and not taken, so that answer starts the wait itself
   * - ``test_stall_with_one_beat_answer_not_taken``
     - ``STALL_TIMEOUT`` of 1 us. Side A answers the first read with UR, so a Cpl of one beat waits on the port, with 10 reads of 4 to 128 bytes answered in full and 8 held
   * - ``test_stall_with_page_answers_queued_toward_b``
     - the middle beat, 8 reads of 4 KB answered in full, so 128 completions of 256 bytes wait toward B, and 4 more held, with no RX gaps
   * - ``test_stall_timer_with_one_answer_reaching_egress_late``
     - the middle beat and one more read, answered 700 cycles after its piece, so nothing waits at B's egress until about 1.2 us after the last header on TX B
   * - ``test_stall_timer_counts_from_first_of_spaced_answers``
     - ``STALL_TIMEOUT`` of 3 us, the middle beat and nothing waiting behind it. Five reads of 64 bytes are answered 1,000 cycles after their pieces and 300 cycles apart, so their answers reach B's egress one at a time. The test checks that they completed on RX A at least 150 cycles apart and the last more than 1 us and ``ANSWER_PATH`` after the first, so an event counted from a later answer would fall after the window
   * - ``test_link_down_with_answers_held_toward_b``
     - the middle beat, the last beat and the untaken header, each round ended by a link down of B. The flush finishes while the link is down, and nothing from before the event leaves TX B after the link returns

Two more tests of the module place no stall:

- ``test_idle_link_then_write_waiting_for_credit_raises_no_event``: TX B takes no header for more than ``STALL_TIMEOUT`` (2 us) plus 1 us. B's partner then advertises no posted header credit, host A sends one 64-byte window write toward B, and the credit comes back 900 cycles later. TX B must take the write less than 2 us after RX A took it. ``CONT_STATUS``, polled from A as above until 3 us and 200 cycles after TX B took the write, must never read contained, ``CONT_CAUSE`` must stay clear and no MSI-X write may leave TX A.
- ``test_answer_path_unstalled`` measures the path behind ``ANSWER_PATH`` with TX B taking every beat. Host B sends bursts of 24 mixed reads, 8 reads of 4 KB, 24 reads of up to 128 bytes (some answered with UR) and 4 reads answered 700 cycles late, and then 24 mixed, 4 page and 16 small reads one at a time. For each answer whose first completion found TX B idle, the cycles from RX A taking the far completion that completed the read to that completion being presented on TX B must be at most ``ANSWER_PATH``, and at least 40 such answers must be seen. The last run (``make test MODULE=test_cont_stall_cpl TESTCASE=test_answer_path_unstalled``) saw 51 answers of 20 to 26 cycles, the UR answers at 20.

A split write dropped behind a kept second part (``test_cont_split_drop.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Side Y has a Max_Payload_Size of 128 bytes and side X one of 256, so the bridge splits a write from X longer than 32 DW in two. TX Y's controller advertises one posted header credit at a time and returns none. Host X sends a 46-DW write toward Y, whose first part of 32 DW TX Y takes, so its 14-DW second part waits for credit. Host X then sends a 38-DW write, which waits behind that second part. Forty cycles after RX X has taken it, with only the first part on TX Y so far, side X fails, and 20 cycles later TX Y gets one more posted header credit. Each test checks:

- the second part of the 46-DW write leaves TX Y, and once TX Y has then been given 32 more posted header credits, no part of the 38-DW write leaves in the next 200 cycles;
- once side X is enumerated again, the record names side X with the event's code, and ``CONT_DROPPED`` reads exactly 1 and matches the writes that the scoreboard saw go missing;
- after re-arm, an 8-DW write from host X leaves TX Y with its own payload, as the model builds it (the failure message gives the first payload DW of the dropped write as well), and traffic of 20 writes and 6 reads from each host after it matches the model.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - event
   * - ``test_split_drop_behind_kept_part_hot_reset_a``
     - hot reset of A, writes from A toward B
   * - ``test_split_drop_behind_kept_part_link_down_a``
     - link down of A, writes from A toward B
   * - ``test_split_drop_behind_kept_part_flr_a``
     - FLR of A, writes from A toward B
   * - ``test_split_drop_behind_kept_part_hot_reset_b``
     - hot reset of B, writes from B toward A
   * - ``test_split_drop_behind_kept_part_link_down_b``
     - link down of B, writes from B toward A
   * - ``test_split_drop_behind_kept_part_flr_b``
     - FLR of B, writes from B toward A

Writes dropped behind writes kept on a stalled or failed TX (``test_egr_drop.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests repeat, with their own stimulus, cases of the two sections above, so the same rules are reached from two testbench classes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_split_write_dropped_behind_kept_second_part``
     - side B at Max_Payload_Size 128 with one posted header credit at a time, a 46-DW and a 38-DW write from A, then a hot reset, link down and FLR of A in turn: the kept second part leaves, the later write is dropped and counted, and the first write after re-arm carries its own payload
   * - ``test_stall_with_header_on_port_and_write_chosen_behind``
     - an egress stall of B with a write header held on TX B and a one-beat write chosen behind it: every bound property holds, the held write completes once the partner resumes and the other three writes are counted
   * - ``test_stall_with_full_queue_behind_writes_kept_on_tx``
     - three stall rounds of B with the P queue toward B full at the event (last beat of a 256-byte write held with a write chosen behind it, the same with one-beat writes, and a write header held on the port): RX A takes 300 one-DW writes and a BAR0 read while TX B stays held, then the kept writes are sent and ``CONT_DROPPED`` matches

Containment hunt (``test_cont_hunt.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This module holds directed egress stall tests, in which a single chosen TLP waits at the stalled egress, a random hunt over every kind of event, and a reduced case of a split write at an event of its source side. The seed that each test names is given with it.

In the directed stall tests the stalled side has ``STALL_TIMEOUT`` of 2 us and its TX backpressure off, and the live side has MSI-X enabled with ``EVENT_VECTOR`` at its reset value. Before each round the live host sends three 64-byte reads whose pieces the stalled side's far completer holds, so each of them is owed one synthesized answer, and nothing else waits at the stalled egress but what the round queues there. The event is placed as in the stall tests above, and where a round names the beat on the stalled port it is read at the start and at the end of the window. Every round checks:

- the event within ``STALL_TIMEOUT`` plus 1 us of the last header taken on the stalled TX, by ``CONT_STATUS`` polls from the live side every 40 cycles;
- ``CONT_CAUSE`` code 5 for the stalled side with no header recorded and ``CONT_HDR`` zero, ``CONT_STATUS`` contained with neither side armed and, where a TLP is held on the port, the flush not finished, an MSI-X write of ``EVENT_VECTOR`` on the live TX, and one CA for each of the three reads within 1,000 cycles of the end of the window;
- while the stalled TX stays stopped, 64 window writes of 1 DW up to the live side's Max_Payload_Size toward the stalled side and a BAR0 read of ``ID`` behind them, which the live side must answer within 3,000 cycles. ``CONT_HDR`` must then hold the header of the first of these writes;
- once the partner resumes, exactly the TLPs that the row names complete on the stalled TX, and ``CONT_DROPPED`` is exactly the round's other writes plus the 64, both when the flush has finished and after re-enumeration, where it is also checked against the writes the scoreboard saw go missing;
- exactly one MSI-X write on the live TX in all, and the held far completions, released after re-enumeration, dropped with ``CNT_UNEXP_CPL`` zero on the stalled side;
- after re-arm, writes to the addresses of the round's writes leave their new data in far memory, no write from before the event reaches either TX, and 12 writes and 4 reads per host match the model.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - test
     - seed
     - stimulus
   * - ``test_stall_split_second_part_waits``
     - ``hunt_split_part_wren``
     - the stalled side at Max_Payload_Size 128 and the writing side at 256, so a 256-byte write leaves in two parts of three beats. Behind a middle beat of the first part the second part is dropped and counted once, and behind its last beat the second part has been chosen and is sent. Rounds on TX B with a middle beat, a last beat, and a last beat with another 256-byte write behind (dropped whole), then with the sizes swapped on TX A with a middle beat and one write behind
   * - ``test_stall_forwarded_completion_waits``
     - ``hunt_forwarded_heron``
     - the stalled host reads 256 bytes, and its far completer releases the piece once the stalled TX is held inside a 256-byte write of the live host, so the answer, one completion of five beats, is the only TLP at the stalled egress. Behind a middle beat it is never sent, and behind the last beat it is sent whole. Rounds on TX B after two and after four beats, and on TX A after the header
   * - ``test_stall_completion_without_credit``
     - ``hunt_credit_plover``
     - the stalled TX has no completion credit and gets none back. A completion toward the stalled host waits for it, and a 64-byte write of the live host is then the last header the stalled TX takes, so its port stays empty and no TLP from before the event may follow. The stalled TX must present no beat through the event window, the waiting completion must not leave in the 300 cycles after the credit is given back, and a BAR0 read gets no completion. Rounds with the completion of a BAR0 read of ``SPAD0`` on TX B, the answer to a 256-byte window read on TX B, and a BAR0 completion on TX A
   * - ``test_stall_peer_write_behind_held_write``
     - ``hunt_peer_stint``
     - a 256-byte window write held on the stalled TX with a ``PEER_SPADn`` or ``PEER_DB_SET`` write and three window writes of 1 to 64 DW behind it. Behind a middle beat only the held write is sent, and behind the last beat the first window write may follow it. The peer write is not counted, and the register it names reads 0 on the stalled side after re-arm. Rounds with ``PEER_SPADn`` behind a middle beat on TX B, ``PEER_DB_SET`` behind the last beat on TX B, and ``PEER_DB_SET`` after the header on TX A
   * - ``test_stall_write_presented_on_port``
     - ``hunt_presented_shrike``
     - the stalled TX holds ``tready`` low with nothing on its port, and the live host then sends a 64-DW write, whose header is presented and not taken, with four writes of 1 to 64 DW behind it. The presented write has begun, so it is the one write sent, and the four are counted. TX A, then TX B
   * - ``test_stall_one_dw_write_presented_on_port`` (``test_cont_stall_port.py``)
     - ``hunt_presented_merlin``
     - the same with a one-DW write presented, on TX B and then on TX A. It is placed in ``test_cont_stall_port.py`` for the reason given above

The random tests each run three events from a global reset, each of a side chosen at random, taking the kinds in turn from the one that the row names, in the order link down, hot reset, FLR, Initiate FLR and egress stall. Both sides have MSI-X enabled with ``EVENT_VECTOR`` and doorbells 0 to 3 unmasked, ``STALL_TIMEOUT`` of 4 us, which is longer than any hold of the hunt, ``CPL_TIMEOUT`` of 20 us, and ``ALL_ONES`` set with a probability of 0.4. TX backpressure of 0.1 to 0.4 and RX gaps of 0 to 0.3 are drawn once per test.

In each round both hosts send paced random traffic for 300 to 2,500 cycles: window writes of 1 byte up to their own Max_Payload_Size, a fifth of them with Relaxed Ordering, reads of 4 bytes to 4 KB with at most six open per host, peer scratchpad and doorbell writes, and BAR0 reads. Meanwhile a random side has its credit returns held, or its ``tready`` held low inside a TLP, for 40 to 500 cycles at a time. A link down, hot reset or FLR is driven at the cycle the round reaches, held back for up to 200 cycles while a queued peer write has two or fewer writes left to start ahead of it, and the failed host writes Initiate FLR itself. The failed side's far completer holds its completions around an FLR or Initiate FLR. For an egress stall the failed TX is held at a random beat of a TLP, the live host sends 2 to 5 writes toward it, and both hosts stop so that the streams drain before the stall window. After the event the live host alone sends traffic for 200 to 1,200 cycles, which is handled at ingress. Each round checks:

- every TLP on both TXs against the model and the scoreboard's containment rules;
- every read of the live host received before the event answered once, with data if its answer had started and otherwise as its ``ALL_ONES`` selects, within 1,000 cycles in which its TX was ready, counted from the event, or from the end of the stall window or of a hold of that TX in progress at the event;
- after a stall, the event within its window as in the directed tests, and a BAR0 read of ``ID`` by the live host answered within 3,000 cycles of the end of the window;
- every read of the failed host and every BAR0 read ended;
- once the failed side is enumerated and programmed again, the record with the event's code and side from the live side, ``CONT_STATUS`` exactly contained and flushed within 3,000 cycles, and ``CONT_DROPPED`` against the writes the scoreboard saw go missing. Both hosts then arm in a random order.

After the third round both hosts send traffic for 1,500 to 2,500 cycles, with holds. Every read must then be answered with data, the scoreboard and both far memories must be clean, and no write part sent before an event, told apart by its random payload, may reach either TX after the re-arm that followed that event.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - test
     - seed
     - settings and first event
   * - ``test_hunt_lapwing``
     - ``hunt_lapwing``
     - side B at Max_Payload_Size 128, link down
   * - ``test_hunt_kestrel``
     - ``hunt_kestrel``
     - side A at Max_Payload_Size 128, completion credit of TX B finite (CPLH 24, CPLD 192), hot reset
   * - ``test_hunt_avocet``
     - ``hunt_avocet``
     - side B at Max_Payload_Size 128, Extended Tag Field Enable clear on side A, FLR
   * - ``test_hunt_dunlin``
     - ``hunt_dunlin``
     - side A at Max_Payload_Size 128, completion credit of TX A finite (CPLH 24, CPLD 192), Initiate FLR
   * - ``test_hunt_curlew``
     - ``hunt_curlew``
     - side B at Max_Payload_Size 128, egress stall
   * - ``test_hunt_sanderling``
     - ``hunt_sanderling``
     - side A at Max_Payload_Size 128, egress stall
   * - ``test_hunt_godwit``
     - ``hunt_godwit``
     - side B at Max_Payload_Size 128, completion credit of both TXs finite (CPLH 24, CPLD 192), Initiate FLR
   * - ``test_hunt_whimbrel``
     - ``hunt_whimbrel``
     - side A at Max_Payload_Size 128, Extended Tag Field Enable clear on side B, FLR

The other side runs at Max_Payload_Size 256 in every random test.

``test_split_write_second_part_waiting_at_source_event`` (seed ``split_source_event_tern``) is a reduced case of a hunt failure. Side B has Max_Payload_Size 128 and side A 256, with no TX backpressure or RX gaps, and B's partner holds its posted credit returns. Host A sends 31 one-DW writes toward B, which leave TX B one posted header credit, and then two 256-byte writes, each split in two. TX B must take the first part of the first write and nothing more in the next 20 cycles. Side A then has a link down, a hot reset or an FLR, and the held credits return 100 cycles later. The second part must be sent, because its destination is live, and the second write dropped. ``CONT_DROPPED`` must read exactly 1 after re-enumeration, the first write must reach B's far memory whole, and after re-arm a write of host A to the second write's address must leave its own data there, with no scoreboard error. Each of the three rounds starts from a global reset, and the test reports the problems of all of them.

TX held low across an event (``test_cont_held_tx.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The partner of side Y holds ``tready`` low before host X sends 64-byte reads through window 1 toward Y, so each read leaves TX Y as one piece of one beat. Forty cycles after the last read is taken on RX X, TX Y must present the first read's piece with its header not taken. In the rounds with a long TLP on the port, host X first sends a 256-byte write, and ``tready`` falls once two or three of its five beats are taken, so its second or third payload beat waits on the port with the pieces behind it. Side X then fails, ``tready`` stays low for 24 cycles past the boundary, and TX Y then takes beats under 30 % random backpressure. The other streams keep their RX gaps and TX backpressure. Every round checks:

- nothing starts on TX Y while ``tready`` is low, and the TLP on the port is the first to finish;
- at most two pieces from before the event start behind it, in read order, and no other piece of these reads leaves, then or after re-arm. The scoreboard reports a third one too;
- no read of the failed host is answered, ``CONT_CAUSE`` read from the live side, ``CONT_DROPPED`` against the writes lost, re-arm, and traffic after it against the model.

Each test holds TX B across an event of side A, then TX A across one of side B.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_held_tx_link_down_two_chosen_behind_one_beat``
     - six reads, so two pieces can be chosen behind the one on the port while three more wait, and the other side's link drops
   * - ``test_held_tx_hot_reset_two_chosen_behind_one_beat``
     - the same with a hot reset of the other side
   * - ``test_held_tx_flr_two_chosen_behind_one_beat``
     - the same with an FLR of the other side, where the far completer answers the pieces that leave and the bridge drops those answers
   * - ``test_held_tx_middle_beat_each_event``
     - six reads behind the 256-byte write, with its second and then its third payload beat on the port, across a link down, a hot reset and an FLR of the other side, each TX held in turn
   * - ``test_held_tx_one_chosen_behind_one_beat_each_event``
     - two reads, so one piece is chosen behind the one on the port, with a link down, a hot reset and an FLR of the other side, each TX held in turn
   * - ``test_scoreboard_rejects_follower_beyond_allowance``
     - one-DW writes fed to a scoreboard of its own, with no TLP from the design, started one per cycle after the boundary, the first of them presented by the boundary where a case says so. Behind it the scoreboard must accept two and report every later one on a TX with ``tready`` low at the boundary edge or the one before it (live side on a link down or hot reset, failed side on an FLR or an Initiate FLR), and accept one where ``tready`` was low only earlier or never. It must accept only one write as the TLP on the port when every write claims to have been presented by the boundary, report all of them on a TX cut by its own link down or hot reset, and on a stalled TX accept exactly the number given for a one-beat TLP, a header, a middle and a last beat on the port

In every round with six reads and a one-beat piece on the port, reads 0, 1 and 2 start after the boundary, which is the piece on the port and two behind it, and reads 3 to 5 never leave. With two reads both pieces leave. With the write's second payload beat on the port no piece leaves behind it, and with its third (the second-to-last beat) one piece does, in all twelve rounds.

Containment races (``test_cont_races.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests place an event or a register write at a chosen cycle against a TLP on a stream. The test acts once the environment has sampled an edge, so an input it drives is sampled at the next edge. Where the specification fixes only an order and not a latency, a sweep checks that one threshold separates the outcomes and that every round gives an outcome the rules allow.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_completion_in_rx_at_link_down``
     - B reads 512 bytes of A's memory in all-ones mode and link A drops 1 to 6 cycles after the header of the last far completion is taken on RX A: one answer, started after the event, and ``CNT_UNEXP_CPL`` zero on both sides after re-arm
   * - ``test_flr_late_completion_dropped``
     - far FLR with three pieces outstanding at B (two held, one never answered, far Extended Tag Field Enable clear): one CA each. After re-arm 40 reads never take a held tag, the unanswered piece's tag is not used within 2T of its header, the late completions are dropped without a log or count, and 32 reads held at once then use every tag and get their data
   * - ``test_link_down_at_completion_grant``
     - link B down at each cycle from twelve before to five after the cycle in which TX A takes the answer's first completion (measured in a round without an event, no backpressure): one answer per read, a synthesized one never before the event, and real data only if it started by the event's boundary or as the one TLP that may follow it. With no TLP on TX A's port at the boundary, a TLP chosen before the event is presented by the cycle after the boundary, so real data starting later counts as built after the event and fails. The sweep must reach both CA and real data
   * - ``test_link_down_at_last_part``
     - a 1 KB read in four pieces of 64-byte far completions, link B down 1 to 9 cycles after the header of its last part is taken on RX B, all-ones mode: the same checks
   * - ``test_flr_between_split_completions``
     - far FLR after the first of four 64-byte parts of a 256-byte piece: one CA. The tag is not reused after the second part, the last two parts are dropped without a log or count, and 32 reads held at once then use the tag again
   * - ``test_answer_kind_for_queued_not_started``
     - 24 reads of 512 bytes with all data arrived and TX X held, then the far link drops: every read gets the synthesized response except at most the one answer already offered on the held port. CA mode from A, all-ones mode from B
   * - ``test_msix_raise_and_mask_timing``
     - a vector raised again while its write waits on a held TX B, with TX B released at 22 offsets: sent once or twice, twice exactly when the write started no later than the second raise, with one threshold for every round. The Mask write presented on RX B from thirty cycles before to sixty after the doorbell that raises the vector: either sent before the unmask with PBA clear or held in the PBA, sent once in all, with one threshold, held whenever the Mask write is taken twenty or more cycles before the doorbell, and both outcomes reached. The offsets and outcomes are printed. Zero posted credit on TX B does not keep the egress from taking a vector, so the sweep moves the Mask write across the raise. The model decodes the Mask write after the doorbell in every round, which leaves both outcomes open to the scoreboard
   * - ``test_second_initiate_flr_while_first_waits``
     - two Initiate FLR writes from host B while TX B holds the first completion: both completed with SC, one run of RX B ready low long enough for a function reset, code 4 recorded for B, A's reads answered, ``CONT_DROPPED``, re-arm and traffic
   * - ``test_cont_status_flush_finished_while_side_down``
     - link B down under traffic both ways: once every read of A is answered and the streams are quiet, ``CONT_STATUS`` read from A shows contained, B in reset and the flush finished, again after A arms and after window traffic from A while contained. B then comes up with a write in its first cycle refused with cause 4, both arm, and traffic crosses with no write from before the event

Containment corners (``test_cont_corners.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests reach places the other containment tests do not: local completions and Initiate FLR writes queued together on one TX, byte enables on the BAR registers, and far completions or timed-out tags meeting an event. Where the model has no rule the test checks the specification directly. We added three rules to the model: a later event of the side drops a completion held through an Initiate FLR reset, a link down or hot reset frees every tag toward that side at once, quarantined and orphaned ones too, and requests behind an Initiate FLR write are handled as described under Containment.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_initiate_flr_behind_queued_local_completions``
     - three configuration reads and three BAR0 reads of host B held by TX B, then an Initiate FLR write: every completion is sent in request order, the Initiate FLR completion last, and the one function reset starts after it
   * - ``test_covered_initiate_flr_writes``
     - three Initiate FLR writes behind a held TX B: one reset, the two covered completions after it ends with the Completer ID from before it. A link down during the reset, and a hot reset after it with TX B held, each drop the covered completion
   * - ``test_second_initiate_flr_around_first_completion``
     - a second Initiate FLR write taken on RX B from four cycles before to three after the first completion starts: covered up to the cycle after that start (one reset, completion after it). Queued on an older grant and not taken by then, it is withdrawn by the controller. Sent later, it is taken only after the reset ends and followed by a reset of its own
   * - ``test_config_read_around_initiate_flr_completion``
     - a configuration read of the Command register presented on RX B from ten cycles before to 32 after TX B is released with an Initiate FLR completion waiting, each answer judged by the model. The rounds fall behind the Initiate FLR write (both values seen), withdrawn by the controller, and after the reset, and the sweep must reach both sides of the reset
   * - ``test_bar0_write_around_initiate_flr_completion``
     - a BAR0 write of the high base DW of an unused segment, which a function reset keeps, over the same window. The entry, ``ERR_CAUSE`` and Device Status are read after re-enumeration and checked against the model, and the sweep must reach both sides
   * - ``test_bar_writes_with_partial_byte_enables``
     - configuration writes to offsets 0x10 to 0x24 on both sides with fifteen byte enable patterns (each lane alone, mixed, none), read back against the model. Every BAR is then moved with partial writes and used for BAR0 reads and window traffic
   * - ``test_far_error_completion_at_requester_event``
     - a far UR or CA for a read of host A taken on RX B from two cycles before to two after a link down or FLR of A: no answer on TX A, nothing logged or counted on B, and after re-arm 32 reads held at once use every tag of B
   * - ``test_far_reset_while_timed_out_tags_held``
     - a timed-out read with its tag in quarantine and a timed-out read with a second piece orphaned, then a link down (CA mode) or hot reset (all-ones mode) of B: after re-arm, reads of freshly written data return it and 32 reads use every tag
   * - ``test_malformed_far_completion_after_event``
     - a 1 KB read with all its data and TX A held when B goes through FLR or link down: answered once. After B's reset a CplD for its first piece with one beat too many is logged as cause 1 and counted in ``CNT_MALFORMED``, not as unexpected
   * - ``test_local_completion_at_own_link_down``
     - link down of B from four cycles before to two after TX B takes a configuration read answer: at most one answer, a configuration read presented as the reset ends completes, and 40 local reads after each re-arm all complete
   * - ``test_local_completion_at_own_flr``
     - the same with FLR of B.

Requests queued across an Initiate FLR (``test_cont_flr_queue.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A host queues configuration reads, BAR0 reads and window reads around its own Initiate FLR write, with random backpressure on both streams. In each round a few requests go ahead of the write and the rest behind it, one a cycle, and TX of the side is held for up to 120 cycles after the write is taken so that the queue builds up behind it. Unless a test says otherwise, requests keep coming until a few cycles after the Initiate FLR completion has started, so that some are queued on grants from before the reset and some wait for the grants after it. Every side fails in turn.

The scoreboard judges every answer against the model. The test also checks that each request got one answer at most, that a request the controller withdrew got none, and that neither controller ever held more than 32 unused grants. It prints where each request fell (ahead of the write, behind it, withdrawn, or after the reset) and requires the places behind, withdrawn and after to be reached.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_flr_queue_local_requests``
     - configuration and BAR0 reads only: four short rounds per side (write at the head, in the middle and at the tail, TX held 0 to 60 cycles), then forty reads behind the write on each side with TX held 20 or 120 cycles, past the 32 grants
   * - ``test_flr_queue_with_live_traffic``
     - the short rounds with window reads among the requests, while the other host sends window writes and reads toward the side that resets. Far completions of pieces sent before the reset reach RX after it and are logged as malformed where they are longer than 128 bytes.
   * - ``test_flr_queue_with_window_reads``
     - the short rounds with window reads among the requests
   * - ``test_flr_queue_past_the_grants``
     - forty reads of all three kinds behind the write on each side
   * - ``test_flr_queue_fixed_queues``
     - the short rounds of all three kinds with nothing sent after the planned requests

Writes taken just before an event (``test_cont_rearm.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each round starts from a contained bridge whose last event has ended and whose flush has finished. The test measures once how many cycles a two-beat BAR0 write takes from its queueing to the RX take of its last beat, and then queues the writes of a round so that RX takes their last beats in one cycle T. ``i_flr`` of the failed side is first sampled 0, 1, 2, 3, 4 or 6 cycles after T and falls 80 cycles later, and the failed side is enumerated again. At offset 0 the failed side's RX is already held, so its own write is cut.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_arm_writes_before_flr_of_b``
     - both hosts write ``CONT_CTRL.ARM`` and nobody arms after the event. ``CONT_STATUS`` read by both hosts must show contained with bits 2 and 3 clear, ``CONT_CAUSE`` the FLR of B, and one window write from each host must be dropped and counted
   * - ``test_arm_writes_before_flr_of_a``
     - the same with ``i_a_flr``
   * - ``test_cause_clear_before_flr_keeps_new_record``
     - the record holds an FLR of B, host A and then host B write 1 to ``CONT_CAUSE`` bit 31, and B fails again. Whether the clear is applied before the event or lost, both hosts must read the FLR of B
   * - ``test_dropped_clear_before_flr_keeps_new_count``
     - three writes dropped while contained, re-arm, four writes toward B held by posted credit, then a write of 0 to ``CONT_DROPPED`` from host A and then host B before the FLR of B. ``CONT_DROPPED`` must read 4 after host A's clear, and 4 or 7 after host B's, which may be discarded with the receive pipeline of the failed side, and the four writes never reach TX B

Answer at ingress and an event of its requester (``test_cont_rearm.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each round starts from a bridge contained by an FLR of side Y, which has ended, with side Y enumerated again and nothing armed. Host X sends a 20 DW read through window 0 segment 2, queued so that RX X takes its one beat in cycle T, and the bridge answers it at ingress with a Completer Abort. The event input of side X changes in cycle T plus the offset, so the next edge samples it and the event is acted on two cycles after the change. The input is released 80 cycles later and side X is enumerated again. No earlier than 1,000 cycles after the event, both hosts write ``CONT_CTRL.ARM``.

Every round checks that the answer does not start on TX X after the event unless the scoreboard allows it as a TLP that had started, that ``CONT_CAUSE`` holds the event of X and ``CONT_DROPPED`` matches the model, and that a ``CONT_STATUS`` read shows the bridge re-armed (bits 0 and 2 to 5 clear) within 300 cycles of the RX take of the second arm write. The arm writes come after the streams have been quiet and after the Bound of Containment, so the flush has finished by then. Each host then writes 64 bytes through window 0 and reads them back, which must return its data and match the model. A round whose bridge stays contained ends with a global reset and a new FLR of side Y, so the remaining rounds still run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_ingress_answer_hot_reset_of_requester``
     - X is A, ``i_a_hot_reset`` rises in T+3
   * - ``test_ingress_answer_link_down_of_requester``
     - the same with ``i_a_link_up`` falling
   * - ``test_ingress_answer_flr_of_requester``
     - the same with ``i_a_flr``
   * - ``test_ingress_answer_event_of_requester_b``
     - X is B, a hot reset, a link down and an FLR of B in T+3, one round each
   * - ``test_ingress_answer_hot_reset_offset_sweep``
     - X is A, ``i_a_hot_reset`` rises in T to T+18. The answer is taken on TX A about 17 cycles after the read, so the sweep must include rounds whose answer left before the event and rounds whose answer was dropped

Events behind started TLPs (``test_cont_after_event.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_peer_spads_behind_held_write_across_event``
     - host X sends a 64-DW window write and two ``PEER_SPAD`` writes toward Y. TX Y takes the header of the window write and holds ``tready`` low, side X gets a hot reset or FLR 10, 40 or 70 cycles later (X alternating between A and B), and TX Y is released 40 cycles after the event. Both scratchpads of Y must hold their new values, ``CONT_DROPPED`` must read 0 and the record must show the event. The model applies a peer write once the posted writes ahead of it have started on TX
   * - ``test_peer_doorbell_behind_held_write_across_event``
     - the same with one ``PEER_SPAD`` write and a ``PEER_DB_SET`` write, both sides with MSI-X enabled and the doorbell unmasked. The scratchpad and ``DB_STATUS`` must be set, and exactly one MSI-X write of the doorbell must leave TX Y, after the window write
   * - ``test_pieces_after_requester_event_tx_ready``
     - side A's Max_Read_Request_Size is 128 and host B reads 4 KB, so pieces leave TX A one a cycle with no backpressure. B's link down, hot reset or FLR input is first sampled 4, 9 or 15 cycles after the first piece. The change of the input counts from the edge before the one that samples it, so the event is acted on one edge after the sample, the piece presented there has begun and one more may follow. No piece may be presented later

Requester FLR after an answer (``test_cont_answer_flr.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test is alone in its module, because an RTL assertion that fails stops the simulation. Host B sends three 64-byte reads through its windows, and their answers leave TX B with ``tready`` low in half the cycles at random. ``i_b_flr`` rises 1 to 9 cycles after TX B takes the last beat of the first or second answer, three rounds per delay, and each round ends with re-enumeration and re-arm. Every assertion of the design must hold, every read must be answered with its data or not at all, and the scoreboard judges each completion against the model.

Requester event in the middle of an answer (``test_cont_requester_mid_answer.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Side A's Max_Read_Request_Size is 128 and side B's is 256, and the far host answers every piece 4 to 12 cycles after its header. Host X reads 4 KB or 2 KB through window 0, so the read is sent in 16 or 32 pieces, and TX X takes one beat in four while the answer leaves. The event of side X comes once TX X has taken the header of the answer's first completion, or a quarter, half or three quarters of its beats. ``i_x_flr`` falls, or the link comes up again, 80 cycles after the event. Every round then has side X enumerated again and both hosts arm. Both sides take the part of X.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_requester_flr_mid_answer``
     - the answer is cut, with every completion whose header was taken before the event finished. ``CONT_STATUS`` read from the live side shows the flush finished within 1,000 cycles of the event, ``CONT_CAUSE`` holds the FLR of X and the bridge re-arms. 64 reads of 512 bytes from host X, with every piece held by the far host, must then put exactly 128 pieces on 128 tags, and every read must get its data once the pieces are released
   * - ``test_requester_link_down_mid_answer``
     - the same with the link of side X going down, which cuts the completion on the port

Requester event after an answer at ingress (``test_cont_ingress_answer_event.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each round starts from a bridge contained by an FLR of side Y that has ended, with side Y enumerated again, nothing armed and the flush finished. The test measures once how many cycles a one-beat window read takes from its queueing to the RX take of its beat. Host X then sends a 20-DW read through window 0, placed so that RX X takes it in cycle T, and the read gets the synthesized response at ingress. The event input of side X is first sampled the given number of cycles after T and is released 80 cycles later. Side X is enumerated again and both hosts arm, and the bridge must re-arm within 2,000 cycles of the arm writes. The scoreboard judges the answer, which may be sent or dropped. A round that leaves the bridge contained ends the test, because only the global reset would recover it. Otherwise side Y fails again by FLR to start the next round.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_hot_reset_of_requester_after_ingress_answer``
     - a read from host A with ``i_a_hot_reset`` sampled 0 to 12 cycles after T
   * - ``test_each_event_of_requester_after_ingress_answer``
     - reads from host A and from host B, with a link down, hot reset or FLR of the requester side sampled 2, 3 or 4 cycles after T

Containment timing sweeps (``test_cont_timing_sweep.py``, ``test_cont_answer_sweep.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sweeps of answers toward a side that fails as they leave, from ``test_requester_event_as_answer_leaves`` in the table below on, are in ``test_cont_answer_sweep.py``, so that neither module nears the wall-clock limit of a test run. These tests sweep the cycle of an event against a register write, a peer write, an answer or an event of the other side. They run with no TX backpressure and no RX gaps unless a row says otherwise. Where a round places an event against a write, the test first measures on each side, as in ``test_cont_rearm.py``, how many cycles a two-beat BAR0 write takes from its queueing to the RX take of its last beat. It then queues the writes of a round so that RX takes the last beat in cycle T, and drives the event input so that edge T plus the offset first samples it. A write of the failed host that would be queued after its input changes is not sent. Every round is judged at the offset it reached, and the test fails if a planned offset was never reached. The input is released 80 or more cycles after it changes, and the failed side is enumerated again. Each test reports every wrong round and ends with both hosts armed and 10 writes and 4 reads per host checked against the model.

The tests take an event as acted on at the second edge after the edge that first samples its input, and use the pipeline exits of the specification. A write is therefore taken before the event at offsets of -1 and above, and a BAR0 write, which has one payload beat and leaves the receive pipeline 4 cycles after its last beat, is still in the pipeline at the event at offsets of +2 and below. The model cannot place these races, so in all but two of the tests the scoreboard leaves the data of BAR0 reads of ``CONT_STATUS``, ``CONT_CAUSE``, ``CONT_DROPPED`` and ``CONT_HDR`` open and the test checks them itself.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - checks
   * - ``test_arm_and_cause_clear_around_link_down``
     - The bridge is contained, a host writes ``CONT_CTRL.ARM`` and ``CONT_CAUSE`` bit 31 in one two-DW write, and the link of A or B drops. From the live host (offsets -4 to +8, with the failed host writing ARM in the same cycle where its input still allows it), a write taken before the event must leave the new event recorded and neither side armed, and a later one must leave the live side armed and the record empty. From the failed host (offsets +1 to +8), the write must be discarded at +2 and below, which leaves the record that the specification gives for the previous round, or the new event where that record is empty. The expected record is carried from round to round by the test and never taken from a read. Above +2 it must be applied before the event, so the new event is recorded, and neither side is left armed. In every round ``CONT_STATUS`` must show contained with no side in reset once the flush has finished (polled for 1,500 cycles), both hosts must read the same record with bit 30 clear, and ``CONT_HDR`` must read zero.
   * - ``test_arm_and_cause_clear_around_hot_reset``, ``test_arm_and_cause_clear_around_flr``
     - the same sweep with a hot reset and with an FLR
   * - ``test_dropped_clear_by_live_host_around_link_down``
     - The bridge is armed, three 64-byte window writes from the live host wait at the failed side's TX with its posted header credit at zero, and 40 cycles after RX takes them the live host writes 0 to ``CONT_DROPPED``, with a link down of A or B at offsets -4 to +8. Before each round, while still contained, ``CONT_DROPPED`` is cleared and one window write of the live host is dropped at ingress, and the count must then read 1. None of the three writes may reach the failed TX. A clear taken before the event must leave ``CONT_DROPPED`` at exactly 3. After a later clear any count from 0 to 3 is accepted, because the specification gives no cycle by which the dropped writes are counted, while a lost clear would read 4.
   * - ``test_dropped_clear_by_failed_host_each_event``
     - the same with the clear written by the host whose side fails, at offsets +1 to +8, for a link down of A, a hot reset of B and an FLR of A. Above +2 the clear has left the receive pipeline and comes first, so ``CONT_DROPPED`` must read 3. At +2 and below it is discarded, so it must read 4, the count of 1 plus 3.
   * - ``test_peer_spad_toward_failed_side_each_event``
     - The bridge is armed, the live host writes ``SPAD15`` and ``PEER_SPAD0`` in one two-DW write, and the other side fails (link down of B, hot reset of A, FLR of B) at offsets -4 to +14. At +2 and below the write is handled at ingress, so ``CONT_DROPPED`` must read exactly 1 and ``CONT_HDR`` must hold its header with bit 30 set. Above +2 the peer write is queued, and it may be applied or dropped and counted (``CONT_DROPPED`` 0 or 1), because the cycle in which a queued peer write is applied is not fixed at the ports. Bit 30 must then be clear and ``CONT_HDR`` zero, and one threshold must separate the offsets where it was dropped from those where it was applied. At every offset the record must show the event, the writer's ``SPAD15`` must keep its value and the failed side's ``SPAD0`` must read 0 after its reset.
   * - ``test_peer_doorbell_from_failed_side_each_event``
     - MSI-X is enabled on the live side with doorbell 6 unmasked and ``EVENT_VECTOR`` set to 11. The host of the other side rings doorbell 6 through ``PEER_DB_SET``, and its own side fails (link down of B, hot reset of A, FLR of B) at offsets +1 to +14. At +2 and below the doorbell must be discarded with the receive pipeline, with no ``DB_STATUS`` bit, no MSI-X write and no count. Above +2 it may be applied with exactly one MSI-X write and no count, or dropped and counted once, for the same reason as the scratchpad write, with one threshold over the offsets. Every round must give exactly one MSI-X write of ``EVENT_VECTOR`` on the live TX.
   * - ``test_events_of_both_sides_close_together``
     - MSI-X is enabled on both sides with ``EVENT_VECTOR`` set to 11. The input of B is first sampled from 16 cycles before to 16 after that of A (every even gap, and 1, 3 and 5 cycles either way), each event a link down, hot reset or FLR drawn at random, and both are released 80 cycles after the later one. Both hosts must read the event of the side sampled first in ``CONT_CAUSE`` (A's at gap 0) with bit 30 clear, and ``CONT_STATUS`` must show contained, nothing armed and no side in reset once the flush has finished. The side that fails first must get no MSI-X write of ``EVENT_VECTOR``, and the other none at gaps of 3 cycles or less. At larger gaps the other side may get one or none, because its vector is dropped by its own event unless it has started, but one threshold over the gaps must separate the two outcomes for each side and each kind of second event (a link down or hot reset, which can cut a vector that has started, or an FLR). The specification gives no cycle by which the vector starts, so a sweep that never reaches the interrupt is not a failure.
   * - ``test_far_event_while_answer_half_sent``
     - Host A or B in turn reads 4 KB through window 0, answered in 16 completions of 256 bytes (80 beats) with random TX backpressure of 0.5 on the near TX. The far side gets a link down, hot reset or FLR once the near TX has taken 1, 2, 20, 40, 60 or 79 beats of the answer, 18 rounds in all. The answer has started, so the read must end with its real data, 4,096 bytes in 16 completions, and the scoreboard must find nothing else on either TX. A round in which the first completion's header came after the event fails as a testbench error.
   * - ``test_requester_event_during_flush_of_far_event``
     - TX backpressure is 0.2. Host A has six 512-byte reads waiting at B's far completer, whose latency is 3,000 cycles, when B's link drops or B goes through a hot reset, in turn, so each read is owed one CA. Side A then gets a link down, hot reset or FLR, its input first sampled 0 to 64 cycles after B's (18 gaps). The scoreboard judges every answer on TX A against A's event. ``CONT_CAUSE`` must hold B's event (A's at gap 0), and ``CONT_STATUS`` must show contained, nothing armed and no side in reset once the flush has finished. Both hosts then re-arm. The sweep must reach both a round in which some answers were sent before A's event and a round in which none were, or it fails as a testbench error.
   * - ``test_doorbell_behind_window_write_at_source_event``
     - The host of one side sends a 256-byte window write toward the other side and rings doorbell 6 there behind it, and its own side fails (link down of A, hot reset of B, FLR of A) at offsets +1 to +24 from the doorbell's last beat. Offsets +1, 2, 3, 4, 6, 10, 16 and 24 run again with no posted header credit at the live TX until 6 cycles after the input changes. The window write may arrive once at most. A doorbell applied must give exactly one MSI-X write, after the window write on the live TX, and it must not be applied at +2 and below, without its window write, or in a round without credit, where the window write must not arrive either. ``CONT_DROPPED`` must count exactly the writes that had left the failed side's receive pipeline before the event and were lost (the window write leaves it 3 cycles after its last beat, the doorbell 4). ``EVENT_VECTOR`` must be sent once, and each event must reach both a round in which neither the data nor the doorbell arrives and one in which both do.
   * - ``test_first_write_around_reset_end``
     - A link down, hot reset or FLR of each side is held for 80 cycles, and the failed host presents a one-DW BAR0 write of ``RID_CTRL`` from three cycles before to four after the cycle in which the input returns. RX must take it only after the edge that samples the return. After re-enumeration ``ERR_CAUSE`` must show cause 4 (Memory Space Enable clear), ``ERR_HDR0`` the first DW of the write's header, and ``CNT_REFUSED`` 1.
   * - ``test_record_clear_with_ingress_write_behind``
     - The bridge stays contained throughout. The live host writes ``CONT_CAUSE`` bit 31 with a 64-byte window write right behind it, and the other side fails (link down of B, FLR of A) at offsets -4 to +12 from the clear's last beat. ``CONT_HDR`` must hold the write's header or zero, and bit 30 must show which. When the clear comes first (offset -1 and above), the record must show the new event. ``CONT_HDR`` must then hold the write if RX took its last beat at or after the edge the event is acted on, and must be zero if the write left the receive pipeline more than 2 cycles before that edge. Between the two either outcome is accepted, with one threshold over the offsets. When the clear comes later, the record must read empty with bit 30 clear and ``CONT_HDR`` zero. ``CONT_DROPPED`` is cleared before each round and must read exactly 1 after it, for the window write dropped at ingress.
   * - ``test_requester_event_as_answer_leaves``
     - Host A reads 256 bytes (one piece) or 1 KB (two pieces) through window 0, and side B answers every piece in 64-byte completions. A calibration round without an event gives the edge at which TX A takes the answer's first header. Side A then gets a hot reset, link down or FLR with its input first sampled at every edge from 24 before that edge to 3 after it (every second edge for 1 KB), and 6, 11 and 16 edges after it inside the 1 KB answer. Nothing may leave TX A but what had started, the read must be answered whole or not at all, both hosts must read A's event in ``CONT_CAUSE``, ``CONT_STATUS`` must show the flush finished within 1,500 cycles of re-enumeration, and the bridge must re-arm within 3,000 cycles of both arm writes. A round that leaves the bridge contained is reported and followed by a global reset, so the sweep goes on. At the end both sides set ``ALL_ONES``, 40 reads per host use up the grants of Completer Abort mode, and each controller must hold 11 unused grants at rest, so a read cost that an event left behind shows.
   * - ``test_requester_event_as_answer_leaves_all_ones``
     - the same with the roles swapped, host B reading through side A with ``ALL_ONES`` set on side B before each read, every second edge for both sizes
   * - ``test_requester_event_as_live_answer_leaves``
     - Host A's 256-byte read waits at side B's completer when B gets an FLR or a link down, which owes host A one CA. Side A then gets a hot reset, FLR or link down (FLR of B with a hot reset and with a link down of A, link down of B with an FLR of A) with its input first sampled at every edge from 16 before to 3 after the edge at which that CA leaves TX A in a calibration round, never at or before B's edge. The far completions held through B's FLR are released once B has recovered. The CA must leave whole or not at all, the record must keep B's event, and the flush, re-arm, grant and traffic checks are those of the first row.
   * - ``test_requester_event_as_live_answer_leaves_all_ones``
     - the same with ``ALL_ONES`` set on side A and a 1 KB read in two pieces, so the response is four completions of all-ones data, at every second edge and 6, 11 and 16 edges inside the response
   * - ``test_own_event_as_bar0_completion_leaves``
     - Host A reads ``SPAD3`` through BAR0, and side A gets a hot reset or a link down with its input first sampled from 5 edges before to 2 after the edge at which TX A takes the completion in a calibration round. The rounds run with the bridge armed and then with it contained by an FLR of side B just before. At most one completion may leave, and the flush and re-arm checks are those of the first row.
   * - ``test_requester_event_as_timeout_answer_leaves``
     - ``CPL_TIMEOUT`` of side A is 1 us and side B never answers host A's 256-byte read, so the read ends with a CA at its timeout. Reads are queued at one phase of the microsecond, and two calibration rounds must give the same edge for the CA on TX A. Side A's hot reset, link down or FLR is first sampled from 36 edges before that edge (every third edge up to 12 before) to 3 after it. The CA must leave whole or not at all, and the flush, re-arm, grant and traffic checks are those of the first row.
   * - ``test_requester_event_as_timeout_answer_leaves_all_ones``
     - the same with ``ALL_ONES`` set on side A and a 1 KB read in two pieces, so the timeout answer is four completions of all-ones data, at every second offset of the sweep and 6, 11 and 16 edges inside the answer
   * - ``test_stall_as_answer_to_stalled_side_is_staged``
     - ``STALL_TIMEOUT`` of side A is 1 us. Host A's 256-byte read waits at side B's completer, TX A holds the last or a middle beat of a 256-byte write from host B, and a 64-byte write of host B waits behind it, without posted credit on TX A (and with it in a few rounds behind a last beat). The function reset that the stall starts holds RX A's ready low from the cycle the event is acted on. A first round takes from it the phase of the stall within the microsecond, and each later round queues the waiting write half a microsecond from that phase and takes the stall again from RX A's ready, and every round is judged at the offset it reached. The far completion is released so that an idle TX A would take the answer from 10 edges before to 4 after the stall. The held write must finish, the waiting write must follow it only behind a last beat with credit and be counted in ``CONT_DROPPED`` otherwise, the answer may leave only behind a last beat when the waiting write has no credit, with one threshold over the offsets, and the flush, re-arm and traffic checks are those of the first row.
   * - ``test_requester_event_as_ingress_answer_leaves``
     - Side B gets an FLR or a link down with its input first sampled at the edge after RX A takes host A's 256-byte read, which is then still in the receive pipeline and gets a CA at ingress. Side A's event follows as in ``test_requester_event_as_live_answer_leaves``, sampled at every edge from the one after B's to 3 after the edge at which the CA leaves TX A in a calibration round. Further rounds have B's FLR sampled 2 and 3 edges after the read and A's hot reset 3 to 8 edges after it, always after B's. The read must never be forwarded, and the other checks are those of that test.

Answer at ingress in all-ones mode (``test_cont_ingress_all_ones.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test is alone in its module, because an RTL assertion that fails stops the simulation. It is ``test_requester_event_as_ingress_answer_leaves`` of the timing sweeps with ``ALL_ONES`` set on side A and a 1 KB read, so the response at ingress is four completions of all-ones data, with side A's input also sampled 6, 11 and 16 edges inside it, and with B's input sampled at the edge after the read only. Its checks are those of that test.

Design review findings
----------------------

The findings are listed in the design review. Parts of a finding that belong to containment have no test yet.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - #
     - covered by
   * - 1
     - ``test_timeout_window_1_7_and_10_us_both_modes``, ``test_timeout_window_50000_us_both_modes`` (outside CI, see Long completion timeouts), and in the unit testbench ``test_completion_timeout_1us``, ``_7us``, ``_10us`` and ``test_quarantine_ends_within_window``
   * - 2
     - the arrival side: ``test_invalid_segment_then_read``. The flush: ``test_link_down_with_unstarted_writes_ahead_of_completion``.
   * - 3
     - ``test_write_then_far_completion_on_one_rx_with_destination_credit_zero``
   * - 4
     - payload rollback after a length error: the Length and beat count cases of ``test_malformed_tlps_dropped_and_logged``, each followed by a good write. Reset in mid-TLP: ``test_global_reset_in_mid_traffic_both_directions``. Epochs: ``test_link_down_each_side_mid_traffic_then_rearm`` and ``test_hot_reset_and_flr_each_side_mid_traffic`` (no write from before an event after re-arm), ``test_link_down_while_write_payload_trickles``.
   * - 5
     - the arrival side, one answer per read whatever arrives in the same cycle: ``test_timeout_not_early_on_reused_tag`` of the unit testbench, which sweeps a last completion across its expiry, and ``test_emission_bank_conflict``. The event: ``test_containment_bound_all_tags_and_budget`` (128 arrived reads with their answers queued) and ``test_link_down_with_completions_queued_toward_failed_side``.
   * - 6
     - ``test_segments_invalid_from_random_start`` and ``test_global_reset_in_mid_traffic_both_directions`` for the global reset, ``test_segments_invalid_after_global_reset_and_flr`` for the function reset.
   * - 7
     - ``test_writes_drain_with_far_np_credit_zero`` and ``test_writes_pass_reads_waiting_for_grants``
   * - 8
     - ``test_bar_sizing_by_writing_all_ones`` and ``test_first_and_last_byte_of_segments_0_and_255``
   * - 9
     - ``test_unaligned_512_byte_and_4kb_reads`` and ``test_far_mrrs_128_256_and_512``. A link down in the middle of a split read: ``test_link_down_in_split_read_partly_issued``.
   * - 10
     - ``test_posted_throughput_both_directions``, ``test_one_beat_tlps_leave_back_to_back``, ``test_read_throughput_far_latency_1_5_us`` and ``test_read_tags_back_to_back``
   * - 11
     - ``test_segment_entry_written_in_either_dw_order_or_as_one_write``
   * - 12
     - the grant budget: ``test_read_budget``. The 1,000-cycle bound: ``test_containment_bound_all_tags_and_budget``.
   * - 13
     - a far UR with a read partly issued: ``test_far_ur_and_ca_answered_as_one_cpl`` and ``test_far_ur_and_ca_on_one_piece``. A timeout with pieces unissued: ``test_completion_timeout_1us``. The link down: ``test_link_down_in_split_read_partly_issued``.
   * - 14
     - ``test_split_write_then_read_same_256_bytes``
   * - 15
     - ``test_flr_in_mid_write_discards_rest_of_tlp``
   * - 16
     - ``test_egress_stall_contains_and_live_host_keeps_access``
   * - 17
     - ``test_link_down_with_completions_queued_toward_failed_side``
   * - 18
     - ``test_containment_bound_all_tags_and_budget``

Formal
------

Ten units carry properties in ``dv/formal``, one of them (``tnb_egr``, through ``tnb_egr_need_props.sv``) in simulation only. Each property module is bound to its unit, so the RTL is unchanged, and holds every property twice: as an immediate assertion for SymbiYosys (under ``FORMAL``) and as concurrent SVA for Verilator. ``dv/formal/props.f`` adds the concurrent forms to the simulation build, where they run in every test. ``make formal`` runs each ``dv/formal/*.sby`` into ``build/formal``, up to three files at a time (``FORMAL_JOBS``), prints one line per proof and writes ``build/status/formal``. A proof passes only when SymbiYosys reports PASS, so an error, a missing tool, a time-out or an undecided induction fails the target.

Every proof starts in reset. The input constraints are the interface rules of the unit and are written next to the assumptions: pushes within the depth, pops of a present head, a retire pointer that moves by at most one number a cycle, and a tag issued only while one is ready. In simulation the same rules are assertions. The tracked write and entries are chosen by the prover, and in simulation the next one is tracked whenever the tracker is free.

The egress, receive and tag tracker properties are phrased at the ports of the submodule that owns them, and the receive proofs run on the whole ``tnb_rx`` with the properties bound into it and into ``tnb_rx_beats``. Their input rules are:

- ``tnb_egr_credit``: one grant at a time, only to a source shown ok, with its head advanced, and none in the cycle after a grant with payload. The far side never advertises more than half the counter range beyond the consumed count, a limit never falls back, and the infinite flags keep their value out of reset. A source's head is the one it named a cycle earlier (``need_dw`` if kept, ``need_dw_granted`` if advanced). A refund names one of the six sources.
- ``tnb_egr_tx``: one grant at a time, only while ``o_decide`` is high and never in a cycle of a cut or a discard. A staged TLP has the beats its Length asks for (1 to 64 DWs from a FIFO, at most 2 DWs inline). The port is cut (``i_link_cut``) only by a link reset or a link failure, and a failure by the side's own stall discards the chosen TLP (``i_link_failed``) without a cut, once until a header is taken or the link resets. Each payload FIFO is valid while a granted TLP owes it beats. The proof also assumes that the TLPs queued at once differ in DW2 bits 3:0, so that a header on the port names one of them.
- ``tnb_rx``: a link reset comes with a function reset. The Initiate FLR pulse comes outside a function reset and while no kept configuration request waits for its replay, and its function reset begins in the next cycle. Every other input, the RX stream included, is free. The stamp proof of ``tnb_rx`` needs none of these rules. The grant check adds that an event (``fail``, with ``fail_stall`` only on a stall) comes inside a function reset, that the controller model sends a non-posted TLP only on a grant it holds unused, and that ord and cfg return only NP and local entries that rx has handed them.
- ``tnb_npt_tags``: the egress issues a piece only while a tag is ready, a first piece only outside a read being issued and a later piece only inside one, and starts the timer only of a held tag not yet timed. An event names a failed side. The buffer reports parts in the order they were accepted, the emission releases held tags only, takes a descriptor only once it was given and while its read is queued, and chooses a first completion only for an answer it took and not recalled, while the read is still queued. rx never aborts a part in the cycle of a header or a beat.
- The completion stamp check connects ``tnb_rx``, ``tnb_npt_tags`` and ``tnb_npt_buf`` as ``tnb_top`` does (``tnb_stamp_formal.sv``) and keeps the rules of both units. The issue, the emission and the events are free within those rules.

In simulation the credit rules are checked from the third cycle without a grant after the limits last broke the limit rules, because tests set a limit below one already advertised and change the infinite flags, and the gate keeps a margin from the old limit through a run of header grants. The TX signature in simulation is Fmt, Type, Length and header DWs 2 and 3, and the payload is followed by its low byte. Two TLPs with the same signature queued across a cut would make the order check ambiguous there.

.. list-table::
   :header-rows: 1
   :widths: 40 18 20 10 12

   * - property
     - unit, size
     - mode, depth
     - last run
     - wall time
   * - a tracked push leaves exactly once and in push order, and valid, full, count and free follow a reference count
     - ``tnb_fifo``, depth 4 and depth 3, width 8
     - prove, ``abc pdr``
     - passed
     - 4 s (both sizes side by side)
   * - a tracked entry is offered only after the retire pointer has stepped to its stamp (bypass or an event excepted), leaves in push order, and is offered once its stamp is passed
     - ``tnb_ord_queue``, depth 4, width 9, with and without marks
     - prove, k-induction depth 3
     - passed
     - 1 s (both side by side)
   * - a read or a completion without bypass is never offered to the egress while a write numbered below its stamp has not retired
     - ``tnb_ord``, arrival numbers of 4 bits with 4 headers and 2 entries per queue, and of 5 bits with 8 headers and 4 entries per queue
     - prove, k-induction depth 1 (Bitwuzla)
     - passed
     - 117 s (both side by side)
   * - every read and every completion part leaves rx with a stamp equal to the count of writes rx has pushed or dropped before it, which is the numbering of ``tnb_ord``
     - ``tnb_rx``
     - prove, ``abc pdr``
     - passed
     - 10 s
   * - a completion descriptor without the bypass bit leaves the tag tracker with a stamp less than half the ring (63 numbers) behind that count or one ahead of it, the window the ``tnb_ord`` proof assumes
     - ``tnb_rx``, ``tnb_npt_tags`` (4 tags) and ``tnb_npt_buf`` (4 tags) connected as in ``tnb_top``
     - bmc, depth 18
     - passed
     - 12 s
   * - the shown tag is free, below 32 while the far side has Extended Tag off, and never the tag issued in the cycle before
     - ``tnb_npt_tags``, 128 tags
     - prove, k-induction depth 2
     - passed
     - 57 s
   * - a read (named by its head tag from the issue of its first piece) gets at most one descriptor, and one more only after a recall, which happens at most once
     - ``tnb_npt_tags``, 128 tags
     - bmc, depth 10
     - passed
     - 194 s
   * - the same one answer per read, given that a first piece is issued only on a tag whose read is free
     - ``tnb_npt_tags``, 128 tags
     - prove, k-induction depth 1 (Bitwuzla)
     - passed
     - 80 s
   * - a first piece is issued only on a tag whose read is free, and one answer per read, the shown tag rules and every invariant below, with no rule on the first piece
     - ``tnb_npt_tags``, 4 tags (``TAGS``, ``TAG_W`` and ``SHORT_TAGS`` set by parameter)
     - prove, k-induction depth 8 (Bitwuzla)
     - passed
     - 7 s
   * - re-arm only with both armed bits, no function reset, both links up, the flush finished and no event; an event leaves the bridge contained with both armed bits clear; an armed bit is set only by an arm write while contained; the flush finishes only after two idle cycles without an event; a falling link is an event two cycles later; re-arm within 17 quiet cycles of both sides armed
     - ``tnb_cont``
     - prove, ``abc pdr``
     - passed
     - 2 s
   * - every grant fits the live limit of its class, ``(limit - (consumed + needed)) mod 2^n <= 2^(n-1)`` for headers (12 bits) and data (16 bits) unless the class is infinite, against consumed counters kept from the grants and the refunds; the unit's own consumed counters equal them; a source shown ok has credit for its head; no source is shown ok in the cycle a refund is applied to the counters or the next
     - ``tnb_egr_credit``, the six sources of the egress
     - prove, k-induction depth 4
     - passed
     - 97 s
   * - a header on TX is the oldest granted TLP whose header has not left, or a later one only when every TLP before it was pending at a cut; tlast comes exactly on the beat the Length gives; each payload beat is the next beat of its own TLP (inline data, or the next beat of its FIFO in pop order); no FIFO beat is popped that no granted TLP owes; ``o_waiting`` is high while a granted TLP that was not cut has not left; no grant follows a grant with payload
     - ``tnb_egr_tx``, the egress sources, with one discarding event at a time
     - bmc, depth 13
     - passed
     - 183 s (both side by side)
   * - the same, with two discarding events in consecutive cycles
     - ``tnb_egr_tx``
     - bmc, depth 13
     - passed
     - (with the task above)
   * - a header is taken exactly from the beat that starts a TLP on RX; a payload beat is taken exactly when it belongs to a TLP whose header came after the last function reset, so the rest of a TLP cut by a reset is never paired with the next header
     - ``tnb_rx`` (at the ports of ``tnb_rx_beats``)
     - prove, ``abc pdr``
     - passed
     - 2 s
   * - every TLP taken on RX has exactly one outcome (posted queue, NP queue, completion path, cfg, or containment drop) unless a function reset discards it, configuration requests kept through the reset of an Initiate FLR included (counted apart from the other TLPs, replayed one a cycle once the reset ends, and dropped by a later event or link reset before their replay): outcomes never outnumber the TLPs taken, at most 5 wait besides the kept requests, and none waits 16 cycles after the last beat
     - ``tnb_rx``
     - bmc, depth 18
     - passed
     - 129 s
   * - a controller model counts the grant pulses of rx, less the non-posted TLPs it sends, and forgets them when a function reset begins, except one that only an egress stall started, and again at a link reset or another event during that reset; its count, the pulse on its way and the grants of the TLPs inside rx add up to the unclassified count of ``tnb_rx_grant``, and the model never holds more than 32
     - ``tnb_rx``
     - bmc, depth 24
     - passed
     - 19 s

The grant count check is bounded, because a run of ``abc pdr`` on an earlier form of it was stopped unfinished after six minutes. It catches a stall reset that takes back the unused grants within four steps, but 24 steps are too few to break the bound of 32 directly, which follows from the count and ``a_unclassified_in_range`` of ``tnb_rx_grant`` in simulation.

We read the RTL with ``SYNTHESIS`` defined, because Yosys does not take the units' own concurrent assertions, so those run in simulation only.

The FIFO and ordered-queue property modules share one tracked-entry module (``tnb_track_props.sv``), which picks the tracked push and keeps the reference count. The ordered-queue properties still read the queue's pointers, eligible flags and entries through the bind, for the induction.

The ordering proof and the induction proof of one answer per read carry invariants of their own (``h_`` assertions in the property modules), which are proved with the properties and run as concurrent assertions in simulation too:

- In ``tnb_ord`` the tracked write is the pushed-number FIFO entry that ``write_ahead_r`` counts from its head, unretired and not passed by the retire pointer. The entries of that FIFO are unretired and increase from the retire pointer, and only numbers between the retire pointer and the numbering carry a retired flag. A tracked read or completion that must wait for the tracked write sits in its queue slot with its eligible flag clear and its stamp at most half the ring ahead of the retire pointer. The stamp window of a completion (at most one number ahead of the numbering) is required only while it is held behind writes, that is without the bypass bit and pushed outside an event. A bypass completion can carry any stamp, so its stamp says nothing about the numbering. The harness counts agree with the design's counts and pointers.
- In ``tnb_npt_tags`` a read is picked for a descriptor only while nothing of it is offered, taken or answered, and its descriptor follows a cycle later while it is queued. Nothing is offered or taken while a read waits for data or for its descriptor, and an answer is counted only while the read is queued or free. A recall leaves the read waiting for a new descriptor with the synthesized kind, which it keeps until its tag is issued again.
- For the proof without a rule on the first piece, ``tnb_npt_tags`` also keeps its tag ownership (``h_head_held``, ``h_open_counted``, ``h_piece_owned``, ``h_issue_owned``). An open read holds its head tag, whose head is itself, and no first completion of a waiting read has been chosen. A waiting read's head piece is issued, partly or wholly arrived or done, or has just expired and ends the read in this cycle. An answered read keeps its head tag pinned. The open count of a waiting read equals its pieces issued and not yet written, counting a piece whose write or far error the read sees in this cycle and one that has just expired. A piece that still expects data belongs to a waiting read, and so does a read whose later pieces are being issued.

The harness settles whether the tracked write comes before a tracked entry's stamp when the later of the two is picked, while both numbers are close to the numbering, and keeps the result. Comparing stored numbers later gives false failures once the numbering has wrapped past the stamp, which a bounded run at a 4-bit arrival number showed.

``tnb_ord`` has no parameters, so ``tnb_ord_order.sby`` reads ``tnb_pkg.sv`` with smaller sizes: a few lines of Python in the ``.sby`` file copy the package and replace ``ARRIVAL_W``, ``P_HDR_DEPTH``, ``NP_DEPTH`` and ``CPL_DEPTH``, and the proof stops with an error when one of them is not found exactly once. The RTL is read unchanged. Both inductions run on Bitwuzla, because Yices had not finished the induction step of the ``tnb_ord`` proof at the small size after five minutes, while Bitwuzla takes seconds.

Two input rules are stricter than before, and both are assertions in simulation. rx numbers a write, pushed or dropped, only while ``o_p_hdr_free`` is not zero, which keeps the unretired span within 63 numbers. The emission takes a descriptor only while its read is queued, as ``tnb_npt_reads`` asserts.

The times are from ``make formal`` in the ``.ci/run`` of commit 3d8f7c1, which took 5 minutes 17 seconds of wall time with up to three ``.sby`` files at a time and the two tasks of one file side by side, on a machine that was also running a layout at low priority.

What is not proved:

- Ordering in ``tnb_ord`` is proved at the two reduced sizes, not at the package sizes (7-bit arrival numbers, 32 headers, 32 reads and 128 completions). At the package sizes the properties and invariants run in every simulation.
- The ``tnb_ord`` proof assumes (``u_stamps_legal``), with the numbering counted from the writes that rx pushes or drops: a read is pushed with a stamp equal to the numbering or one ahead of it, a completion without the bypass bit with a stamp less than half the ring behind the numbering (63 numbers at the package size, 7 and 15 at the two proof sizes) or one ahead of it, and each only while its queue has room. ``tnb_top`` connects rx's ``o_p_hdr_valid``, ``o_p_drop``, ``o_np_valid`` and ``o_np_desc`` and the tag tracker's ``o_desc_valid`` and ``o_desc`` straight to those ports. ``tnb_rx_stamps.sby`` proves at the package sizes that rx stamps every read and every completion part with exactly the numbering, which gives the read window with nothing left to simulation. The completion window is checked through ``tnb_rx``, ``tnb_npt_tags`` and ``tnb_npt_buf`` connected as in ``tnb_top`` to depth 18 at 4 tags (``tnb_cpl_stamps.sby``). The first descriptor without the bypass bit can leave at step 13, seven cycles after its completion left rx, and a write takes at least two RX beats, so the check covers the shortest path from a completion to its descriptor with writes behind it. The room in the queues is not proved and stays an assertion in simulation, as do the other input rules of the ``tnb_ord`` proof (``a_writer_legal``, ``a_reader_legal``).
- The completion window does not hold in every case, so no unbounded proof of it is possible. A whole read waits in READ_DUE for the find-first in ``tnb_npt_reads`` that pushes one descriptor a cycle, lowest head tag first, and keeps the stamp of its last part. When a wheel advance times out many pieces at once, the expired reads become due one a cycle, and a read with data under a higher head tag waits behind all of them while writes keep arriving on the same RX stream. Its stamp then falls behind by the writes that arrive meanwhile (6 in ``test_stamp_wait_70_writes_mid_timeouts``). With more than about 120 expiries and back-to-back writes of one payload beat the stamp can fall 64 or more numbers behind, which ``a_stamps_legal`` reports and which ``tnb_ord`` compares on the 128-number ring as a stamp ahead of the numbering, and the completion is then held until further writes have retired. This was found by reading the RTL. ``test_read_stamp_wait`` could not build it from the ports, because one-piece reads time out at most 18 to a wheel step, and the bounded check cannot reach it, because no piece expires within 575 cycles of its issue.
- A completion with the bypass bit has no stamp window, because rx does not bound it. An answer that is synthesized (after an event or a timeout) or carries UR or CA keeps the zero stamp its read was given at its opening, or the stamp of an older completion part. In ``test_cont.test_hot_reset_and_flr_each_side_mid_traffic`` the answers synthesized after the Function Level Reset of side B are pushed with stamp 0 while the numbering is at 97, which on the 128-number ring reads as 31 numbers ahead. The proof leaves these stamps free, and the queue makes such a completion eligible at its push whatever its stamp.
- Posted order through ``tnb_ord`` rests on the ``tnb_fifo`` proof of its header FIFO. The payload path and the drop marks on the posted head are not proved.
- That a first piece is issued only on a tag whose read is free (``open_free``) is proved without a bound at 4 tags only (``tnb_npt_tags_open.sby``), with the tag ownership invariants above and the real timer wheel. At 128 tags one answer per read is proved given ``open_free`` and checked without it to depth 10. At 8 tags the induction at depth 8 does not close. It fails on ``h_open_counted`` in a state where all eight tags are marked for expiry and the wheel advances while they are still expiring one a cycle, which the spacing of at least 71 cycles between advances rules out. The invariant over the marks and that spacing was not written, and a run at depth 12 was stopped before it finished. Every form assumes the rules of the egress, the buffer and the emission listed above, which are assertions in simulation. The buffer and the emission are not proved to keep them.
- Tag ownership reads the tag state inside ``tnb_npt_tags``, so it checks the tracker against its own notion of a free tag. When a tag may be reused (completion, release, quarantine) is not modelled from the ports.
- The inductions read internal signals through the bind: the queue pointers, eligible flags and entries of ``tnb_ord_queue``, the arrival numbers, retired flags, pushed-number FIFO and header room of ``tnb_ord``, the read states, open counts, issued, taken and committed flags and picked read of ``tnb_npt_reads``, and the tag states, heads, pins, issue state and expiry registers of ``tnb_npt_tags``. A rename of those signals must be followed in the property modules, and a change of the read or tag state encoding in ``tnb_npt_tags_props.sv``.
- The re-arm bound of 17 cycles is what the design reaches after the 16-cycle function reset of an Initiate FLR or a stall. The specification gives no figure.
- The egress TX proof is bounded at depth 13, which covers a one-beat TLP and a TLP of four payload beats through the TX register slice with cuts around them. Each further step roughly doubles the solver time and ``abc pdr`` did not converge within ten minutes. k-induction at depth 8 (Bitwuzla, task ``one_failure``) passes its base case and fails in the induction step on ``p_pops_owed``, the rule that no FIFO beat is popped that no granted TLP owes. The invariants that would tie the harness queue and its counts of owed beats to the unit's registers were not written, and the failing state was not traced further.
- The task ``repeated_failure`` lets events of one side come in consecutive cycles (for example a link down and then a hot reset of the same side, which ``tnb_cont`` can report). It found that the TX unit marked its discard flag again in the cycle it discarded the chosen TLP, so the next TLP chosen once grants resumed was discarded without being sent. The unit now marks only a chosen TLP that no earlier event discarded, and the task passes to the same depth.
- The credit proof takes the head sizes from the sources' ``need_dw`` outputs, for every Length up to 1023 DWs. That these sizes match the granted headers (the Length, or zero without data) is checked only in simulation, by ``tnb_egr_need_props.sv`` bound into ``tnb_egr``, which has no formal form.
- That every TLP granted to ``tnb_egr_tx`` has its header taken by the port or is refunded once, with the payload DWs of its header, is checked in simulation only (``a_tx_ledger_settled``), because with it the bounded TX proof did not reach depth 13 within its time limit. The credit proof takes the refunds as inputs.
- The credit induction reads the gate's registered margins, per-source sums, refund stages and refund flag as invariants, so a rename of those signals must be followed in ``tnb_egr_credit_props.sv``.
- The TX properties check the order of headers by signature and the payload by its low bits. The tag written into a read header, tkeep and the header bits outside the signature are not checked by this proof.
- Only the TX unit is proved. The sources, their drops of staged TLPs on an event, and the stall timer of ``tnb_egr`` are not, so "dropped only in a cut" is shown for a TLP once the arbiter has chosen it.
- The receive outcome property is bounded at depth 18, which holds a full pipeline of five configuration requests through the reset of an Initiate FLR and their replay, but only a short run of traffic ahead of the 16-cycle drain window. With the kept requests ``abc pdr`` did not converge within seven minutes. k-induction at depth 12 (Bitwuzla) passes its base case and fails in the induction step on ``p_outcome_owned``. The invariants that would tie the harness's counts of pending TLPs to the valid flags of stages S0 to S4, the kinds of the TLPs they hold and the kept-request slots were not written, and the failing state was not traced further.
- The receive outcome property counts outcomes and does not match them to their TLP, so a lost TLP and a duplicated one in the same window would cancel. The drain bound of 16 cycles covers two configuration writes in a row and the replay of five kept requests, and the specification gives no figure. The model of the kept requests follows the replay of one request a cycle in ``tnb_rx``, so a change of that timing must be followed in ``tnb_rx_props.sv``.
- ``tnb_npt_buf`` and ``tnb_npt_emit`` have no proofs.

Mutation
--------

``dv/mutants/mutants.tsv`` holds the one-line faults drawn so far with ``dv/mutants/draw.py`` and ``make mutants`` runs each against its test. Rows are drawn per unit when the unit's tests first pass: rx, xlat, ord, cfg and egr with the posted path, npt and a second ord row with the read path. Row m04 left the table when its line, the rx ``length_flagged`` register, was removed. Row m13 left the table when the cfg read mux it changed was rewritten as an if chain with the message registers. Rows whose statement moved to another line or file were re-pointed to the same statement (m16 now sits in ``tnb_egr_stage.sv``, m15 in ``tnb_egr_tx.sv``, m01 in ``tnb_rx_beats.sv``, m05 in ``tnb_rx_route.sv`` and m02 in ``tnb_rx_output.sv``), and rows m02 and m17, whose statements gained a term (the rx function reset flush and the egress credit advance), keep their operator on the changed statement. Row m01 is waived as equivalent, with its reason in the table. Rows m27 to m29 (containment), m30 and m31 (message unit) and m32 (cfg, in place of m13) were drawn when those units' tests first passed, which brings the table to 30 rows, 16 in control logic.

Coverage
--------

Coverage is collected on the same Verilator builds that ``make test`` runs, so there is no second regression. Both groups are compiled with ``--coverage-line --coverage-user``, and each module run writes its own data file, ``build/results/<module>/coverage.dat`` (``+verilator+coverage+file+``). ``make coverage`` merges these files with ``verilator_coverage --write`` and ``dv/coverage/check.py`` reads the merged file, writes ``build/coverage/summary.txt``, ``uncovered.txt`` and ``excluded.txt``, and sets ``build/status/coverage``. On the CI command line it comes after ``test`` (``make -k lint elab mutants test coverage``), and the check then runs once the simulations have finished and is counted in the test summary. ``SIM_COVERAGE=0`` builds without instrumentation. The variable is not called ``COVERAGE`` because cocotb turns on coverage of the Python code whenever that name is in the environment.

The check fails when the line or the branch figure is below 90 %, when a cover point of the test plan was not hit, when a module that was due to run left no data file, or when an exclusion matches no point. We count over ``rtl/`` only, with these rules:

- A point that differs only in its hierarchy (side A and side B, the top and the ``tnb_npt`` unit testbench) is one point, and it is hit when any of its instances was hit.
- A branch point is an arm of an ``if``, ``else if`` or ``case``, or of a conditional operator.
- A line is a source line in the span of at least one point, and it is covered when every point whose span holds it was hit.

Instrumentation leaves the cycle counts unchanged. Three modules run side by side with and without it, on the shared machine, took:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - module
     - without
     - with coverage
     - cost
   * - ``test_posted``
     - 82 s
     - 88 s
     - 7 %
   * - ``test_errors``
     - 120 s
     - 132 s
     - 10 %
   * - ``test_reads``
     - 99 s
     - 102 s
     - 4 %

The top build took 2 min 43 s with coverage and 1 min 25 s without, at different loads. The whole ``make test`` with coverage took 16 min 45 s of wall time with three simulations at a time.

Figures
~~~~~~~

The figures of ``make coverage`` in the last ``.ci/run`` (``make -k lint elab formal mutants test coverage`` on commit 2871156, 319 passed, none failed, three skipped), for the whole design and every file below 100 %:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - file
     - lines
     - branches
   * - whole design
     - 99.7 % (3,520 of 3,529)
     - 99.6 % (1,328 of 1,334)
   * - ``tnb_npt_emit_data.sv``
     - 98.4 % (121 of 123)
     - 97.7 % (42 of 43)
   * - ``tnb_npt_emit_take.sv``
     - 98.8 % (83 of 84)
     - 97.0 % (32 of 33)
   * - ``tnb_cfg_regs.sv``
     - 98.6 % (141 of 143)
     - 98.4 % (60 of 61)
   * - ``tnb_npt_tags.sv``
     - 99.2 % (263 of 265)
     - 98.4 % (120 of 122)
   * - ``tnb_cont.sv``
     - 99.1 % (217 of 219)
     - 98.4 % (60 of 61)

Every other file is at 100 %. All 42 cover properties of the plan were hit and the three tests that assert their points passed.

Cover points of the test plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The points of the Cover points table are counted by cover properties in ``dv/coverage``, compiled into the top build through ``dv/coverage/tnb_cover.f`` and bound into ``tnb_top``, ``tnb_cfg``, ``tnb_cfg_space``, ``tnb_cfg_cplq`` and ``tnb_rx_decode``. The stream points are taken from the top ports, where a tracker follows each RX TLP from its header to ``tlast`` and compares the beats with Length. ``dv/coverage/cover_points.txt`` lists the properties of each row. The three rows that their tests assert are checked by the outcome of that test instead.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - cover point
     - counted by
   * - every cause that applies, posted and non-posted
     - ``c_cause_<n>_posted`` and ``_non_posted`` for causes 1 to 8 and 10, ``c_cause_11_non_posted`` and ``c_cause_9_completion``. Cause 12 is not in the error table of the specification.
   * - ERR_COR, ERR_NONFATAL and ERR_FATAL sent and held back
     - ``c_err_<kind>_sent`` and ``c_err_<kind>_held_back``
   * - a second error of a class while its message is pending
     - ``c_err_<kind>_while_pending``, for all three kinds
   * - Length against beat count
     - ``c_length_early_posted``, ``c_length_late_posted``, ``c_length_early_non_posted``, ``c_length_late_non_posted``
   * - Max_Payload_Size 128, 256 and a code above 256
     - ``c_over_mps_128``, ``c_over_mps_256``, ``c_over_mps_code_above_256`` (a write over the size in effect)
   * - global reset in mid traffic
     - ``c_reset_both_rx_inside_tx_held``
   * - a TLP at reset release and a read at the first grant
     - ``c_rx_tlp_at_reset_release``, and ``c_read_at_first_grant`` (a non-posted header within three cycles of the first grant, after a release that met a TLP)
   * - all 32 grants in use, one write of posted data credit, 32 one-beat TLPs waiting
     - the tests named in the table, which must pass

Exclusions
~~~~~~~~~~

Points are left out by ``dv/coverage/exclusions.txt``, which names a file and a pattern on the source line, or the ``ifndef SYNTHESIS`` blocks, with the reason. The RTL carries no coverage pragma.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - points
     - reason
   * - ``ifndef SYNTHESIS`` blocks of every file
     - code that only feeds the concurrent assertions (shadow counters and expected values), not built into the chip
   * - the ``BAR4_MASK`` condition of the BAR4 low DW write in ``tnb_cfg_space.sv``
     - with 64 GB segments BAR4 spans 2^44 bytes, so no bit of its low DW is writable and the condition is constant false in this build
   * - the zero-timeout guard in ``tnb_npt_wheel.sv``
     - ``CPL_TIMEOUT`` is clamped to 1 to 50,000 and resets to 50,000, so the wheel never sees zero
   * - the ``is_4dw`` arm of ``hdr_address`` in ``tnb_rx.sv``
     - Verilator 5.052 never counts an ``if`` arm that ends in a ``return`` inside a function (checked on a small design), and 4 DW headers pass through this function in every posted test

Uncovered areas
~~~~~~~~~~~~~~~

The points left uncovered, in terms of the specification:

- an Initiate Function Level Reset written while earlier local completions to the same host (configuration or BAR0 read answers held by TX backpressure) still wait, so the reset must wait for the write's own completion behind them;
- a configuration write to BAR0 (0x10 or 0x14) with byte enables other than 0xF;
- saturation of the error counters and of ``CONT_DROPPED`` at all ones, which takes 2^32 events (see Not checked);
- a far UR or CA completion accepted in the same cycle as a containment event of the requester's side;
- a far link down or hot reset while a tag whose read was already given the synthesized answer (by a timeout, for example) is still orphaned or in quarantine;
- after a containment event, a far completion whose Length and beat count disagree, for a piece that had all its data when the event came, of a read that is not given the synthesized answer.

Two ``default`` arms of full ``case`` statements in the tag tracker emission (``tnb_npt_emit_take.sv`` and ``tnb_npt_emit_data.sv``) are unreachable and are left in the figures.

Not checked
-----------

- Counter saturation at all ones, because 2^32 errors cannot be simulated. Only the clear on write and the count are checked.
- An error raised in the cycle its kind of message is being sent, which the tests cannot place from the ports.
- The exact set of writes dropped at an event and the exact cycle of the event's effect, which the ports do not fix. The scoreboard accepts every outcome the specification allows (see Containment).
- Three or more values of ``CPL_TIMEOUT`` with pieces outstanding at once. Only a change between two values is tested.
