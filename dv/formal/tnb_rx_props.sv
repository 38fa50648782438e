// One outcome for every TLP taken on RX, counted at the ports of tnb_rx and bound into it.
module tnb_rx_props
  import tnb_pkg::*;
#(
    parameter int STAGES = 5,  // TLPs the pipeline holds, S0 to S4, besides the kept requests
    parameter int DRAIN  = 16  // quiet cycles after which every taken TLP has its outcome
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_func_reset,
    input logic        i_link_reset,
    input logic        i_init_flr,     // a function reset of an Initiate FLR begins next cycle
    input logic        i_fail,         // own side failed in an event
    input logic [31:0] i_tdata,        // header DW0 of the beat
    input logic        i_tlast,
    input logic        i_tvalid,
    input logic        i_tready,
    input logic        i_p_hdr_valid,  // posted queue
    input logic        i_np_valid,     // NP queue
    input logic        i_cpl_valid,    // completion path
    input logic        i_cpl_abort,    // a completion cut short, logged by cfg as malformed
    input logic        i_loc_valid,    // configuration, BAR0, refusal or log
    input logic [31:0] i_loc_dw0,
    input logic        i_drop          // window write dropped by containment
);

  localparam int COUNT_W = 4;
  localparam int RUN_W = $clog2(DRAIN + 1);

  function automatic logic is_cfg_request(input logic [31:0] dw0);
    tlp_dw0_t fields;
    fields = dw0;
    return (fields.fmt inside {FMT_3DW, FMT_3DW_DATA}) && (fields.kind inside {TYPE_CFG0, TYPE_CFG1});
  endfunction

  // TLPS TAKEN
  // A TLP starts with the beat after a tlast, and a link reset ends the one on the wire
  logic beat;
  logic header;
  logic header_cfg;
  logic in_tlp_r;

  assign beat = i_tvalid && i_tready;
  assign header = beat && !in_tlp_r;
  assign header_cfg = header && is_cfg_request(i_tdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      in_tlp_r <= 1'b0;
    end else if (beat) begin
      in_tlp_r <= !i_tlast;
    end
  end

  // OUTCOMES
  // A completion goes to the tag tracker from S3. If its payload then breaks the Length it is
  // aborted there and logged by cfg, which is then its one outcome. A function reset discards
  // every TLP in the pipeline without an outcome, except that the reset of an Initiate FLR keeps
  // the configuration requests and replays them once it ends, one a cycle. Another event of the
  // side or a link reset drops those not yet replayed.
  logic [COUNT_W-1:0] cfg_pending_r;  // configuration requests
  logic [COUNT_W-1:0] other_pending_r;
  logic [COUNT_W-1:0] held_r;  // kept through the reset, not yet replayed
  logic [COUNT_W-1:0] cfg_outcomes;
  logic [COUNT_W-1:0] other_outcomes;
  logic [COUNT_W-1:0] withdrawn;
  logic [COUNT_W-1:0] dropped;  // held requests dropped by an event
  logic               flr_reset_r;
  logic               capture;

  assign cfg_outcomes = COUNT_W'(i_loc_valid && is_cfg_request(i_loc_dw0));
  assign other_outcomes = COUNT_W'(i_p_hdr_valid) + COUNT_W'(i_np_valid) +
      COUNT_W'(i_cpl_valid) + COUNT_W'(i_loc_valid && !is_cfg_request(
      i_loc_dw0
  )) + COUNT_W'(i_drop);
  assign withdrawn = COUNT_W'(i_cpl_abort && !i_func_reset);
  assign capture = flr_reset_r && i_func_reset && !i_link_reset;

  // The request replayed in the cycle of the event still goes on
  assign dropped = (i_fail && (held_r != '0)) ? held_r - 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flr_reset_r     <= 1'b0;
      cfg_pending_r   <= '0;
      other_pending_r <= '0;
      held_r          <= '0;
    end else begin
      flr_reset_r <= i_init_flr;
      if (capture) begin
        other_pending_r <= '0;
        held_r          <= cfg_pending_r;
      end else if (i_func_reset) begin
        other_pending_r <= '0;
        cfg_pending_r   <= (i_link_reset || i_fail) ? '0 : held_r;
        held_r          <= (i_link_reset || i_fail) ? '0 : held_r;
      end else begin
        other_pending_r <= other_pending_r + COUNT_W'(header && !header_cfg) + withdrawn -
            other_outcomes;
        cfg_pending_r <= cfg_pending_r + COUNT_W'(header_cfg) - cfg_outcomes - dropped;
        held_r <= (held_r == '0) || i_fail ? '0 : held_r - 1'b1;
      end
    end
  end

  // QUIET RUN
  // Cycles in a row with no TLP partly received and no reset
  logic [RUN_W-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_func_reset || beat || in_tlp_r) begin
      quiet_r <= '0;
    end else if (quiet_r != RUN_W'(DRAIN)) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  // ENVIRONMENT
  // The Initiate FLR pulse comes outside a function reset and while no kept request waits for its
  // replay, because the write that causes it passes the pipeline behind them. Its reset begins in
  // the next cycle.
  logic init_flr_legal;

  assign init_flr_legal = !(i_init_flr && (i_func_reset || flr_reset_r || (held_r != '0))) &&
      (!flr_reset_r || i_func_reset);

  // RULES
  logic outcome_owned;
  logic pending_bound;
  logic drained;

  assign outcome_owned = i_func_reset || ((32'(cfg_pending_r) >= 32'(cfg_outcomes)) &&
      (32'(other_pending_r) + 32'(withdrawn) >= 32'(other_outcomes)));
  assign pending_bound = (32'(cfg_pending_r) + 32'(other_pending_r) <= STAGES + 32'(held_r)) &&
      (held_r <= cfg_pending_r);
  assign drained = (quiet_r != RUN_W'(DRAIN)) || ((cfg_pending_r == '0) && (other_pending_r == '0));

`ifdef FORMAL
  // Proofs start in reset, and a link reset comes with a function reset
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  always_comb begin
    if (first_cycle_r) begin
      u_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      u_link_in_func : assume (!i_link_reset || i_func_reset);
      u_init_flr_legal : assume (init_flr_legal);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_outcome_owned : assert (outcome_owned);
      p_pending_bound : assert (pending_bound);
      p_drained : assert (drained);
      c_replayed : cover (held_r != '0 && !i_func_reset);
    end
  end
`else
  a_rx_init_flr_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_flr_legal);

  a_rx_outcome_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outcome_owned);

  a_rx_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_bound);

  a_rx_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drained);
`endif

endmodule

bind tnb_rx tnb_rx_props u_rx_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_func_reset (i_func_reset),
    .i_link_reset (i_link_reset),
    .i_init_flr   (i_init_flr),
    .i_fail       (i_fail),
    .i_tdata      (i_rx_tdata[31:0]),
    .i_tlast      (i_rx_tlast),
    .i_tvalid     (i_rx_tvalid),
    .i_tready     (o_rx_tready),
    .i_p_hdr_valid(o_p_hdr_valid),
    .i_np_valid   (o_np_valid),
    .i_cpl_valid  (o_cpl_valid),
    .i_cpl_abort  (o_cpl_abort),
    .i_loc_valid  (o_loc_valid),
    .i_loc_dw0    (o_loc_req.hdr[0]),
    .i_drop       (o_drop)
);
