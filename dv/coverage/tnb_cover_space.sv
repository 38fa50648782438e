// Error messages sent and held back, bound into tnb_cfg_space.
module tnb_cover_space (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_err_cor,
    input logic i_err_nonfatal,
    input logic i_err_fatal,
    input logic i_raise_cor,
    input logic i_raise_nonfatal,
    input logic i_raise_fatal
);

  c_err_cor_sent :
  cover property (@(posedge i_clk) i_rst_n && i_err_cor && i_raise_cor);
  c_err_cor_held_back :
  cover property (@(posedge i_clk) i_rst_n && i_err_cor && !i_raise_cor);
  c_err_nonfatal_sent :
  cover property (@(posedge i_clk) i_rst_n && i_err_nonfatal && i_raise_nonfatal);
  c_err_nonfatal_held_back :
  cover property (@(posedge i_clk) i_rst_n && i_err_nonfatal && !i_raise_nonfatal);
  c_err_fatal_sent :
  cover property (@(posedge i_clk) i_rst_n && i_err_fatal && i_raise_fatal);
  c_err_fatal_held_back :
  cover property (@(posedge i_clk) i_rst_n && i_err_fatal && !i_raise_fatal);

endmodule
