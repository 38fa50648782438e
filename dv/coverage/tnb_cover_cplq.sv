// A second error of a class while its message is pending, bound into tnb_cfg_cplq.
module tnb_cover_cplq (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_raise_cor,
    input logic       i_raise_nonfatal,
    input logic       i_raise_fatal,
    input logic [2:0] i_open_kinds       // message kinds that are not pending, by kind
);

  localparam int KIND_COR = 0;
  localparam int KIND_NONFATAL = 1;
  localparam int KIND_FATAL = 2;

  c_err_cor_while_pending :
  cover property (@(posedge i_clk) i_rst_n && i_raise_cor && !i_open_kinds[KIND_COR]);
  c_err_nonfatal_while_pending :
  cover property (@(posedge i_clk) i_rst_n && i_raise_nonfatal && !i_open_kinds[KIND_NONFATAL]);
  c_err_fatal_while_pending :
  cover property (@(posedge i_clk) i_rst_n && i_raise_fatal && !i_open_kinds[KIND_FATAL]);

endmodule
