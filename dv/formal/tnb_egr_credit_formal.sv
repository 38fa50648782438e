// Proof top for tnb_egr_credit with the source classes of the egress.
module tnb_egr_credit_formal
  import tnb_pkg::*;
#(
    localparam int        SOURCES               = 6,
    localparam fc_class_e SOURCE_CLASS[SOURCES] = '{FC_P, FC_NP, FC_CPL, FC_CPL, FC_P, FC_P},
    localparam int        REFUNDS               = 3,
    localparam int        CLASSES               = FC_CLASSES,
    localparam int        SOURCE_W              = $clog2(SOURCES)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [CLASSES-1:0][ FC_HDR_W-1:0] i_hdr_limit,
    input  logic [CLASSES-1:0][FC_DATA_W-1:0] i_data_limit,
    input  logic [CLASSES-1:0]                i_hdr_infinite,
    input  logic [CLASSES-1:0]                i_data_infinite,
    input  logic [SOURCES-1:0][ LENGTH_W-1:0] i_need_dw,
    input  logic [SOURCES-1:0][ LENGTH_W-1:0] i_need_dw_granted,
    input  logic [SOURCES-1:0]                i_grant,
    input  logic [SOURCES-1:0]                i_advance,
    input  logic [REFUNDS-1:0]                i_refund_valid,
    input  logic [REFUNDS-1:0][ SOURCE_W-1:0] i_refund_source,
    input  logic [REFUNDS-1:0][ LENGTH_W-1:0] i_refund_dw,
    output logic [SOURCES-1:0]                o_ok
);

  tnb_egr_credit #(
      .SOURCES     (SOURCES),
      .SOURCE_CLASS(SOURCE_CLASS),
      .REFUNDS     (REFUNDS)
  ) u_credit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hdr_limit      (i_hdr_limit),
      .i_data_limit     (i_data_limit),
      .i_hdr_infinite   (i_hdr_infinite),
      .i_data_infinite  (i_data_infinite),
      .i_need_dw        (i_need_dw),
      .i_need_dw_granted(i_need_dw_granted),
      .i_grant          (i_grant),
      .i_advance        (i_advance),
      .i_refund_valid   (i_refund_valid),
      .i_refund_source  (i_refund_source),
      .i_refund_dw      (i_refund_dw),
      .o_ok             (o_ok)
  );

endmodule
