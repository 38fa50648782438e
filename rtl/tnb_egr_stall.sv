// Egress stall timer, counting microsecond ticks while a TLP waits and no header is taken.
module tnb_egr_stall
  import tnb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_waiting,     // a TLP waits at the egress and has not started
    input  logic                  i_started,     // a header was taken by TX
    input  logic                  i_link_reset,
    input  logic                  i_func_reset,
    input  logic [STALL_US_W-1:0] i_timeout_us,  // 0 disables
    input  logic                  i_us_tick,
    output logic                  o_stall
);

  logic                  run;
  logic                  fire;
  logic                  rearm;
  logic [STALL_US_W-1:0] count_r;  // ticks counted since the wait began
  logic [STALL_US_W-1:0] count_nxt;
  logic                  fired_r;
  logic                  fired_nxt;
  logic                  stall_r;

  // The first tick comes at most one microsecond after the wait begins, so the tick that finds
  // T ticks already counted lands more than T and at most T + 1 microseconds into the wait.
  assign run   = i_waiting && !i_started && !i_link_reset && !i_func_reset && (i_timeout_us != '0);
  assign fire  = run && i_us_tick && !fired_r && (count_r >= i_timeout_us);

  // A stall is raised once. The function reset it starts does not re-arm it, only a header taken
  // or a link reset does, so a partner that stays stalled is not reported again after each reset.
  assign rearm = i_started || i_link_reset;

  always_comb begin
    count_nxt = count_r;
    if (!run) begin
      count_nxt = '0;
    end else if (i_us_tick && !fired_r && !fire) begin
      count_nxt = count_r + 1'b1;
    end

    fired_nxt = fired_r;
    if (rearm) begin
      fired_nxt = 1'b0;
    end else if (fire) begin
      fired_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      fired_r <= 1'b0;
      stall_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      fired_r <= fired_nxt;
      stall_r <= fire;
    end
  end

  assign o_stall = stall_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Cycles of the current wait, for the bound with a tick every US_CYCLES cycles
  logic [31:0] sva_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      sva_wait_r <= '0;
    end else begin
      sva_wait_r <= sva_wait_r + 1'b1;
    end
  end

  a_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run && i_us_tick && !fired_r |-> fire || count_r != '1);

  a_stall_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && $stable(
      i_timeout_us
  ) |-> sva_wait_r + 1 > 32'(i_timeout_us) * US_CYCLES &&
      sva_wait_r + 1 <= (32'(i_timeout_us) + 1) * US_CYCLES);

  // Raised since the last header taken or link reset
  logic sva_raised_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || rearm) begin
      sva_raised_r <= 1'b0;
    end else if (o_stall) begin
      sva_raised_r <= 1'b1;
    end
  end

  a_stall_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall |-> fired_r && !fire);

  a_stall_once_per_rearm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall |-> !sva_raised_r);

  a_fired_held_until_rearm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fired_r && !rearm |=> fired_r);

  a_stall_needs_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall |-> $past(
      i_waiting && !i_link_reset && !i_func_reset && i_us_tick
  ));
`endif

endmodule
