// Payload over Max_Payload_Size at each setting, bound into tnb_rx_decode.
module tnb_cover_decode
  import tnb_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_valid,
    input tlp_hdr_t   i_hdr,
    input cfg_state_t i_cfg_state
);

  localparam logic [2:0] MPS_128 = 3'd0;
  localparam logic [2:0] MPS_256 = 3'd1;

  tlp_dw0_t              header;
  logic     [LENGTH_W:0] length_dw;
  logic                  write;

  assign header = tlp_dw0_t'(i_hdr[0]);
  assign length_dw = (header.length == '0) ? (LENGTH_W + 1)'(1024) : {1'b0, header.length};
  assign write = i_rst_n && i_valid && fmt_has_data(header.fmt) && (header.fmt != FMT_PREFIX);

  c_over_mps_128 :
  cover property (@(posedge i_clk) write && (i_cfg_state.mps == MPS_128) && (length_dw > 32));
  c_over_mps_256 :
  cover property (@(posedge i_clk) write && (i_cfg_state.mps == MPS_256) && (length_dw > 64));
  c_over_mps_code_above_256 :
  cover property (@(posedge i_clk) write && (i_cfg_state.mps > MPS_256) && (length_dw > 64));

endmodule
