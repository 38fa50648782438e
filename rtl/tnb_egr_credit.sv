// Far-side credit gate of the egress, with every check registered a cycle before the arbiter uses it.
module tnb_egr_credit
  import tnb_pkg::*;
#(
    parameter  int        SOURCES               = 3,
    parameter  fc_class_e SOURCE_CLASS[SOURCES] = '{default: FC_P},
    parameter  int        REFUNDS               = 3,
    localparam int        CLASSES               = FC_CLASSES,
    localparam int        SOURCE_W              = $clog2(SOURCES),
    localparam int        REFUND_W              = LENGTH_W,
    localparam int        HDR_REFUND_W          = 2,
    localparam int        REFUND_SLOTS          = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CLASSES-1:0][FC_HDR_W-1:0] i_hdr_limit,
    input logic [CLASSES-1:0][FC_DATA_W-1:0] i_data_limit,
    input logic [CLASSES-1:0] i_hdr_infinite,
    input logic [CLASSES-1:0] i_data_infinite,
    // payload DWs of each source's next head, if its head is kept and if it is granted
    input logic [SOURCES-1:0][LENGTH_W-1:0] i_need_dw,
    input logic [SOURCES-1:0][LENGTH_W-1:0] i_need_dw_granted,
    input logic [SOURCES-1:0] i_grant,
    input logic [SOURCES-1:0] i_advance,  // head replaced, granted or discarded by its source
    // granted TLPs dropped before TX took their header
    input logic [REFUNDS-1:0] i_refund_valid,
    input logic [REFUNDS-1:0][SOURCE_W-1:0] i_refund_source,
    input logic [REFUNDS-1:0][LENGTH_W-1:0] i_refund_dw,
    output logic [SOURCES-1:0] o_ok
);

  // CHECK AND ADDER HELPERS
  function automatic logic hdr_fits(input logic [FC_HDR_W-1:0] margin);
    return !margin[FC_HDR_W-1] || (margin[FC_HDR_W-2:0] == '0);
  endfunction

  function automatic logic data_fits(input logic [FC_DATA_W-1:0] margin);
    return !margin[FC_DATA_W-1] || (margin[FC_DATA_W-2:0] == '0);
  endfunction

  // The round-up of ceil(dw / 4) rides on the carry input, so each of these is a single adder
  function automatic logic [FC_DATA_W-1:0] minus_credits(input logic [FC_DATA_W-1:0] value,
                                                         input logic [LENGTH_W-1:0] dw);
    logic [FC_DATA_W-1:0] sum;
    logic                 unused_carry_bit;
    {sum, unused_carry_bit} = {value, 1'b1} + {~FC_DATA_W'(dw[LENGTH_W-1:2]), ~|dw[1:0]};
    return sum;
  endfunction

  function automatic logic [FC_DATA_W-1:0] plus_credits(input logic [FC_DATA_W-1:0] value,
                                                        input logic [LENGTH_W-1:0] dw);
    logic [FC_DATA_W-1:0] sum;
    logic                 unused_carry_bit;
    {sum, unused_carry_bit} = {value, 1'b1} + {FC_DATA_W'(dw[LENGTH_W-1:2]), |dw[1:0]};
    return sum;
  endfunction

  function automatic logic [REFUND_W-1:0] add_carry(
      input logic [REFUND_W-1:0] left, input logic [REFUND_W-1:0] right, input logic carry);
    logic [REFUND_W-1:0] sum;
    logic                unused_carry_bit;
    {sum, unused_carry_bit} = {left, 1'b1} + {right, carry};
    return sum;
  endfunction

  // STATE
  logic [CLASSES-1:0][    FC_HDR_W-1:0] hdr_cons_r;
  logic [CLASSES-1:0][    FC_HDR_W-1:0] hdr_cons_nxt;
  logic [CLASSES-1:0][    FC_HDR_W-1:0] hdr_avail_r;  // limit minus consumed
  logic [CLASSES-1:0][    FC_HDR_W-1:0] hdr_avail_nxt;
  logic [CLASSES-1:0]                   hdr_ok_r;
  logic [CLASSES-1:0]                   hdr_ok_nxt;
  logic [CLASSES-1:0][   FC_DATA_W-1:0] data_cons_r;
  logic [CLASSES-1:0][   FC_DATA_W-1:0] data_cons_nxt;
  logic [CLASSES-1:0][   FC_DATA_W-1:0] data_avail_r;
  logic [CLASSES-1:0][   FC_DATA_W-1:0] data_avail_nxt;
  logic [SOURCES-1:0][   FC_DATA_W-1:0] data_left_r;  // avail less the staged TLP
  logic [SOURCES-1:0][   FC_DATA_W-1:0] data_left_nxt;
  logic [SOURCES-1:0][   FC_DATA_W-1:0] data_sum_r;  // consumed plus the staged TLP
  logic [SOURCES-1:0][   FC_DATA_W-1:0] data_sum_nxt;
  logic [SOURCES-1:0]                   data_ok_r;
  logic [SOURCES-1:0]                   data_ok_nxt;
  logic [SOURCES-1:0]                   has_data_r;
  logic [SOURCES-1:0]                   has_data_nxt;
  logic [SOURCES-1:0][   FC_DATA_W-1:0] kept_left;
  logic [SOURCES-1:0][   FC_DATA_W-1:0] kept_sum;
  logic [SOURCES-1:0]                   kept_ok;
  logic [SOURCES-1:0][   FC_DATA_W-1:0] granted_left;
  logic [SOURCES-1:0][   FC_DATA_W-1:0] granted_sum;
  logic [SOURCES-1:0]                   granted_ok;
  logic [CLASSES-1:0]                   hdr_charge;
  logic [CLASSES-1:0]                   data_charge;
  logic [CLASSES-1:0][   FC_DATA_W-1:0] data_cons_granted;
  logic [CLASSES-1:0][   FC_DATA_W-1:0] data_avail_granted;
  logic [CLASSES-1:0][    REFUND_W-1:0] refund_pair_r;  // first two refunds, first rounded up
  logic [CLASSES-1:0][    REFUND_W-1:0] refund_pair_nxt;
  logic [CLASSES-1:0][    REFUND_W-1:0] refund_third_r;  // third refund, rounded up
  logic [CLASSES-1:0][    REFUND_W-1:0] refund_third_nxt;
  logic [CLASSES-1:0]                   refund_round_r;  // round-up of the second refund
  logic [CLASSES-1:0]                   refund_round_nxt;
  logic [CLASSES-1:0][HDR_REFUND_W-1:0] refund_count_r;
  logic [CLASSES-1:0][HDR_REFUND_W-1:0] refund_count_nxt;
  logic                                 refund_staged_r;
  logic [CLASSES-1:0][HDR_REFUND_W-1:0] hdr_refund_r;
  logic [CLASSES-1:0][    REFUND_W-1:0] data_refund_r;
  logic [CLASSES-1:0][    REFUND_W-1:0] data_refund_nxt;
  logic                                 refund_due_r;  // refund applied this cycle
  logic                                 refund_hold_r;  // refund applied this cycle or the last

  // REFUNDS
  // The refunds of a class are summed over two stages and applied two cycles after they arrive.
  // No grant is taken in the cycle they are applied or the next, so a refund never meets a charge
  // and no charge uses per-source sums prepared from the old consumed counts.
  if (REFUNDS > REFUND_SLOTS) begin : g_bad_refunds
    $error("tnb_egr_credit: the refund sum covers at most three refund ports");
  end

  logic [REFUND_SLOTS-1:0][CLASSES-1:0]               refund_match;
  logic [REFUND_SLOTS-1:0][CLASSES-1:0][REFUND_W-1:0] refund_quads;  // whole credits
  logic [REFUND_SLOTS-1:0][CLASSES-1:0]               refund_up;  // partial credit

  // Class of each refund
  always_comb begin
    refund_match = '0;
    refund_quads = '0;
    refund_up    = '0;
    for (int r = 0; r < REFUNDS; r++) begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int s = 0; s < SOURCES; s++) begin
          if ((i_refund_source[r] == SOURCE_W'(s)) && (SOURCE_CLASS[s] == fc_class_e'(c))) begin
            refund_match[r][c] = i_refund_valid[r];
          end
        end
        refund_quads[r][c] = refund_match[r][c] ? REFUND_W'(i_refund_dw[r][LENGTH_W-1:2]) : '0;
        refund_up[r][c] = refund_match[r][c] && (i_refund_dw[r][1:0] != '0);
      end
    end
  end

  // Stage 1, round-ups on the carry inputs
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      refund_count_nxt[c] = HDR_REFUND_W'(refund_match[0][c]) + HDR_REFUND_W'(refund_match[1][c]) +
          HDR_REFUND_W'(refund_match[2][c]);
      refund_pair_nxt[c] = add_carry(refund_quads[0][c], refund_quads[1][c], refund_up[0][c]);
      refund_third_nxt[c] = add_carry(refund_quads[2][c], '0, refund_up[2][c]);
      refund_round_nxt[c] = refund_up[1][c];
    end
  end

  // Stage 2
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      data_refund_nxt[c] = add_carry(refund_pair_r[c], refund_third_r[c], refund_round_r[c]);
    end
  end

  // CHARGE OF THIS CYCLE'S GRANT
  always_comb begin
    hdr_charge         = '0;
    data_charge        = '0;
    data_cons_granted  = '0;
    data_avail_granted = '0;
    for (int c = 0; c < CLASSES; c++) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (SOURCE_CLASS[s] == fc_class_e'(c) && i_grant[s]) begin
          hdr_charge[c]         = 1'b1;
          data_charge[c]        = has_data_r[s];
          data_cons_granted[c]  = data_sum_r[s];
          data_avail_granted[c] = data_left_r[s];
        end
      end
    end
  end

  // CLASS COUNTERS
  // A granted TLP is charged from sums prepared last cycle, so the grant only steers muxes here.
  // A class that is not charged reloads its margin from the live limit. In the cycle a refund is
  // applied that margin still stands on the old count, which only understates it.
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      hdr_cons_nxt[c] = hdr_charge[c] ? hdr_cons_r[c] + 1'b1 :
          hdr_cons_r[c] - FC_HDR_W'(hdr_refund_r[c]);
      hdr_avail_nxt[c] = hdr_charge[c] ? hdr_avail_r[c] - 1'b1 : i_hdr_limit[c] - hdr_cons_r[c];
      hdr_ok_nxt[c] = i_hdr_infinite[c] || (hdr_charge[c] ? hdr_fits(hdr_avail_r[c] - FC_HDR_W'(2))
                                            : hdr_fits(hdr_avail_r[c] - FC_HDR_W'(1)));
      data_cons_nxt[c] = data_charge[c] ? data_cons_granted[c] :
          data_cons_r[c] - FC_DATA_W'(data_refund_r[c]);
      data_avail_nxt[c] = data_charge[c] ? data_avail_granted[c] : i_data_limit[c] - data_cons_r[c];
    end
  end

  // SOURCE CHECKS
  // Both heads a source can show next cycle are checked, and the grant or a discard of the head only
  // selects a result.
  // The margins assume that the previous cycle charged no data. That holds because a TLP with data
  // has a payload beat, and the arbiter never decides in the cycle after it picks such a TLP.
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      kept_left[s] = minus_credits(data_avail_r[SOURCE_CLASS[s]], i_need_dw[s]);
      kept_sum[s] = plus_credits(data_cons_r[SOURCE_CLASS[s]], i_need_dw[s]);
      kept_ok[s] = (i_need_dw[s] == '0) || i_data_infinite[SOURCE_CLASS[s]] ||
          data_fits(kept_left[s]);

      granted_left[s] = minus_credits(data_avail_r[SOURCE_CLASS[s]], i_need_dw_granted[s]);
      granted_sum[s] = plus_credits(data_cons_r[SOURCE_CLASS[s]], i_need_dw_granted[s]);
      granted_ok[s] = (i_need_dw_granted[s] == '0) || i_data_infinite[SOURCE_CLASS[s]] ||
          data_fits(granted_left[s]);

      data_left_nxt[s] = i_advance[s] ? granted_left[s] : kept_left[s];
      data_sum_nxt[s] = i_advance[s] ? granted_sum[s] : kept_sum[s];
      data_ok_nxt[s] = i_advance[s] ? granted_ok[s] : kept_ok[s];
      has_data_nxt[s] = i_advance[s] ? (i_need_dw_granted[s] != '0) : (i_need_dw[s] != '0);
    end
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      o_ok[s] = hdr_ok_r[SOURCE_CLASS[s]] && data_ok_r[s] && !refund_hold_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_cons_r      <= '0;
      hdr_avail_r     <= '0;
      hdr_ok_r        <= '0;
      data_cons_r     <= '0;
      data_avail_r    <= '0;
      data_left_r     <= '0;
      data_sum_r      <= '0;
      data_ok_r       <= '0;
      has_data_r      <= '0;
      refund_pair_r   <= '0;
      refund_third_r  <= '0;
      refund_round_r  <= '0;
      refund_count_r  <= '0;
      refund_staged_r <= 1'b0;
      hdr_refund_r    <= '0;
      data_refund_r   <= '0;
      refund_due_r    <= 1'b0;
      refund_hold_r   <= 1'b0;
    end else begin
      hdr_cons_r      <= hdr_cons_nxt;
      hdr_avail_r     <= hdr_avail_nxt;
      hdr_ok_r        <= hdr_ok_nxt;
      data_cons_r     <= data_cons_nxt;
      data_avail_r    <= data_avail_nxt;
      data_left_r     <= data_left_nxt;
      data_sum_r      <= data_sum_nxt;
      data_ok_r       <= data_ok_nxt;
      has_data_r      <= has_data_nxt;
      refund_pair_r   <= refund_pair_nxt;
      refund_third_r  <= refund_third_nxt;
      refund_round_r  <= refund_round_nxt;
      refund_count_r  <= refund_count_nxt;
      refund_staged_r <= (i_refund_valid != '0);
      hdr_refund_r    <= refund_count_r;
      data_refund_r   <= data_refund_nxt;
      refund_due_r    <= refund_staged_r;
      refund_hold_r   <= refund_staged_r || refund_due_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_grant));

  a_grant_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & ~i_advance) == '0);

  a_grant_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & ~o_ok) == '0);

  a_no_grant_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (data_charge != '0) |=> (i_grant == '0));

  a_no_grant_near_refund :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refund_hold_r |-> (i_grant == '0));

  a_refund_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refund_due_r |-> refund_hold_r ##1 refund_hold_r);

  for (genvar r = 0; r < REFUNDS; r++) begin : g_refund_check
    a_refund_known_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_refund_valid[r] |-> (32'(i_refund_source[r]) < SOURCES));
  end

  // Checked against the live limit, which is never below the one the gate used
  for (genvar c = 0; c < CLASSES; c++) begin : g_class_check
    logic hdr_within;
    logic data_within;

    assign hdr_within  = hdr_fits(i_hdr_limit[c] - hdr_cons_nxt[c]);
    assign data_within = data_fits(i_data_limit[c] - data_cons_nxt[c]);

    a_hdr_within_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hdr_charge[c] && !i_hdr_infinite[c] |-> hdr_within);

    a_data_within_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        data_charge[c] && !i_data_infinite[c] |-> data_within);
  end
`endif

endmodule
