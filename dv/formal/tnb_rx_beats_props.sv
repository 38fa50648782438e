// Beats of a TLP cut by a function reset are never taken for the next TLP, bound into tnb_rx_beats.
module tnb_rx_beats_props (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_link_reset,
    input logic i_tlast,
    input logic i_tvalid,
    input logic i_tready,
    input logic i_take_header,
    input logic i_take_first,
    input logic i_take_body
);

  // FRAMING ON THE STREAM
  // A TLP starts with the beat after a tlast. The controller drops the TLP it was sending when its
  // link resets, and otherwise sends the rest of it. A TLP is cut when a function reset comes
  // between its header and its tlast.
  logic beat;
  logic in_tlp_r;
  logic cut_r;

  assign beat = i_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      in_tlp_r <= 1'b0;
      cut_r    <= 1'b0;
    end else begin
      if (beat) begin
        in_tlp_r <= !i_tlast;
      end
      if (beat && i_tlast) begin
        cut_r <= 1'b0;
      end else if (i_flush && in_tlp_r) begin
        cut_r <= 1'b1;
      end
    end
  end

  // RULES
  logic header_on_start;
  logic start_is_header;
  logic payload_live;
  logic live_payload_taken;
  logic one_take;

  assign header_on_start = !i_take_header || (beat && !in_tlp_r);
  assign start_is_header = !(beat && !in_tlp_r) || i_take_header;
  assign payload_live = !(i_take_first || i_take_body) || (beat && in_tlp_r && !cut_r);
  assign live_payload_taken = !(beat && in_tlp_r && !cut_r) || i_take_first || i_take_body;
  assign one_take = !(i_take_header && (i_take_first || i_take_body)) &&
      !(i_take_first && i_take_body);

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
      u_link_in_flush : assume (!i_link_reset || i_flush);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_header_on_start : assert (header_on_start);
      p_start_is_header : assert (start_is_header);
      p_payload_live : assert (payload_live);
      p_live_payload_taken : assert (live_payload_taken);
      p_one_take : assert (one_take);
      c_cut_then_header : cover (cut_r && beat && i_tlast);
    end
  end
`else
  a_rx_header_on_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_on_start);

  a_rx_start_is_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_is_header);

  a_rx_payload_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) payload_live);

  a_rx_live_payload_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_payload_taken);

  a_rx_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_take);
`endif

endmodule

bind tnb_rx_beats tnb_rx_beats_props u_rx_beats_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (i_flush),
    .i_link_reset (i_link_reset),
    .i_tlast      (i_tlast),
    .i_tvalid     (i_tvalid),
    .i_tready     (i_tready),
    .i_take_header(o_take_header),
    .i_take_first (o_take_first),
    .i_take_body  (o_take_body)
);
