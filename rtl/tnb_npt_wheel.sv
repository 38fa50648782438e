// Completion timer wheels of the tag tracker, stepped by an eighth-microsecond prescaler.
module tnb_npt_wheel
  import tnb_pkg::*;
#(
    localparam int TIMER_WHEELS = 2,  // one period in use and the next one
    localparam int EIGHTHS_W    = TIMEOUT_US_W + 3
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic [TIMEOUT_US_W-1:0]                i_timeout_us,
    input  logic [TIMER_WHEELS-1:0]                i_busy,        // tags that can still expire
    output logic                                   o_active,      // wheel of pieces starting now
    output logic [TIMER_WHEELS-1:0][  WHEEL_W-1:0] o_slot,
    output logic [TIMER_WHEELS-1:0]                o_advance,     // o_slot moves a cycle later
    output logic                                   o_tick,        // o_eighths moves a cycle later
    output logic [   EIGHTHS_W-1:0]                o_eighths,     // ticks so far, wrapping
    output logic [TIMER_WHEELS-1:0][EIGHTHS_W-1:0] o_quar_until   // see QUARANTINE
);

  localparam int CYCLE_W = 7;
  localparam int EIGHTH_W = 3;
  localparam logic [CYCLE_W-1:0] TICK_LONG = 7'd71;  // 72 cycles
  localparam logic [CYCLE_W-1:0] TICK_SHORT = 7'd70;  // 71 cycles, the last eighth of each us
  localparam logic [EIGHTH_W-1:0] LAST_EIGHTH = 3'd7;
  localparam logic [TIMEOUT_US_W-1:0] PERIOD_LAST_RESET = TIMEOUT_US_W'(TIMEOUT_US_MAX - 1);
  localparam logic [EIGHTHS_W-1:0] PERIOD_SPAN_RESET = EIGHTHS_W'(8 * TIMEOUT_US_MAX);

  if (WHEEL_SLOTS != (1 << WHEEL_W)) begin : g_bad_wheel
    $error("tnb_npt_wheel: the slot number must wrap at WHEEL_SLOTS");
  end

  // PRESCALER
  // Seven ticks of 72 cycles and one of 71 make 575 cycles, one microsecond at 575 MHz
  logic [ CYCLE_W-1:0] cycle_r;
  logic [ CYCLE_W-1:0] cycle_nxt;
  logic [EIGHTH_W-1:0] eighth_r;
  logic [EIGHTH_W-1:0] eighth_nxt;
  logic                tick;

  always_comb begin
    tick       = (cycle_r == '0);
    eighth_nxt = eighth_r;
    cycle_nxt  = cycle_r - 1'b1;
    if (tick) begin
      eighth_nxt = eighth_r + 1'b1;
      cycle_nxt  = (eighth_nxt == LAST_EIGHTH) ? TICK_SHORT : TICK_LONG;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r  <= TICK_LONG;
      eighth_r <= '0;
    end else begin
      cycle_r  <= cycle_nxt;
      eighth_r <= eighth_nxt;
    end
  end

  // WHEEL CHOICE
  // T is taken when a piece starts, so each wheel keeps the period it was loaded with. When T
  // changes, pieces move to the other wheel if it already has the new period. Otherwise the
  // new T is loaded into the active wheel once no tag is left on it, or into the other wheel
  // if that one is empty, which then becomes active. While both hold tags with other periods,
  // pieces keep starting on the active wheel with its older period.
  logic [TIMEOUT_US_W-1:0]                   target_last_r;
  logic                                      active_r;
  logic                                      swap;
  logic [TIMER_WHEELS-1:0]                   load;
  logic [TIMER_WHEELS-1:0][TIMEOUT_US_W-1:0] period_last_r;
  logic                                      stale;

  always_comb begin
    stale = (period_last_r[active_r] != target_last_r);
    swap  = 1'b0;
    load  = '0;
    if (stale) begin
      if (period_last_r[!active_r] == target_last_r) begin
        swap = 1'b1;
      end else if (!i_busy[active_r]) begin
        load[active_r] = 1'b1;
      end else if (!i_busy[!active_r]) begin
        load[!active_r] = 1'b1;
        swap            = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_last_r <= PERIOD_LAST_RESET;
      active_r      <= 1'b0;
    end else begin
      target_last_r <= (i_timeout_us == '0) ? '0 : i_timeout_us - 1'b1;
      active_r      <= active_r ^ swap;
    end
  end

  assign o_active = active_r;

  // SLOTS
  // A slot lasts T ticks, counted from the load. The period compare is registered because
  // the tick count only moves on a tick. The slot moves a cycle after the advance pulse
  // because the tag compare at the pulse is registered and its expiry is applied two cycles
  // later, so a piece stamped in the cycle after the pulse still takes the old slot.
  logic [TIMER_WHEELS-1:0][TIMEOUT_US_W-1:0] ticks_r;
  logic [TIMER_WHEELS-1:0]                   period_end_r;
  logic [TIMER_WHEELS-1:0]                   advance_r;
  logic [TIMER_WHEELS-1:0][     WHEEL_W-1:0] slot_r;

  for (genvar w = 0; w < TIMER_WHEELS; w++) begin : g_wheel
    assign o_advance[w] = tick && period_end_r[w] && !load[w];
    assign o_slot[w]    = slot_r[w];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        period_last_r[w] <= PERIOD_LAST_RESET;
        ticks_r[w]       <= '0;
        period_end_r[w]  <= 1'b0;
        advance_r[w]     <= 1'b0;
        slot_r[w]        <= '0;
      end else begin
        if (load[w]) begin
          period_last_r[w] <= target_last_r;
          ticks_r[w]       <= '0;
        end else if (o_advance[w]) begin
          ticks_r[w] <= '0;
        end else if (tick) begin
          ticks_r[w] <= ticks_r[w] + 1'b1;
        end
        period_end_r[w] <= (ticks_r[w] >= period_last_r[w]) && !load[w];
        advance_r[w]    <= o_advance[w];
        slot_r[w]       <= slot_r[w] + WHEEL_W'(advance_r[w]);
      end
    end
  end

  // QUARANTINE
  // A timed-out tag is held for one more period of its wheel, counted in ticks, so that the
  // wheel can take a new T meanwhile. A tag that enters quarantine in a cycle leaves at the
  // tick in which o_eighths equals the o_quar_until of that cycle, which ends more than T and
  // at most T plus one tick after its entry. The period is taken before its load, because a
  // wheel is loaded only while none of its tags can expire.
  logic [   EIGHTHS_W-1:0]                eighths_r;
  logic [   EIGHTHS_W-1:0]                eighths_nxt;
  logic                                   tick_next;
  logic [TIMER_WHEELS-1:0][EIGHTHS_W-1:0] span_r;  // T in ticks
  logic [TIMER_WHEELS-1:0][EIGHTHS_W-1:0] quar_until_r;

  assign eighths_nxt = eighths_r + EIGHTHS_W'(tick);
  assign tick_next   = (cycle_r == CYCLE_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eighths_r <= '0;
    end else begin
      eighths_r <= eighths_nxt;
    end
  end

  for (genvar w = 0; w < TIMER_WHEELS; w++) begin : g_quarantine
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        span_r[w]       <= PERIOD_SPAN_RESET;
        quar_until_r[w] <= PERIOD_SPAN_RESET;
      end else begin
        if (load[w]) begin
          span_r[w] <= (EIGHTHS_W'(target_last_r) + 1'b1) << 3;
        end
        quar_until_r[w] <= eighths_r + span_r[w] + EIGHTHS_W'(tick || tick_next);
      end
    end
  end

  assign o_tick       = tick;
  assign o_eighths    = eighths_r;
  assign o_quar_until = quar_until_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int ADVANCE_GAP = 70;  // the shortest tick is 71 cycles

  // The quarantine end adds both as one carry
  a_ticks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tick && tick_next));

  logic [9:0] us_cycle_r;  // cycles since the last microsecond boundary

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      us_cycle_r <= '0;
    end else if (tick && eighth_r == LAST_EIGHTH) begin
      us_cycle_r <= '0;
    end else begin
      us_cycle_r <= us_cycle_r + 1'b1;
    end
  end

  a_cycle_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycle_r <= TICK_LONG);

  a_575_cycles_per_us :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tick && eighth_r == LAST_EIGHTH |-> us_cycle_r == 10'(US_CYCLES - 1));

  a_advance_on_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_advance != '0 |-> tick);

  a_load_idle_wheel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (load & i_busy) == '0);

  for (genvar w = 0; w < TIMER_WHEELS; w++) begin : g_wheel_assertions
    a_advance_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_advance[w] |=> !o_advance[w] [* ADVANCE_GAP]);

    a_span_of_period :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        span_r[w] == (EIGHTHS_W'(period_last_r[w]) + 1'b1) << 3);
  end
`endif

endmodule
