// Stamps of reads and completion parts against the write numbering of ord, bound into tnb_rx.
module tnb_rx_stamp_props
  import tnb_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_p_hdr_valid,
    input logic                 i_p_drop,
    input logic                 i_np_valid,
    input logic [ARRIVAL_W-1:0] i_np_stamp,
    input logic                 i_cpl_valid,
    input logic [ARRIVAL_W-1:0] i_cpl_stamp
);

  // NUMBERING
  // ord numbers every write that rx pushes or drops, in the same cycle
  logic [ARRIVAL_W-1:0] number_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      number_r <= '0;
    end else begin
      number_r <= number_r + ARRIVAL_W'(i_p_hdr_valid || i_p_drop);
    end
  end

  // RULES
  // A read and a completion part carry exactly the count of writes numbered before them
  logic np_stamp_exact;
  logic cpl_stamp_exact;

  assign np_stamp_exact  = !i_np_valid || (i_np_stamp == number_r);
  assign cpl_stamp_exact = !i_cpl_valid || (i_cpl_stamp == number_r);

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
      p_np_stamp_exact : assert (np_stamp_exact);
      p_cpl_stamp_exact : assert (cpl_stamp_exact);
      c_np_stamped : cover (i_np_valid && (number_r != '0));
      c_cpl_stamped : cover (i_cpl_valid && (number_r != '0));
    end
  end
`else
  a_np_stamp_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) np_stamp_exact);

  a_cpl_stamp_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_stamp_exact);
`endif

endmodule

bind tnb_rx tnb_rx_stamp_props u_rx_stamp_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_p_hdr_valid(o_p_hdr_valid),
    .i_p_drop     (o_p_drop),
    .i_np_valid   (o_np_valid),
    .i_np_stamp   (o_np_desc.stamp),
    .i_cpl_valid  (o_cpl_valid),
    .i_cpl_stamp  (o_cpl_stamp)
);
