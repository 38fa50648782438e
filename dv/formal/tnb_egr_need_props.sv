// Payload a source names to the credit gate against the header it offers, bound into tnb_egr.
module tnb_egr_need_props
  import tnb_pkg::*;
#(
    parameter int SOURCES = 6
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic     [SOURCES-1:0]               i_grant,
    input logic     [SOURCES-1:0]               i_advance,
    input logic     [SOURCES-1:0][LENGTH_W-1:0] i_need_dw,
    input logic     [SOURCES-1:0][LENGTH_W-1:0] i_need_dw_granted,
    input tlp_hdr_t                             i_stage_hdr      [SOURCES]
);

  // HEAD OF EACH SOURCE
  // The credit proof takes a granted head's payload from what its source named a cycle earlier
  logic [SOURCES-1:0][LENGTH_W-1:0] head_dw_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      head_dw_r[s] <= i_advance[s] ? i_need_dw_granted[s] : i_need_dw[s];
    end
  end

  // RULES
  logic need_matches;

  always_comb begin
    need_matches = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      if (i_grant[s] && (head_dw_r[s] != (fmt_has_data(
              i_stage_hdr[s][0][31:29]
          ) ? i_stage_hdr[s][0][LENGTH_W-1:0] : LENGTH_W'(0)))) begin
        need_matches = 1'b0;
      end
    end
  end

`ifndef FORMAL
  a_need_matches_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) need_matches);
`endif

endmodule

bind tnb_egr tnb_egr_need_props #(
    .SOURCES(SOURCES)
) u_egr_need_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_grant          (grant),
    .i_advance        (advance),
    .i_need_dw        (need_dw),
    .i_need_dw_granted(need_dw_granted),
    .i_stage_hdr      (stage_hdr)
);
