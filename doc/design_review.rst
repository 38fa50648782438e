Design review
=============

The plan was reviewed twice before the RTL by readers who had no part in it and worked from the requirements and the plan alone. They walked concrete cases through the plan and reported only faults they could show. Every case below held for the plan as written, and the plan was changed as the fix column says. The last column names the tests that cover the case. A test listed in the known issues of the README is marked as failing, with the reason given there.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - An 8-slot timer wheel with a 3-bit stamp lets a tag issued late in a slot expire on the next advance, up to T/8 early, and cannot make T/8 slots from 1 us ticks for T below 8 us. Real completions are replaced by synthesized ones.
     - data corruption
     - 16 slots, a tag stamped current + 9, a 1/8 us prescaler and a wheel step every T ticks, so a timeout lands in (T, T + T/8].
     - test_read_timeout.test_timeout_window_1_7_and_10_us_both_modes, test_read_timeout.test_timeout_window_50000_us_both_modes (skipped in make test, no recorded result), test_npt.test_quarantine_ends_within_window, test_wheel.test_window_50000_us_early_and_late_in_a_slot, test_wheel.test_window_1_and_7_us_from_every_cycle_of_a_slot
   * - 2
     - Eligibility compared with a count of started writes. A write dropped by a flush or a translation miss never starts, so a read or completion stamped behind it waits forever.
     - hang
     - A write retires when it starts or when it is dropped anywhere, and eligibility compares with retirement.
     - test_reads.test_invalid_segment_then_read, test_cont.test_link_down_with_unstarted_writes_ahead_of_completion
   * - 3
     - Stamps taken at ord, which writes and completions reach by paths of different depth, let a 1 DW completion right behind a write take a stamp that leaves the write out and pass it.
     - ordering violation
     - rx numbers TLPs in wire order and every NP entry and completion part carries the count of posted writes received before it.
     - test_reads.test_write_then_far_completion_on_one_rx_with_destination_credit_zero, test_reads.test_reads_wait_behind_writes_after_arrival_numbers_wrap
   * - 4
     - A TLP still in the rx or xlat pipeline when an event flushes ord enters the queue afterwards and is delivered after re-arm. A reset in mid-TLP leaves payload beats that pair with the next header.
     - late write, data corruption
     - A containment epoch is stamped at header capture and old-epoch TLPs are dropped or answered at ord. The payload FIFO rolls back to the last whole TLP.
     - test_errors.test_malformed_tlps_dropped_and_logged (rollback on a length error), test_cont.test_link_down_each_side_mid_traffic_then_rearm, test_cont.test_link_down_while_write_payload_trickles, test_cont_events.test_long_writes_while_contained_counted, test_cont.test_hot_reset_and_flr_each_side_mid_traffic
   * - 5
     - A read whose last part has arrived and whose descriptor is queued also gets a synthesized response on the event, so the host gets two answers.
     - invariant broken
     - One state flop per tag decides between delivery and synthesis.
     - test_npt.test_timeout_not_early_on_reused_tag (a last completion swept across its expiry gives one answer), test_npt.test_emission_bank_conflict, test_cont.test_link_down_with_completions_queued_toward_failed_side, test_cont.test_containment_bound_all_tags_and_budget
   * - 6
     - Segment VALID bits kept in SRAM start random and survive FLR and hot reset, so a write to an unprogrammed segment is forwarded with a random base.
     - data corruption
     - VALID bits in flops, cleared by the global reset and by the side's function reset.
     - test_windows.test_write_to_unprogrammed_segment_dropped_counted_and_logged, test_reset.test_segments_invalid_from_random_start, test_reset.test_global_reset_in_mid_traffic_both_directions, test_cont_events.test_segments_invalid_after_global_reset_and_flr
   * - 7
     - NP grants counted over two pools. With far NP credit at zero, a granted read finds no NP entry, RX stalls and the writes behind it are stuck, in both directions a deadlock.
     - hang
     - A grant reserves both an NP entry and a local completion entry, and the unused one is released after classification.
     - test_reads.test_writes_drain_with_far_np_credit_zero, test_perf.test_writes_pass_reads_waiting_for_grants
   * - 8
     - A run-time segment size changes a BAR's size after enumeration.
     - data corruption
     - The segment shift is a per-window parameter, read-only in BAR0, with 1 MB and 64 GB in the default build.
     - test_config.test_bar_sizing_by_writing_all_ones, test_windows.test_first_and_last_byte_of_segments_0_and_255
   * - 9
     - Reads over 512 bytes or over the far MRRS answered with CA fail common OS settings and every legal 4 KB read.
     - functional failure
     - Reads up to 4 KB are split at min(far MRRS, 512)-aligned boundaries into linked pieces.
     - test_reads.test_unaligned_512_byte_and_4kb_reads, test_reads.test_far_mrrs_128_256_and_512, test_cont.test_link_down_in_split_read_partly_issued
   * - 10
     - An egress that decides on the last beat leaves one idle cycle per TLP, 6 cycles per 256-byte write.
     - target missed
     - Staged sources and a decision on the second-to-last beat with projected credit.
     - test_perf.test_posted_throughput_both_directions, test_perf.test_one_beat_tlps_leave_back_to_back, test_read_perf.test_read_throughput_far_latency_1_5_us, test_npt.test_read_tags_back_to_back
   * - 11
     - A 64-bit segment entry in one SRAM with no write mask loses its other half on a 1 DW write.
     - data corruption
     - One SRAM per DW of the entry.
     - test_windows.test_segment_entry_written_in_either_dw_order_or_as_one_write
   * - 12
     - In all-ones mode 128 outstanding 512-byte reads need 1,280 beats, past the 1,000-cycle containment bound.
     - target missed
     - A grant is given only while the cost of every accepted read's synthesized answer stays at or below 900 beats.
     - test_read_budget (the budget), test_cont.test_containment_bound_all_tags_and_budget

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 13
     - A 4 KB read split into eight pieces has three issued and the rest queued when the far link drops. The NP queue answers the queued entry and the tag tracker answers the issued pieces, so the host gets two completions for one tag. A far error or a timeout on an early piece does the same.
     - invariant broken
     - Once the first piece is issued only the tag tracker answers. The rest of the NP entry is removed without a response.
     - test_reads.test_far_ur_and_ca_answered_as_one_cpl, test_npt.test_far_ur_and_ca_on_one_piece, test_npt.test_completion_timeout_1us, test_cont.test_link_down_in_split_read_partly_issued
   * - 14
     - With far MPS 128 a 256-byte write leaves in two parts. It counted as delivered at its first header, so a later read of the same bytes could go between the parts and return half-old data.
     - stale data
     - A split write counts as delivered only when its second header starts.
     - test_reads.test_split_write_then_read_same_256_bytes, test_posted.test_mps128_far_side_splits_writes_both_directions
   * - 15
     - An FLR stops RX in mid-TLP while the controller, whose link stays up, still holds the remaining beats. After the reset the next beat is parsed as a header and user data is decoded as a TLP.
     - data corruption
     - On an FLR the rest of the interrupted TLP is discarded through tlast. Only a link down or hot reset clears the beat state.
     - test_cont_events.test_flr_in_mid_write_discards_rest_of_tlp, test_cont.test_hot_reset_and_flr_each_side_mid_traffic
   * - 16
     - A partner that panics with its link up returns no more credits. The posted queue fills, RX stops, and the live host cannot even reach its own registers.
     - hang
     - An egress stall longer than STALL_TIMEOUT is a containment event, handled like an FLR.
     - test_cont_events.test_egress_stall_contains_and_live_host_keeps_access
   * - 17
     - A completion that waits for the failed side's TX survives its reset and reaches the new host, which may have reused the tag. Dropping only the descriptor would lose the tag and its buffer slot.
     - stale data
     - Completions, local completions and messages queued toward the failed side are dropped and their tags freed. The completion of the write that set Initiate FLR goes first.
     - test_cont.test_link_down_with_completions_queued_toward_failed_side, test_cont_events.test_initiate_flr_completion_first, test_cont_flr_queue.test_flr_queue_fixed_queues
   * - 18
     - In CA mode, 128 fully arrived 512-byte reads need 1,280 beats when the other link drops. In all-ones mode at MPS 128 a 4 KB read costs 96 beats, not 80.
     - target missed
     - Every read whose completion has not started gets the synthesized response, and the grant cost is computed from the near side's MPS.
     - test_cont.test_containment_bound_all_tags_and_budget, test_cont_races.test_answer_kind_for_queued_not_started
