// Non-posted grant of one RX stream, reserving queue entries and, in all-ones mode, answer beats.
module tnb_rx_grant
  import tnb_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_func_reset,          // own side in function reset
    input  logic              i_link_reset,          // own link down or in hot reset
    input  logic              i_fail,                // own side failed in an event
    input  logic              i_fail_stall,          // that event is an egress stall
    input  logic [       2:0] i_held,                // requests held through it, still granted
    input  logic              i_s0_granted,          // S0 holds a TLP sent on a grant
    input  logic              i_s1_granted,          // S1 holds one that came from S0
    input  logic [       2:0] i_mps,                 // own side's MPS code
    input  logic              i_all_ones,            // own side's CONT_CTRL.ALL_ONES
    input  logic              i_classified,          // a non-posted TLP leaves S4
    input  logic              i_forwarded,           // pushed into the NP queue
    input  logic              i_malformed,           // dropped without a completion
    input  logic [COST_W-1:0] i_cost,                // answer beats of a forwarded read
    input  logic              i_np_release,          // ord popped an NP entry
    input  logic              i_loc_release,         // the egress popped a local completion
    input  logic              i_cost_release_valid,  // the tag tracker let go of a read
    input  logic [COST_W-1:0] i_cost_release,
    output logic              o_np_grant
);

  localparam int NP_FREE_W = $clog2(NP_DEPTH + 1);
  localparam int TOTAL_W = 14;  // 128 open and 32 queued reads of 96 beats
  localparam int AHEAD = 2;  // grants given since the budget was sampled
  localparam int WORST_SMALL = 96;  // 4 KB read at MPS 128
  localparam int WORST_LARGE = 80;  // 4 KB read at MPS 256
  localparam int TOTAL_MAX = (TAGS + NP_DEPTH) * WORST_SMALL;

  // Largest committed cost that leaves room for a number of grants
  function automatic logic [TOTAL_W-1:0] room_for(input logic small_size, input int grants);
    return TOTAL_W'(COST_LIMIT - grants * (small_size ? WORST_SMALL : WORST_LARGE));
  endfunction

  // FREE ENTRIES
  logic [  GRANT_W-1:0] unclassified_r;
  logic [  GRANT_W-1:0] unclassified_nxt;
  logic [NP_FREE_W-1:0] np_free_r;
  logic [NP_FREE_W-1:0] np_free_nxt;
  logic [  GRANT_W-1:0] loc_free_r;
  logic [  GRANT_W-1:0] loc_free_nxt;
  logic                 grant_r;
  logic                 give;
  logic                 budget_ok;
  logic                 np_return;
  logic                 loc_return;

  // A classified TLP gives back the entry it turned out not to need, and both if it
  // was malformed
  assign np_return = i_classified && !i_forwarded;
  assign loc_return = i_classified && (i_forwarded || i_malformed);

  assign give = !i_func_reset && (np_free_r != '0) && (loc_free_r != '0) &&
      (!i_all_ones || budget_ok);

  // TAKE-BACK
  // A function reset discards every TLP in the pipeline and hides a pulse at the port, and
  // their grants hand back both entries. The controller's unused grants are taken back too,
  // except in a reset that only an egress stall started, which the controller is not told of.
  // A link reset or another event of the side during that reset takes them back after all.
  // The requests held through the reset of an Initiate FLR keep their grants, and ord and cfg
  // keep returning the entries they drop, so the counts themselves are not reset.
  logic               keep;  // this reset cycle keeps the unused grants
  logic               keep_r;
  logic [GRANT_W-1:0] received_r;  // grants of TLPs in S2 to S4, held or replayed
  logic [GRANT_W-1:0] received_nxt;
  logic [GRANT_W-1:0] spent;  // grants of every TLP inside rx
  logic [GRANT_W-1:0] taken_back;

  assign keep  = i_func_reset && !i_link_reset && (i_fail_stall || (keep_r && !i_fail));

  assign spent = received_r + GRANT_W'(i_s0_granted) + GRANT_W'(i_s1_granted);

  always_comb begin
    if (!i_func_reset) begin
      taken_back = '0;
    end else if (keep) begin
      taken_back = spent + GRANT_W'(grant_r) - GRANT_W'(i_held);
    end else begin
      taken_back = unclassified_r - GRANT_W'(i_held);
    end
  end

  assign received_nxt = i_func_reset ? GRANT_W'(i_held) :
      received_r + GRANT_W'(i_s1_granted) - GRANT_W'(i_classified);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_r     <= 1'b0;
      received_r <= '0;
    end else begin
      keep_r     <= keep;
      received_r <= received_nxt;
    end
  end

  assign np_free_nxt = np_free_r - NP_FREE_W'(give) + NP_FREE_W'(i_np_release) +
      NP_FREE_W'(np_return) + NP_FREE_W'(taken_back);
  assign loc_free_nxt = loc_free_r - GRANT_W'(give) + GRANT_W'(i_loc_release) +
      GRANT_W'(loc_return) + taken_back;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np_free_r  <= NP_FREE_W'(NP_DEPTH);
      loc_free_r <= GRANT_W'(LOCAL_CPL_DEPTH);
      grant_r    <= 1'b0;
    end else begin
      np_free_r  <= np_free_nxt;
      loc_free_r <= loc_free_nxt;
      grant_r    <= give;
    end
  end

  assign o_np_grant = grant_r && i_rst_n && !i_func_reset;

  // ANSWER COST
  // The total holds the cost of every read forwarded and not yet let go, and a grant whose
  // TLP is not classified yet counts as a 4 KB read at the current MPS. A classification
  // moves both in the same cycle, so their sum never dips below what is owed.
  logic               small_mps;
  logic [TOTAL_W-1:0] total_r;
  logic [TOTAL_W-1:0] total_nxt;

  assign small_mps = (mps_bytes(i_mps) == 9'd128);

  assign total_nxt = total_r + ((i_classified && i_forwarded) ? TOTAL_W'(i_cost) : '0) -
      (i_cost_release_valid ? TOTAL_W'(i_cost_release) : '0);

  // Reads of this side never hand their cost back after a function reset, so the total
  // starts again from zero. The grants kept through a stall reset stay in the unclassified
  // count and with it in the budget.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_func_reset) begin
      total_r <= '0;
    end else begin
      total_r <= total_nxt;
    end
  end

  // One add serves every case and the reset gates its sum. With an add per case, synthesis
  // folded the reset into a select on the count's own bits, which stays X in a gate-level
  // simulation started from X.
  logic [GRANT_W-1:0] count_base;
  logic [GRANT_W-1:0] count_step;

  assign count_base = (i_func_reset && !keep) ? GRANT_W'(i_held) : unclassified_r;

  always_comb begin
    if (keep) begin
      count_step = '0 - taken_back;
    end else if (i_func_reset) begin
      count_step = '0;
    end else begin
      count_step = GRANT_W'(give) - GRANT_W'(i_classified);
    end
  end

  assign unclassified_nxt = count_base + count_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unclassified_r <= '0;
    end else begin
      unclassified_r <= unclassified_nxt;
    end
  end

  // BUDGET
  // The committed cost (total plus unclassified grants at 80 or 96 beats, a shift and a
  // three-input add) and its compares against the limit take a stage each. The compares
  // are made for one to three more grants, and the grants given since the sample pick one,
  // so the cap is exact without an add in the grant cycle. Grants wait while an MPS change
  // is inside the stages, because the sample and the reads classified since then may
  // still carry the old size.
  logic [TOTAL_W-1:0] committed_r;
  logic [TOTAL_W-1:0] committed_nxt;
  logic [    AHEAD:0] fits_r;  // bit k: k + 1 more grants fit
  logic [    AHEAD:0] fits_nxt;
  logic [  AHEAD-1:0] given_r;  // grants of the last cycles, newest in bit 0
  logic               small_sum_r;  // MPS of each stage
  logic               small_fits_r;
  logic               settled;
  logic [        1:0] ahead;  // grants given since the sample

  assign committed_nxt = total_r + TOTAL_W'({unclassified_r, 6'b0}) +
      (small_mps ? TOTAL_W'({unclassified_r, 5'b0}) : TOTAL_W'({unclassified_r, 4'b0}));

  always_comb begin
    for (int k = 0; k <= AHEAD; k++) begin
      fits_nxt[k] = (committed_r <= room_for(small_sum_r, k + 1));
    end
  end

  // The committed cost runs on through a function reset, so that it already holds the kept
  // grants when the compares restart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= '0;
    end else begin
      committed_r <= committed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_func_reset) begin
      fits_r       <= '0;
      given_r      <= '0;
      small_sum_r  <= 1'b0;
      small_fits_r <= 1'b0;
    end else begin
      fits_r       <= fits_nxt;
      given_r      <= {given_r[AHEAD-2:0], give};
      small_sum_r  <= small_mps;
      small_fits_r <= small_sum_r;
    end
  end

  assign settled = (small_mps == small_sum_r) && (small_sum_r == small_fits_r);
  assign ahead = 2'(given_r[0]) + 2'(given_r[1]);
  assign budget_ok = fits_r[ahead] && settled;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TOTAL_W-1:0] sva_reads_r;  // reads added to the total and not yet let go
  logic [TOTAL_W-1:0] sva_worst;
  logic [TOTAL_W-1:0] sva_committed;

  assign sva_worst = TOTAL_W'(small_mps ? WORST_SMALL : WORST_LARGE);
  assign sva_committed = total_r + TOTAL_W'(unclassified_r) * sva_worst;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_func_reset) begin
      sva_reads_r <= '0;
    end else begin
      sva_reads_r <= sva_reads_r + TOTAL_W'(i_classified && i_forwarded) -
          TOTAL_W'(i_cost_release_valid);
    end
  end

  a_grant_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_np_grant);

  a_grant_quiet_in_func_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_func_reset |-> !o_np_grant && !give);

  a_nothing_classified_in_func_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_func_reset |-> !i_classified);

  a_func_reset_clears_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_func_reset |=> total_r == '0 && !grant_r);

  // Held requests are counted among the unclassified grants they used
  a_held_were_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_func_reset |-> GRANT_W'(i_held) <= unclassified_r);

  // Every free or reserved entry is counted once, so the take-back cannot overflow
  a_take_back_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(np_free_r) + 32'(unclassified_r) <= NP_DEPTH &&
      32'(loc_free_r) + 32'(unclassified_r) <= LOCAL_CPL_DEPTH);

  // Every TLP inside rx and the pulse on its way were granted and are not classified
  a_spent_was_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(spent) + 32'(grant_r) <= 32'(unclassified_r));

  a_np_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) np_free_r <= NP_FREE_W'(NP_DEPTH));

  a_loc_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_free_r <= GRANT_W'(LOCAL_CPL_DEPTH));

  a_forwarded_is_well_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_classified |-> !(i_forwarded && i_malformed));

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_func_reset,
        i_classified,
        i_np_release,
        i_loc_release,
        i_cost_release_valid,
        i_all_ones,
        o_np_grant
      }
  ));

  a_cost_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_classified && i_forwarded ? i_cost : '0
  ) && !$isunknown(
      i_cost_release_valid ? i_cost_release : '0
  ));

  a_forwarded_cost_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_classified && i_forwarded |-> i_cost >= COST_W'(2) && i_cost <= COST_W'(sva_worst));

  a_classified_was_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_classified |-> unclassified_r != '0);

  a_unclassified_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unclassified_r <= GRANT_W'(LOCAL_CPL_DEPTH));

  // No release without an add, and the total never goes below zero
  a_release_after_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cost_release_valid && !i_func_reset |-> sva_reads_r != '0);

  a_total_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cost_release_valid && !i_func_reset |-> TOTAL_W'(i_cost_release) <= total_r);

  a_total_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_r <= TOTAL_W'(TOTAL_MAX));

  // Every read costs 2 to 96 beats, so the total is zero exactly when no read is held
  a_total_matches_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      total_r >= 2 * sva_reads_r && total_r <= TOTAL_W'(WORST_SMALL) * sva_reads_r);

  a_total_zero_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_reads_r == '0 |-> total_r == '0);

  a_cap_in_all_ones :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      give && i_all_ones |-> sva_committed + sva_worst <= TOTAL_W'(COST_LIMIT));

  // Take-back rule
  a_fail_stall_is_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fail_stall |-> i_fail && i_func_reset);

  a_keep_holds_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep |-> i_held == '0);

  a_link_reset_forgets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_reset |=> unclassified_r == '0 && received_r == '0);

  a_other_event_forgets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fail && !i_fail_stall |=> unclassified_r == GRANT_W'($past(
      i_held
  )));

  // The grants the controller holds unused outlast the stall reset, and only those
  a_stall_keeps_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fail_stall && !i_link_reset |=> unclassified_r == $past(
      unclassified_r - spent - GRANT_W'(grant_r)
  ) && received_r == '0);

  a_stall_reset_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep && $past(
      keep
  ) |-> taken_back == '0);
`endif

endmodule
