// Timer wheel with a free-running clock, for runs of tens of millions of cycles.
module tnb_npt_wheel_tb
  import tnb_pkg::*;
#(
    parameter  int HALF_PERIOD_NS = 1,
    localparam int TIMER_WHEELS   = 2,
    localparam int EIGHTHS_W      = TIMEOUT_US_W + 3
) (
    output logic                                   o_clk,
    input  logic                                   i_rst_n,
    input  logic [TIMEOUT_US_W-1:0]                i_timeout_us,
    input  logic [TIMER_WHEELS-1:0]                i_busy,
    output logic                                   o_active,
    output logic [TIMER_WHEELS-1:0][  WHEEL_W-1:0] o_slot,
    output logic [TIMER_WHEELS-1:0]                o_advance,
    output logic                                   o_tick,
    output logic [   EIGHTHS_W-1:0]                o_eighths,
    output logic [TIMER_WHEELS-1:0][EIGHTHS_W-1:0] o_quar_until
);

  // CLOCK
  initial o_clk = 1'b0;
  always #(HALF_PERIOD_NS * 1ns) o_clk = ~o_clk;

  // WHEEL
  tnb_npt_wheel u_wheel (
      .i_clk       (o_clk),
      .i_rst_n     (i_rst_n),
      .i_timeout_us(i_timeout_us),
      .i_busy      (i_busy),
      .o_active    (o_active),
      .o_slot      (o_slot),
      .o_advance   (o_advance),
      .o_tick      (o_tick),
      .o_eighths   (o_eighths),
      .o_quar_until(o_quar_until)
  );

endmodule
