// Bridge top level whose clock the testbench can hand to this module through idle waits.
module tnb_top_free_clock_tb
  import tnb_pkg::*;
#(
    parameter int HALF_PERIOD_PS = 870
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // clock source
    input  logic                 i_free_clock,          // bridge on free_clk while high
    output logic [         63:0] o_cycles,              // bridge clock edges, from a random start
    // side A
    input  logic [   DATA_W-1:0] i_a_rx_tdata,
    input  logic [   KEEP_W-1:0] i_a_rx_tkeep,
    input  logic                 i_a_rx_tlast,
    input  logic                 i_a_rx_tvalid,
    output logic                 o_a_rx_tready,
    output logic [   DATA_W-1:0] o_a_tx_tdata,
    output logic [   KEEP_W-1:0] o_a_tx_tkeep,
    output logic                 o_a_tx_tlast,
    output logic                 o_a_tx_tvalid,
    input  logic                 i_a_tx_tready,
    output logic                 o_a_np_grant,
    input  logic [ FC_HDR_W-1:0] i_a_fc_ph_limit,
    input  logic [FC_DATA_W-1:0] i_a_fc_pd_limit,
    input  logic [ FC_HDR_W-1:0] i_a_fc_nph_limit,
    input  logic [FC_DATA_W-1:0] i_a_fc_npd_limit,
    input  logic [ FC_HDR_W-1:0] i_a_fc_cplh_limit,
    input  logic [FC_DATA_W-1:0] i_a_fc_cpld_limit,
    input  logic                 i_a_fc_ph_infinite,
    input  logic                 i_a_fc_pd_infinite,
    input  logic                 i_a_fc_nph_infinite,
    input  logic                 i_a_fc_npd_infinite,
    input  logic                 i_a_fc_cplh_infinite,
    input  logic                 i_a_fc_cpld_infinite,
    input  logic                 i_a_link_up,
    input  logic                 i_a_hot_reset,
    input  logic                 i_a_flr,
    // side B
    input  logic [   DATA_W-1:0] i_b_rx_tdata,
    input  logic [   KEEP_W-1:0] i_b_rx_tkeep,
    input  logic                 i_b_rx_tlast,
    input  logic                 i_b_rx_tvalid,
    output logic                 o_b_rx_tready,
    output logic [   DATA_W-1:0] o_b_tx_tdata,
    output logic [   KEEP_W-1:0] o_b_tx_tkeep,
    output logic                 o_b_tx_tlast,
    output logic                 o_b_tx_tvalid,
    input  logic                 i_b_tx_tready,
    output logic                 o_b_np_grant,
    input  logic [ FC_HDR_W-1:0] i_b_fc_ph_limit,
    input  logic [FC_DATA_W-1:0] i_b_fc_pd_limit,
    input  logic [ FC_HDR_W-1:0] i_b_fc_nph_limit,
    input  logic [FC_DATA_W-1:0] i_b_fc_npd_limit,
    input  logic [ FC_HDR_W-1:0] i_b_fc_cplh_limit,
    input  logic [FC_DATA_W-1:0] i_b_fc_cpld_limit,
    input  logic                 i_b_fc_ph_infinite,
    input  logic                 i_b_fc_pd_infinite,
    input  logic                 i_b_fc_nph_infinite,
    input  logic                 i_b_fc_npd_infinite,
    input  logic                 i_b_fc_cplh_infinite,
    input  logic                 i_b_fc_cpld_infinite,
    input  logic                 i_b_link_up,
    input  logic                 i_b_hot_reset,
    input  logic                 i_b_flr
);

  // CLOCK
  // Edges fall on multiples of the period from time 0, where the testbench keeps its own clock,
  // so the two sources can be swapped in the middle of a phase without a glitch.
  logic free_clk;
  logic clk;

  initial begin
    free_clk = 1'b1;
    forever #(HALF_PERIOD_PS * 1ps) free_clk = ~free_clk;
  end

  assign clk = i_free_clock ? free_clk : i_clk;

  // CYCLE COUNT
  always_ff @(posedge clk) o_cycles <= o_cycles + 64'd1;

  // BRIDGE
  tnb_top u_top (
      .i_clk               (clk),
      .i_rst_n             (i_rst_n),
      .i_a_rx_tdata        (i_a_rx_tdata),
      .i_a_rx_tkeep        (i_a_rx_tkeep),
      .i_a_rx_tlast        (i_a_rx_tlast),
      .i_a_rx_tvalid       (i_a_rx_tvalid),
      .o_a_rx_tready       (o_a_rx_tready),
      .o_a_tx_tdata        (o_a_tx_tdata),
      .o_a_tx_tkeep        (o_a_tx_tkeep),
      .o_a_tx_tlast        (o_a_tx_tlast),
      .o_a_tx_tvalid       (o_a_tx_tvalid),
      .i_a_tx_tready       (i_a_tx_tready),
      .o_a_np_grant        (o_a_np_grant),
      .i_a_fc_ph_limit     (i_a_fc_ph_limit),
      .i_a_fc_pd_limit     (i_a_fc_pd_limit),
      .i_a_fc_nph_limit    (i_a_fc_nph_limit),
      .i_a_fc_npd_limit    (i_a_fc_npd_limit),
      .i_a_fc_cplh_limit   (i_a_fc_cplh_limit),
      .i_a_fc_cpld_limit   (i_a_fc_cpld_limit),
      .i_a_fc_ph_infinite  (i_a_fc_ph_infinite),
      .i_a_fc_pd_infinite  (i_a_fc_pd_infinite),
      .i_a_fc_nph_infinite (i_a_fc_nph_infinite),
      .i_a_fc_npd_infinite (i_a_fc_npd_infinite),
      .i_a_fc_cplh_infinite(i_a_fc_cplh_infinite),
      .i_a_fc_cpld_infinite(i_a_fc_cpld_infinite),
      .i_a_link_up         (i_a_link_up),
      .i_a_hot_reset       (i_a_hot_reset),
      .i_a_flr             (i_a_flr),
      .i_b_rx_tdata        (i_b_rx_tdata),
      .i_b_rx_tkeep        (i_b_rx_tkeep),
      .i_b_rx_tlast        (i_b_rx_tlast),
      .i_b_rx_tvalid       (i_b_rx_tvalid),
      .o_b_rx_tready       (o_b_rx_tready),
      .o_b_tx_tdata        (o_b_tx_tdata),
      .o_b_tx_tkeep        (o_b_tx_tkeep),
      .o_b_tx_tlast        (o_b_tx_tlast),
      .o_b_tx_tvalid       (o_b_tx_tvalid),
      .i_b_tx_tready       (i_b_tx_tready),
      .o_b_np_grant        (o_b_np_grant),
      .i_b_fc_ph_limit     (i_b_fc_ph_limit),
      .i_b_fc_pd_limit     (i_b_fc_pd_limit),
      .i_b_fc_nph_limit    (i_b_fc_nph_limit),
      .i_b_fc_npd_limit    (i_b_fc_npd_limit),
      .i_b_fc_cplh_limit   (i_b_fc_cplh_limit),
      .i_b_fc_cpld_limit   (i_b_fc_cpld_limit),
      .i_b_fc_ph_infinite  (i_b_fc_ph_infinite),
      .i_b_fc_pd_infinite  (i_b_fc_pd_infinite),
      .i_b_fc_nph_infinite (i_b_fc_nph_infinite),
      .i_b_fc_npd_infinite (i_b_fc_npd_infinite),
      .i_b_fc_cplh_infinite(i_b_fc_cplh_infinite),
      .i_b_fc_cpld_infinite(i_b_fc_cpld_infinite),
      .i_b_link_up         (i_b_link_up),
      .i_b_hot_reset       (i_b_hot_reset),
      .i_b_flr             (i_b_flr)
  );

endmodule
