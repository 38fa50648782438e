// Error causes taken by one side's configuration unit, bound into tnb_cfg.
module tnb_cover_cfg
  import tnb_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_loc_valid,
    input loc_req_t i_loc_req,
    input logic     i_unexp_valid
);

  tlp_dw0_t header;
  logic     error;
  logic     posted;
  cause_e   cause;

  assign header = tlp_dw0_t'(i_loc_req.hdr[0]);
  assign error = i_rst_n && i_loc_valid && (i_loc_req.op == LOC_REFUSE);
  assign cause = i_loc_req.cause;

  // Posted means a memory write or a message, the rest being requests that expect a completion
  assign posted = ((header.kind == TYPE_MEM) && fmt_has_data(
      header.fmt
  )) || (header.kind[4:3] == TYPE_MSG_HI);

  // CAUSES
  c_cause_1_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_MALFORMED && posted);
  c_cause_1_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_MALFORMED && !posted);
  c_cause_2_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_UNSUPPORTED && posted);
  c_cause_2_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_UNSUPPORTED && !posted);
  c_cause_3_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_NO_BAR && posted);
  c_cause_3_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_NO_BAR && !posted);
  c_cause_4_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_MEM_DISABLED && posted);
  c_cause_4_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_MEM_DISABLED && !posted);
  c_cause_5_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_RID_MISS && posted);
  c_cause_5_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_RID_MISS && !posted);
  c_cause_6_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_INVALID_SEG && posted);
  c_cause_6_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_INVALID_SEG && !posted);
  c_cause_7_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_BAR0_LENGTH && posted);
  c_cause_7_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_BAR0_LENGTH && !posted);
  c_cause_8_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_POISONED && posted);
  c_cause_8_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_POISONED && !posted);
  c_cause_10_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_MASTER_OFF && posted);
  c_cause_10_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_MASTER_OFF && !posted);
  c_cause_11_non_posted :
  cover property (@(posedge i_clk) error && cause == CAUSE_BAD_FUNCTION && !posted);

  // A completion is unexpected either in rx, with no reader, or in the tag tracker
  c_cause_9_completion :
  cover property (@(posedge i_clk) i_rst_n &&
      ((i_loc_valid && i_loc_req.op == LOC_CPL) || i_unexp_valid));

endmodule
