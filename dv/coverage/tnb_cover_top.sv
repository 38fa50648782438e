// Cover points of the top ports, bound into tnb_top.
module tnb_cover_top
  import tnb_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [DATA_W-1:0] i_a_rx_tdata,
    input logic              i_a_rx_tlast,
    input logic              i_a_rx_tvalid,
    input logic              i_a_rx_tready,
    input logic              i_a_tx_tvalid,
    input logic              i_a_tx_tready,
    input logic              i_a_np_grant,
    input logic              i_a_link_up,
    input logic [DATA_W-1:0] i_b_rx_tdata,
    input logic              i_b_rx_tlast,
    input logic              i_b_rx_tvalid,
    input logic              i_b_rx_tready,
    input logic              i_b_tx_tvalid,
    input logic              i_b_tx_tready,
    input logic              i_b_np_grant,
    input logic              i_b_link_up
);

  // RX STREAMS
  logic a_inside;
  logic b_inside;
  logic release_tlp_r;

  tnb_cover_rx u_rx_a (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_up    (i_a_link_up),
      .i_tdata      (i_a_rx_tdata),
      .i_tlast      (i_a_rx_tlast),
      .i_tvalid     (i_a_rx_tvalid),
      .i_tready     (i_a_rx_tready),
      .i_np_grant   (i_a_np_grant),
      .i_release_tlp(release_tlp_r),
      .o_inside     (a_inside)
  );

  tnb_cover_rx u_rx_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_up    (i_b_link_up),
      .i_tdata      (i_b_rx_tdata),
      .i_tlast      (i_b_rx_tlast),
      .i_tvalid     (i_b_rx_tvalid),
      .i_tready     (i_b_rx_tready),
      .i_np_grant   (i_b_np_grant),
      .i_release_tlp(release_tlp_r),
      .o_inside     (b_inside)
  );

  // RESET IN MID TRAFFIC
  // The edge that first samples the reset sees the trackers and the TX state of the cycle before.
  // The first reset is not counted, because the trackers come out of random state.
  logic rst_n_r;
  logic tx_held_r;
  logic seen_reset_r;

  initial seen_reset_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_reset_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    rst_n_r   <= i_rst_n;
    tx_held_r <= (i_a_tx_tvalid && !i_a_tx_tready) || (i_b_tx_tvalid && !i_b_tx_tready);
  end

  logic reset_starts;

  assign reset_starts = seen_reset_r && rst_n_r && !i_rst_n;

  // The read at the first grant counts only after a reset whose release met a TLP on an RX
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_tlp_r <= 1'b0;
    end else if (!rst_n_r && (i_a_rx_tvalid || i_b_rx_tvalid)) begin
      release_tlp_r <= 1'b1;
    end
  end

  c_reset_both_rx_inside_tx_held :
  cover property (@(posedge i_clk) reset_starts && a_inside && b_inside && tx_held_r);

endmodule
