// Far credit of every grant against reference consumed counters, bound into tnb_egr_credit.
module tnb_egr_credit_props
  import tnb_pkg::*;
#(
    parameter  int        SOURCES               = 3,
    parameter  fc_class_e SOURCE_CLASS[SOURCES] = '{default: FC_P},
    parameter  int        REFUNDS               = 3,
    localparam int        CLASSES               = FC_CLASSES,
    localparam int        SOURCE_W              = $clog2(SOURCES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CLASSES-1:0][FC_HDR_W-1:0] i_hdr_limit,
    input logic [CLASSES-1:0][FC_DATA_W-1:0] i_data_limit,
    input logic [CLASSES-1:0] i_hdr_infinite,
    input logic [CLASSES-1:0] i_data_infinite,
    input logic [SOURCES-1:0][LENGTH_W-1:0] i_need_dw,
    input logic [SOURCES-1:0][LENGTH_W-1:0] i_need_dw_granted,
    input logic [SOURCES-1:0] i_grant,
    input logic [SOURCES-1:0] i_advance,
    input logic [REFUNDS-1:0] i_refund_valid,
    input logic [REFUNDS-1:0][SOURCE_W-1:0] i_refund_source,
    input logic [REFUNDS-1:0][LENGTH_W-1:0] i_refund_dw,
    input logic [SOURCES-1:0] i_ok,
    input logic [CLASSES-1:0][FC_HDR_W-1:0] i_hdr_consumed,  // the gate's own counters
    input logic [CLASSES-1:0][FC_DATA_W-1:0] i_data_consumed,
    input logic [CLASSES-1:0][FC_HDR_W-1:0] i_hdr_avail,  // limit less consumed, as registered
    input logic [CLASSES-1:0][FC_DATA_W-1:0] i_data_avail,
    input logic [SOURCES-1:0][FC_DATA_W-1:0] i_data_left,  // avail less the head
    input logic [SOURCES-1:0][FC_DATA_W-1:0] i_data_sum,  // consumed plus the head
    input logic [SOURCES-1:0] i_has_data,
    input logic [CLASSES-1:0][LENGTH_W-1:0] i_refund_pair,  // the gate's refund stages
    input logic [CLASSES-1:0][LENGTH_W-1:0] i_refund_third,
    input logic [CLASSES-1:0] i_refund_round,
    input logic [CLASSES-1:0][1:0] i_refund_count,
    input logic i_refund_staged,
    input logic [CLASSES-1:0][1:0] i_hdr_refund,  // applied this cycle
    input logic [CLASSES-1:0][LENGTH_W-1:0] i_data_refund,
    input logic i_refund_due,
    input logic i_refund_hold  // the gate's flag of a refund applied this cycle or the last
);

  localparam logic [FC_HDR_W-1:0] HDR_HALF = FC_HDR_W'(1) << (FC_HDR_W - 1);
  localparam logic [FC_DATA_W-1:0] DATA_HALF = FC_DATA_W'(1) << (FC_DATA_W - 1);

  // HEAD OF EACH SOURCE
  // A source names the payload of its next head a cycle ahead, for both a kept and a replaced head
  logic [SOURCES-1:0][LENGTH_W-1:0] head_dw_r;
  logic                             out_of_reset_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      head_dw_r[s] <= i_advance[s] ? i_need_dw_granted[s] : i_need_dw[s];
    end
    if (!i_rst_n) begin
      out_of_reset_r <= 1'b0;
    end else begin
      out_of_reset_r <= 1'b1;
    end
  end

  // GRANTED TLP
  logic                      granted;
  fc_class_e                 granted_class;
  logic      [ LENGTH_W-1:0] granted_dw;
  logic      [FC_DATA_W-1:0] granted_credits;
  logic                      data_granted_r;  // last cycle's grant carried payload

  always_comb begin
    granted       = 1'b0;
    granted_class = FC_P;
    granted_dw    = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (i_grant[s]) begin
        granted       = 1'b1;
        granted_class = SOURCE_CLASS[s];
        granted_dw    = head_dw_r[s];
      end
    end
    granted_credits = FC_DATA_W'((32'(granted_dw) + 32'd3) / 32'd4);
  end

  // REFUNDED TLPS
  // A TLP dropped before TX took its header returns one header credit and the data credits of its
  // payload to its class. The return is applied in the second cycle after the refund is reported,
  // so the consumed counters no longer hold it from the third.
  logic [CLASSES-1:0][FC_HDR_W-1:0] hdr_returned;
  logic [CLASSES-1:0][FC_DATA_W-1:0] data_returned;
  logic [CLASSES-1:0][FC_HDR_W-1:0] hdr_returned_r;  // reported last cycle
  logic [CLASSES-1:0][FC_DATA_W-1:0] data_returned_r;
  logic [CLASSES-1:0][FC_HDR_W-1:0] hdr_applied_r;  // applied this cycle
  logic [CLASSES-1:0][FC_DATA_W-1:0] data_applied_r;
  logic refunded;
  logic refunded_r;
  logic applied_r;
  logic applied_d_r;  // applied last cycle
  logic [CLASSES-1:0] data_applied_seen_r;  // data given back since reset

  fc_class_e returned_class[REFUNDS];
  logic [FC_DATA_W-1:0] returned_credits[REFUNDS];
  logic sources_known;

  always_comb begin
    sources_known = 1'b1;
    for (int r = 0; r < REFUNDS; r++) begin
      returned_class[r] = FC_P;
      for (int s = 0; s < SOURCES; s++) begin
        if (32'(i_refund_source[r]) == s) begin
          returned_class[r] = SOURCE_CLASS[s];
        end
      end
      if (i_refund_valid[r] && (32'(i_refund_source[r]) >= SOURCES)) begin
        sources_known = 1'b0;
      end
      returned_credits[r] = FC_DATA_W'(((LENGTH_W + 2)'(i_refund_dw[r]) + (LENGTH_W + 2)'(3)) / 4);
    end
    hdr_returned  = '0;
    data_returned = '0;
    for (int c = 0; c < CLASSES; c++) begin
      for (int r = 0; r < REFUNDS; r++) begin
        if (i_refund_valid[r] && (returned_class[r] == fc_class_e'(c))) begin
          hdr_returned[c]  = hdr_returned[c] + 1'b1;
          data_returned[c] = data_returned[c] + returned_credits[r];
        end
      end
    end
  end

  assign refunded = (i_refund_valid != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refunded_r          <= 1'b0;
      applied_r           <= 1'b0;
      applied_d_r         <= 1'b0;
      hdr_returned_r      <= '0;
      data_returned_r     <= '0;
      hdr_applied_r       <= '0;
      data_applied_r      <= '0;
      data_applied_seen_r <= '0;
    end else begin
      refunded_r      <= refunded;
      applied_r       <= refunded_r;
      applied_d_r     <= applied_r;
      hdr_returned_r  <= hdr_returned;
      data_returned_r <= data_returned;
      hdr_applied_r   <= hdr_returned_r;
      data_applied_r  <= data_returned_r;
      for (int c = 0; c < CLASSES; c++) begin
        if (data_applied_r[c] != '0) begin
          data_applied_seen_r[c] <= 1'b1;
        end
      end
    end
  end

  // REFERENCE CONSUMED COUNTERS
  logic [CLASSES-1:0][ FC_HDR_W-1:0] hdr_used_r;
  logic [CLASSES-1:0][FC_DATA_W-1:0] data_used_r;
  logic [CLASSES-1:0][ FC_HDR_W-1:0] hdr_limit_r;
  logic [CLASSES-1:0][FC_DATA_W-1:0] data_limit_r;
  logic [CLASSES-1:0]                hdr_infinite_r;
  logic [CLASSES-1:0]                data_infinite_r;

  always_ff @(posedge i_clk) begin
    hdr_limit_r     <= i_hdr_limit;
    data_limit_r    <= i_data_limit;
    hdr_infinite_r  <= i_hdr_infinite;
    data_infinite_r <= i_data_infinite;
    if (!i_rst_n) begin
      data_granted_r <= 1'b0;
    end else begin
      data_granted_r <= granted && (granted_dw != '0);
    end
    if (!i_rst_n) begin
      hdr_used_r  <= '0;
      data_used_r <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (granted && (granted_class == fc_class_e'(c))) begin
          hdr_used_r[c]  <= hdr_used_r[c] + 1'b1;
          data_used_r[c] <= data_used_r[c] + granted_credits;
        end else begin
          hdr_used_r[c]  <= hdr_used_r[c] - hdr_applied_r[c];
          data_used_r[c] <= data_used_r[c] - data_applied_r[c];
        end
      end
    end
  end

  // ENVIRONMENT RULES
  // The far side never advertises more than half the counter range beyond what was consumed, a
  // limit never falls back (its margin over the consumed count shrinks only by a grant), and the
  // infinite flags keep their value out of reset.
  logic limits_legal;
  logic limits_grow;
  logic infinite_stable;
  logic grant_legal;

  always_comb begin
    limits_legal = 1'b1;
    limits_grow  = 1'b1;
    for (int c = 0; c < CLASSES; c++) begin
      if ((!i_hdr_infinite[c] && FC_HDR_W'(i_hdr_limit[c] - hdr_used_r[c]) > HDR_HALF) ||
          (!i_data_infinite[c] && FC_DATA_W'(i_data_limit[c] - data_used_r[c]) > DATA_HALF)) begin
        limits_legal = 1'b0;
      end
      if ((!i_hdr_infinite[c] && FC_HDR_W'(i_hdr_limit[c] - hdr_used_r[c]) <
           FC_HDR_W'(hdr_limit_r[c] - hdr_used_r[c])) ||
          (!i_data_infinite[c] && FC_DATA_W'(i_data_limit[c] - data_used_r[c]) <
           FC_DATA_W'(data_limit_r[c] - data_used_r[c]))) begin
        limits_grow = 1'b0;
      end
    end
  end

  assign infinite_stable = !out_of_reset_r ||
      ((i_hdr_infinite == hdr_infinite_r) && (i_data_infinite == data_infinite_r));
  assign grant_legal = ((i_grant & (i_grant - 1'b1)) == '0) && ((i_grant & ~i_ok) == '0) &&
      ((i_grant & ~i_advance) == '0) && !(granted && data_granted_r);

  // RULES
  // Every grant fits the live limit, which is what a TLP sees when it starts later on TX. The
  // gate's consumed counters follow the reference, which also carries the induction.
  logic hdr_fits;
  logic data_fits;
  logic consumed_match;

  assign consumed_match = (i_hdr_consumed == hdr_used_r) && (i_data_consumed == data_used_r);

  // A source shown ok has credit for its head, unless data was charged last cycle, when the
  // arbiter takes no grant. No source is shown ok while a refund is applied or in the cycle after.
  logic ok_sound;
  logic refund_quiet;

  assign refund_quiet = !(applied_r || applied_d_r) || (i_ok == '0);

  // A refund names only real sources. It may come in any cycle, the one after a grant included.
  logic refund_legal;

  assign refund_legal = sources_known;

  always_comb begin
    ok_sound = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      if (i_ok[s] && !i_hdr_infinite[SOURCE_CLASS[s]] && (FC_HDR_W'(
              i_hdr_limit[SOURCE_CLASS[s]] - (hdr_used_r[SOURCE_CLASS[s]] + 1'b1)) > HDR_HALF)) begin
        ok_sound = 1'b0;
      end
      if (i_ok[s] && !data_granted_r && (head_dw_r[s] != '0) &&
          !i_data_infinite[SOURCE_CLASS[s]] && (FC_DATA_W'(
              i_data_limit[SOURCE_CLASS[s]] - (data_used_r[SOURCE_CLASS[s]] +
              FC_DATA_W'((32'(head_dw_r[s]) + 32'd3) / 32'd4))) > DATA_HALF)) begin
        ok_sound = 1'b0;
      end
    end
  end

  assign hdr_fits = !granted || i_hdr_infinite[granted_class] ||
      (FC_HDR_W'(i_hdr_limit[granted_class] - (hdr_used_r[granted_class] + 1'b1)) <= HDR_HALF);
  assign data_fits = !granted || (granted_dw == '0) || i_data_infinite[granted_class] ||
      (FC_DATA_W'(i_data_limit[granted_class] - (data_used_r[granted_class] + granted_credits))
       <= DATA_HALF);

  // GATE STATE
  // The registered margins stand on a limit seen earlier, which is never ahead of the live one, and
  // the per-source sums hold the head of the source unless data was charged or a refund applied
  // last cycle. The refund stages hold the refunds of the last two cycles. These carry the
  // induction only.
  logic                              gate_state_legal;
  logic [CLASSES-1:0][FC_DATA_W-1:0] data_avail_r;

  always_ff @(posedge i_clk) begin
    data_avail_r <= i_data_avail;
  end

  always_comb begin
    gate_state_legal = 1'b1;
    for (int c = 0; c < CLASSES; c++) begin
      if (!i_hdr_infinite[c] &&
          ((FC_HDR_W'(i_hdr_limit[c] - (i_hdr_avail[c] + hdr_used_r[c])) > HDR_HALF) ||
           (i_hdr_avail[c] > HDR_HALF))) begin
        gate_state_legal = 1'b0;
      end
      if (!i_data_infinite[c] &&
          ((FC_DATA_W'(i_data_limit[c] - (i_data_avail[c] + data_used_r[c])) > DATA_HALF) ||
           (i_data_avail[c] > DATA_HALF))) begin
        gate_state_legal = 1'b0;
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      if ((FC_HDR_W'(i_refund_count[c]) != hdr_returned_r[c]) ||
          (FC_DATA_W'(i_refund_pair[c]) + FC_DATA_W'(i_refund_third[c]) +
           FC_DATA_W'(i_refund_round[c]) != data_returned_r[c]) ||
          (FC_HDR_W'(i_hdr_refund[c]) != hdr_applied_r[c]) ||
          (FC_DATA_W'(i_data_refund[c]) != data_applied_r[c])) begin
        gate_state_legal = 1'b0;
      end
    end
    if ((i_refund_staged != refunded_r) || (i_refund_due != applied_r)) begin
      gate_state_legal = 1'b0;
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (out_of_reset_r && (i_has_data[s] != (head_dw_r[s] != '0))) begin
        gate_state_legal = 1'b0;
      end
      if (out_of_reset_r && !data_granted_r && i_has_data[s] &&
          !i_data_infinite[SOURCE_CLASS[s]] &&
          ((!applied_d_r && (i_data_sum[s] != data_used_r[SOURCE_CLASS[s]] +
            FC_DATA_W'((32'(head_dw_r[s]) + 32'd3) / 32'd4))) ||
           (i_data_left[s] != data_avail_r[SOURCE_CLASS[s]] -
            FC_DATA_W'((32'(head_dw_r[s]) + 32'd3) / 32'd4)))) begin
        gate_state_legal = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Proofs start in reset
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  always_comb begin
    if (first_cycle_r) begin
      u_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      u_limits_legal : assume (limits_legal);
      u_infinite_stable : assume (infinite_stable);
      u_grant_legal : assume (grant_legal);
      u_refund_legal : assume (refund_legal);
    end
    if (i_rst_n && out_of_reset_r) begin
      u_limits_grow : assume (limits_grow);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_consumed_match : assert (consumed_match);
      p_ok_sound : assert (ok_sound);
      p_refund_quiet : assert (refund_quiet);
      p_refund_hold : assert (i_refund_hold == (applied_r || applied_d_r));
      p_gate_state_legal : assert (gate_state_legal);
      p_hdr_fits : assert (hdr_fits);
      p_data_fits : assert (data_fits);
      c_data_grant :
      cover (granted && (granted_dw > LENGTH_W'(4)) && !i_data_infinite[granted_class]);
      c_grant_after_refund :
      cover (granted && (granted_dw != '0) && data_applied_seen_r[granted_class] &&
             !i_data_infinite[granted_class]);
    end
  end
`else
  // Testbenches may set a limit below one already advertised or change an infinite flag, so the
  // credit rules are checked only once CLEAN_CYCLES cycles without a grant have passed since the
  // limits last broke the rules. The gate reloads its margins from the live limits in every cycle
  // without a grant, and keeps the old margin through a run of header grants.
  localparam int CLEAN_CYCLES = 3;
  localparam int CLEAN_W = $clog2(CLEAN_CYCLES + 1);

  logic               limits_kept;
  logic [CLEAN_W-1:0] clean_run_r;

  assign limits_kept = limits_legal && infinite_stable && (!out_of_reset_r || limits_grow) &&
      (clean_run_r == CLEAN_W'(CLEAN_CYCLES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !limits_legal || !infinite_stable || (out_of_reset_r && !limits_grow)) begin
      clean_run_r <= '0;
    end else if (!granted && (clean_run_r != CLEAN_W'(CLEAN_CYCLES))) begin
      clean_run_r <= clean_run_r + 1'b1;
    end
  end

  a_credit_grant_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_legal);

  a_credit_consumed_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) consumed_match);

  a_credit_hdr_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limits_kept |-> hdr_fits);

  a_credit_data_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limits_kept |-> data_fits);

  a_credit_ok_sound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limits_kept |-> ok_sound);

  a_credit_refund_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refund_quiet);

  a_credit_refund_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refund_legal);

  a_credit_gate_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limits_kept |-> gate_state_legal);
`endif

endmodule

bind tnb_egr_credit tnb_egr_credit_props #(
    .SOURCES     (SOURCES),
    .SOURCE_CLASS(SOURCE_CLASS),
    .REFUNDS     (REFUNDS)
) u_egr_credit_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_hdr_limit      (i_hdr_limit),
    .i_data_limit     (i_data_limit),
    .i_hdr_infinite   (i_hdr_infinite),
    .i_data_infinite  (i_data_infinite),
    .i_need_dw        (i_need_dw),
    .i_need_dw_granted(i_need_dw_granted),
    .i_grant          (i_grant),
    .i_advance        (i_advance),
    .i_refund_valid   (i_refund_valid),
    .i_refund_source  (i_refund_source),
    .i_refund_dw      (i_refund_dw),
    .i_ok             (o_ok),
    .i_hdr_consumed   (hdr_cons_r),
    .i_data_consumed  (data_cons_r),
    .i_hdr_avail      (hdr_avail_r),
    .i_data_avail     (data_avail_r),
    .i_data_left      (data_left_r),
    .i_data_sum       (data_sum_r),
    .i_has_data       (has_data_r),
    .i_refund_pair    (refund_pair_r),
    .i_refund_third   (refund_third_r),
    .i_refund_round   (refund_round_r),
    .i_refund_count   (refund_count_r),
    .i_refund_staged  (refund_staged_r),
    .i_hdr_refund     (hdr_refund_r),
    .i_data_refund    (data_refund_r),
    .i_refund_due     (refund_due_r),
    .i_refund_hold    (refund_hold_r)
);
