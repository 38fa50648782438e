// Bridge-wide containment state, function resets, event record and drop counter.
module tnb_cont
  import tnb_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_a_link_up,
    input  logic            i_a_hot_reset,
    input  logic            i_a_flr,
    input  logic            i_b_link_up,
    input  logic            i_b_hot_reset,
    input  logic            i_b_flr,
    output logic            o_a_func_reset,
    output logic            o_b_func_reset,
    output logic            o_a_link_reset,
    output logic            o_b_link_reset,
    output logic            o_event,
    output logic            o_event_early,      // o_event of the next cycle
    output logic     [ 1:0] o_fail,             // bit 0 side A
    output logic     [ 1:0] o_fail_link,
    output logic     [ 1:0] o_fail_stall,
    output logic            o_epoch,
    output logic            o_contained,
    output logic            o_a_irq,
    output logic            o_b_irq,
    output logic            o_us_tick,
    output logic     [31:0] o_status,
    output logic     [31:0] o_cause,
    output tlp_hdr_t        o_hdr,
    output logic     [31:0] o_dropped,
    input  logic            i_a_init_flr,
    input  logic            i_b_init_flr,
    input  logic            i_a_stall,
    input  logic            i_b_stall,
    input  logic            i_a_arm,
    input  logic            i_b_arm,
    input  logic            i_a_cause_clear,
    input  logic            i_b_cause_clear,
    input  logic            i_a_dropped_clear,
    input  logic            i_b_dropped_clear,
    input  logic            i_a_drop_rx,
    input  logic            i_a_drop_egr,
    input  logic            i_b_drop_rx,
    input  logic            i_b_drop_egr,
    input  logic            i_a_hdr_valid,
    input  tlp_hdr_t        i_a_hdr,
    input  logic            i_b_hdr_valid,
    input  tlp_hdr_t        i_b_hdr,
    input  logic            i_idle
);

  localparam int SIDES = 2;
  localparam int SIDE_A_BIT = 0;
  localparam int SIDE_B_BIT = 1;
  localparam int RESET_COUNT_W = $clog2(FUNC_RESET_CYCLES + 1);
  localparam int US_COUNT_W = $clog2(US_CYCLES);
  localparam int IDLE_RUN_W = 2;
  localparam logic [IDLE_RUN_W-1:0] IDLE_RUN_DONE = 2'd2;
  localparam int COUNTER_W = 32;
  localparam int DROP_SOURCES = 4;
  localparam int STEP_W = $clog2(DROP_SOURCES + 1);
  localparam int WRITE_LAG = CONT_WRITE_LAG;
  localparam int LATE_SUM_W = $clog2(DROP_SOURCES * (WRITE_LAG - 1) + 1);

  // CONT_STATUS AND CONT_CAUSE BITS
  localparam int STATUS_CONTAINED = 0;
  localparam int STATUS_FLUSHED = 1;
  localparam int STATUS_ARMED_LSB = 2;
  localparam int STATUS_RESET_LSB = 4;
  localparam int CAUSE_VALID = 31;
  localparam int CAUSE_HDR_VALID = 30;
  localparam int CAUSE_SIDE = 8;
  localparam int CAUSE_CODE_LSB = 0;
  localparam int CAUSE_CODE_W = 3;

  // SIDE VECTORS
  logic [SIDES-1:0] link_up_in;
  logic [SIDES-1:0] hot_reset_in;
  logic [SIDES-1:0] flr_in;
  logic [SIDES-1:0] init_flr_in;
  logic [SIDES-1:0] stall_in;
  logic [SIDES-1:0] arm_in;

  assign link_up_in   = {i_b_link_up, i_a_link_up};
  assign hot_reset_in = {i_b_hot_reset, i_a_hot_reset};
  assign flr_in       = {i_b_flr, i_a_flr};
  assign init_flr_in  = {i_b_init_flr, i_a_init_flr};
  assign stall_in     = {i_b_stall, i_a_stall};
  assign arm_in       = {i_b_arm, i_a_arm};

  // LINK STATE INPUTS
  // Edges are taken between the first and second registered copies. The previous copies reset to
  // the quiet value, so a level already present at reset release gives no edge.
  logic [SIDES-1:0] link_up_r;
  logic [SIDES-1:0] link_up_prev_r;
  logic [SIDES-1:0] hot_reset_r;
  logic [SIDES-1:0] hot_reset_prev_r;
  logic [SIDES-1:0] flr_r;
  logic [SIDES-1:0] flr_prev_r;
  logic [SIDES-1:0] was_up_r;  // link seen up since the global reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r        <= '0;
      link_up_prev_r   <= '0;
      hot_reset_r      <= '0;
      hot_reset_prev_r <= '0;
      flr_r            <= '0;
      flr_prev_r       <= '0;
      was_up_r         <= '0;
    end else begin
      link_up_r        <= link_up_in;
      link_up_prev_r   <= link_up_r;
      hot_reset_r      <= hot_reset_in;
      hot_reset_prev_r <= hot_reset_r;
      flr_r            <= flr_in;
      flr_prev_r       <= flr_r;
      was_up_r         <= was_up_r | link_up_r;
    end
  end

  // EVENTS PER SIDE
  // A hot reset or FLR of a side whose link was never up is only a function reset. A link that
  // falls was up one cycle earlier, which the previous copy already shows.
  logic   [SIDES-1:0] link_down;
  logic   [SIDES-1:0] hot_reset_rise;
  logic   [SIDES-1:0] flr_rise;
  event_e             side_code      [SIDES];
  logic   [SIDES-1:0] side_event;
  logic   [SIDES-1:0] side_link;
  logic   [SIDES-1:0] side_stall;
  logic               event_now;

  assign link_down      = link_up_prev_r & ~link_up_r;
  assign hot_reset_rise = was_up_r & hot_reset_r & ~hot_reset_prev_r;
  assign flr_rise       = was_up_r & flr_r & ~flr_prev_r;

  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      if (link_down[s]) begin
        side_code[s] = EVENT_LINK_DOWN;
      end else if (hot_reset_rise[s]) begin
        side_code[s] = EVENT_HOT_RESET;
      end else if (flr_rise[s]) begin
        side_code[s] = EVENT_FLR;
      end else if (init_flr_in[s]) begin
        side_code[s] = EVENT_INIT_FLR;
      end else if (stall_in[s]) begin
        side_code[s] = EVENT_STALL;
      end else begin
        side_code[s] = EVENT_NONE;
      end
      side_event[s] = (side_code[s] != EVENT_NONE);
      side_link[s]  = link_down[s] || hot_reset_rise[s];
      side_stall[s] = (side_code[s] == EVENT_STALL);
    end
  end

  assign event_now = |side_event;
  assign o_event_early = event_now;

  // FUNCTION RESET
  logic [RESET_COUNT_W-1:0] reset_count_r  [SIDES];
  logic [RESET_COUNT_W-1:0] reset_count_nxt[SIDES];
  logic [        SIDES-1:0] func_reset_r;
  logic [        SIDES-1:0] func_reset_nxt;
  logic [        SIDES-1:0] link_reset_r;
  logic [        SIDES-1:0] link_reset_nxt;

  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      if (init_flr_in[s] || stall_in[s]) begin
        reset_count_nxt[s] = RESET_COUNT_W'(FUNC_RESET_CYCLES);
      end else if (reset_count_r[s] != '0) begin
        reset_count_nxt[s] = reset_count_r[s] - 1'b1;
      end else begin
        reset_count_nxt[s] = '0;
      end
      link_reset_nxt[s] = !link_up_r[s] || hot_reset_r[s];
      func_reset_nxt[s] = link_reset_nxt[s] || flr_r[s] || (reset_count_nxt[s] != '0);
    end
  end

  // Both resets stay asserted from the global reset until the registered link state is seen
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      func_reset_r <= '1;
      link_reset_r <= '1;
      for (int s = 0; s < SIDES; s++) begin
        reset_count_r[s] <= '0;
      end
    end else begin
      func_reset_r <= func_reset_nxt;
      link_reset_r <= link_reset_nxt;
      for (int s = 0; s < SIDES; s++) begin
        reset_count_r[s] <= reset_count_nxt[s];
      end
    end
  end

  // FLUSH
  // The two idle cycles are counted from the cycle after the event pulse, because the units
  // report idle from their state before they have seen the event.
  logic [IDLE_RUN_W-1:0] idle_run_r;
  logic [IDLE_RUN_W-1:0] idle_run_nxt;
  logic                  flushed_r;
  logic                  event_r;

  always_comb begin
    if (event_now || event_r || !i_idle) begin
      idle_run_nxt = '0;
    end else if (idle_run_r == IDLE_RUN_DONE) begin
      idle_run_nxt = IDLE_RUN_DONE;
    end else begin
      idle_run_nxt = idle_run_r + 1'b1;
    end
  end

  // RECORDED HEADER
  function automatic tlp_hdr_t recorded_hdr(input tlp_hdr_t hdr);
    tlp_hdr_t result;
    result = hdr;
    if (hdr[0][31:29] inside {FMT_3DW, FMT_3DW_DATA}) begin
      result[3] = '0;
    end
    return result;
  endfunction

  // EVENTS AFTER A REGISTER WRITE
  // A write from cfg arrives WRITE_LAG cycles after RX took its last beat, so the event pulses of
  // the last WRITE_LAG cycles were acted on after it was taken (bit 0 is the previous cycle). A
  // clear keeps what such an event recorded, and the headers offered from its acted-on cycle on.
  logic     [WRITE_LAG-1:0] late_event_r;
  logic                     late_side_r    [  WRITE_LAG];
  event_e                   late_code_r    [  WRITE_LAG];
  logic     [WRITE_LAG-2:0] late_hdr_r;
  tlp_hdr_t                 late_hdr_data_r[WRITE_LAG-1];
  logic     [WRITE_LAG-1:0] after_event;
  logic                     offer_valid;
  tlp_hdr_t                 offer_hdr;
  logic                     event_side;
  event_e                   event_code;

  assign event_side  = side_event[SIDE_A_BIT] ? SIDE_A : SIDE_B;
  assign event_code  = side_event[SIDE_A_BIT] ? side_code[SIDE_A_BIT] : side_code[SIDE_B_BIT];
  assign offer_valid = i_a_hdr_valid || i_b_hdr_valid;
  assign offer_hdr   = i_a_hdr_valid ? recorded_hdr(i_a_hdr) : recorded_hdr(i_b_hdr);

  // Bit n is set by an event pulse n + 1 or more cycles ago
  always_comb begin
    for (int lag = 0; lag < WRITE_LAG; lag++) begin
      after_event[lag] = (late_event_r >> lag) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_event_r <= '0;
      late_hdr_r   <= '0;
    end else begin
      late_event_r <= {late_event_r[WRITE_LAG-2:0], event_now};
      late_hdr_r   <= {late_hdr_r[WRITE_LAG-3:0], offer_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    late_side_r[0]     <= event_side;
    late_code_r[0]     <= event_code;
    late_hdr_data_r[0] <= offer_hdr;
    for (int lag = 1; lag < WRITE_LAG; lag++) begin
      late_side_r[lag] <= late_side_r[lag-1];
      late_code_r[lag] <= late_code_r[lag-1];
    end
    for (int lag = 1; lag < WRITE_LAG - 1; lag++) begin
      late_hdr_data_r[lag] <= late_hdr_data_r[lag-1];
    end
  end

  // Oldest entries win
  logic     late_cause_valid;
  logic     late_cause_side;
  event_e   late_cause_code;
  logic     late_hdr_valid;
  tlp_hdr_t late_hdr;

  always_comb begin
    late_cause_valid = 1'b0;
    late_cause_side  = SIDE_A;
    late_cause_code  = EVENT_NONE;
    late_hdr_valid   = 1'b0;
    late_hdr         = '0;
    for (int lag = 0; lag < WRITE_LAG; lag++) begin
      if (late_event_r[lag]) begin
        late_cause_valid = 1'b1;
        late_cause_side  = late_side_r[lag];
        late_cause_code  = late_code_r[lag];
      end
    end
    for (int lag = 0; lag < WRITE_LAG - 1; lag++) begin
      if (late_hdr_r[lag] && after_event[lag+1]) begin
        late_hdr_valid = 1'b1;
        late_hdr       = late_hdr_data_r[lag];
      end
    end
  end

  // ARMED AND CONTAINED
  // An arm write taken before the cycle an event is acted on is lost, even when it arrives after
  // the event, and an arm write while armed does nothing
  logic             contained_r;
  logic             contained_nxt;
  logic [SIDES-1:0] armed_r;
  logic [SIDES-1:0] armed_nxt;
  logic             rearm_now;

  assign rearm_now = contained_r && (&armed_r) && !(|func_reset_r) && (&link_up_r) && flushed_r &&
      !event_now;

  always_comb begin
    contained_nxt = contained_r;
    armed_nxt     = armed_r;
    if (event_now) begin
      contained_nxt = 1'b1;
      armed_nxt     = '0;
    end else if (rearm_now) begin
      contained_nxt = 1'b0;
      armed_nxt     = '0;
    end else if (contained_r) begin
      armed_nxt = armed_r | (arm_in & {SIDES{!(|late_event_r)}});
    end
  end

  // PULSES
  logic [SIDES-1:0] fail_r;
  logic [SIDES-1:0] fail_link_r;
  logic [SIDES-1:0] fail_stall_r;
  logic             epoch_r;
  logic [SIDES-1:0] irq_r;
  logic [SIDES-1:0] irq_nxt;

  // Only a live side is interrupted, so an event that fails both sides raises nothing
  assign irq_nxt[SIDE_A_BIT] = side_event[SIDE_B_BIT] && !side_event[SIDE_A_BIT];
  assign irq_nxt[SIDE_B_BIT] = side_event[SIDE_A_BIT] && !side_event[SIDE_B_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_run_r   <= '0;
      flushed_r    <= 1'b0;
      contained_r  <= 1'b0;
      armed_r      <= '0;
      event_r      <= 1'b0;
      fail_r       <= '0;
      fail_link_r  <= '0;
      fail_stall_r <= '0;
      epoch_r      <= 1'b0;
      irq_r        <= '0;
    end else begin
      idle_run_r   <= idle_run_nxt;
      flushed_r    <= (idle_run_nxt == IDLE_RUN_DONE);
      contained_r  <= contained_nxt;
      armed_r      <= armed_nxt;
      event_r      <= event_now;
      fail_r       <= side_event;
      fail_link_r  <= side_event & side_link;
      fail_stall_r <= side_stall;
      epoch_r      <= event_now || rearm_now;
      irq_r        <= irq_nxt;
    end
  end

  // MICROSECOND TICK
  logic [US_COUNT_W-1:0] us_count_r;
  logic                  us_wrap;
  logic                  us_tick_r;

  assign us_wrap = (us_count_r == US_COUNT_W'(US_CYCLES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      us_count_r <= '0;
      us_tick_r  <= 1'b0;
    end else begin
      us_count_r <= us_wrap ? '0 : us_count_r + 1'b1;
      us_tick_r  <= us_wrap;
    end
  end

  // EVENT RECORD
  // A clear keeps the first event acted on after RX took it, with the first header from that
  // event on, and a header is taken only with an event. A clear and an event in one cycle leave
  // the event recorded, because the clear comes first. Side A goes before side B.
  logic     record_clear;
  logic     cause_valid_r;
  logic     cause_valid_nxt;
  logic     cause_side_r;
  logic     cause_side_nxt;
  event_e   cause_code_r;
  event_e   cause_code_nxt;
  logic     hdr_valid_r;
  logic     hdr_valid_nxt;
  tlp_hdr_t hdr_r;
  tlp_hdr_t hdr_nxt;

  assign record_clear = i_a_cause_clear || i_b_cause_clear;

  always_comb begin
    cause_valid_nxt = cause_valid_r;
    cause_side_nxt  = cause_side_r;
    cause_code_nxt  = cause_code_r;
    hdr_valid_nxt   = hdr_valid_r;
    hdr_nxt         = hdr_r;

    if (record_clear) begin
      cause_valid_nxt = late_cause_valid;
      cause_side_nxt  = late_cause_side;
      cause_code_nxt  = late_cause_code;
      hdr_valid_nxt   = late_hdr_valid;
      hdr_nxt         = late_hdr;
    end

    if (event_now && !cause_valid_nxt) begin
      cause_valid_nxt = 1'b1;
      cause_side_nxt  = event_side;
      cause_code_nxt  = event_code;
    end

    if (offer_valid && !hdr_valid_nxt && cause_valid_nxt) begin
      hdr_valid_nxt = 1'b1;
      hdr_nxt       = offer_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_valid_r <= 1'b0;
      cause_side_r  <= SIDE_A;
      cause_code_r  <= EVENT_NONE;
      hdr_valid_r   <= 1'b0;
      hdr_r         <= '0;
    end else begin
      cause_valid_r <= cause_valid_nxt;
      cause_side_r  <= cause_side_nxt;
      cause_code_r  <= cause_code_nxt;
      hdr_valid_r   <= hdr_valid_nxt;
      hdr_r         <= hdr_nxt;
    end
  end

  // CONT_DROPPED
  // The drop pulses are registered before the add, so the link-state inputs that gate them end
  // at flops. A clear discards the registered pulses, which belong to the cycle before it, and
  // drops in the cycle of a clear are counted after the clear, as for the WC counters. Drops
  // pulsed from the acted-on cycle of an event after the clear was taken are kept. A unit reports
  // idle only after its last drop, so the count is complete once the flush has finished.
  logic [DROP_SOURCES-1:0] drop_in;
  logic [DROP_SOURCES-1:0] drop_r;
  logic [      STEP_W-1:0] drop_step;
  logic [      STEP_W-1:0] late_step_r   [WRITE_LAG-2];
  logic [  LATE_SUM_W-1:0] late_sum;
  logic [     COUNTER_W:0] dropped_sum;
  logic [   COUNTER_W-1:0] dropped_r;
  logic [   COUNTER_W-1:0] dropped_nxt;
  logic                    dropped_clear;

  assign drop_in = {i_b_drop_egr, i_b_drop_rx, i_a_drop_egr, i_a_drop_rx};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else begin
      drop_r <= drop_in;
    end
  end

  assign drop_step = STEP_W'(drop_r[0]) + STEP_W'(drop_r[1]) + STEP_W'(drop_r[2]) +
      STEP_W'(drop_r[3]);
  assign dropped_clear = i_a_dropped_clear || i_b_dropped_clear;
  assign dropped_sum = {1'b0, dropped_r} + (COUNTER_W + 1)'(drop_step);

  // The registered pulses are one cycle older than the steps of the event history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lag = 0; lag < WRITE_LAG - 2; lag++) begin
        late_step_r[lag] <= '0;
      end
    end else begin
      late_step_r[0] <= drop_step;
      for (int lag = 1; lag < WRITE_LAG - 2; lag++) begin
        late_step_r[lag] <= late_step_r[lag-1];
      end
    end
  end

  always_comb begin
    late_sum = after_event[1] ? LATE_SUM_W'(drop_step) : '0;
    for (int lag = 0; lag < WRITE_LAG - 2; lag++) begin
      if (after_event[lag+2]) begin
        late_sum = late_sum + LATE_SUM_W'(late_step_r[lag]);
      end
    end
  end

  always_comb begin
    if (dropped_clear) begin
      dropped_nxt = COUNTER_W'(late_sum);
    end else if (dropped_sum[COUNTER_W]) begin
      dropped_nxt = '1;
    end else begin
      dropped_nxt = dropped_sum[COUNTER_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= '0;
    end else begin
      dropped_r <= dropped_nxt;
    end
  end

  // OUTPUTS
  always_comb begin
    o_status                              = '0;
    o_status[STATUS_CONTAINED]            = contained_r;
    o_status[STATUS_FLUSHED]              = flushed_r;
    o_status[STATUS_ARMED_LSB+:SIDES]     = armed_r;
    o_status[STATUS_RESET_LSB+:SIDES]     = func_reset_r;

    o_cause                               = '0;
    o_cause[CAUSE_VALID]                  = cause_valid_r;
    o_cause[CAUSE_HDR_VALID]              = hdr_valid_r;
    o_cause[CAUSE_SIDE]                   = cause_side_r;
    o_cause[CAUSE_CODE_LSB+:CAUSE_CODE_W] = cause_code_r;
  end

  assign o_a_func_reset = func_reset_r[SIDE_A_BIT];
  assign o_b_func_reset = func_reset_r[SIDE_B_BIT];
  assign o_a_link_reset = link_reset_r[SIDE_A_BIT];
  assign o_b_link_reset = link_reset_r[SIDE_B_BIT];
  assign o_event        = event_r;
  assign o_fail         = fail_r;
  assign o_fail_link    = fail_link_r;
  assign o_fail_stall   = fail_stall_r;
  assign o_epoch        = epoch_r;
  assign o_contained    = contained_r;
  assign o_a_irq        = irq_r[SIDE_A_BIT];
  assign o_b_irq        = irq_r[SIDE_B_BIT];
  assign o_us_tick      = us_tick_r;
  assign o_hdr          = hdr_r;
  assign o_dropped      = dropped_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        link_up_in,
        hot_reset_in,
        flr_in,
        init_flr_in,
        stall_in,
        arm_in,
        i_a_cause_clear,
        i_b_cause_clear,
        i_a_dropped_clear,
        i_b_dropped_clear,
        i_a_drop_rx,
        i_a_drop_egr,
        i_b_drop_rx,
        i_b_drop_egr,
        i_a_hdr_valid,
        i_b_hdr_valid,
        i_idle
      }
  ));

  a_fail_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event == (o_fail != '0));

  a_event_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event_early |=> o_event);

  a_fail_link_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fail_link & ~o_fail) == '0);

  a_fail_stall_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fail_stall & ~o_fail) == '0 && (o_fail_stall & o_fail_link) == '0);

  a_event_contains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_event |-> o_contained && o_epoch && armed_r == '0);

  a_event_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event |-> cause_valid_r);

  a_armed_only_contained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !contained_r |-> armed_r == '0);

  a_failed_side_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fail & ~func_reset_r) == '0);

  a_link_reset_in_func_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (link_reset_r & ~func_reset_r) == '0);

  a_rearm_conditions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      contained_r
  ) |-> $past(
      (&armed_r) && !(|func_reset_r) && (&link_up_r) && flushed_r
  ) && o_epoch && armed_r == '0);

  a_irq_live_side_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (irq_r != '0) |-> o_event && $onehot(
      o_fail
  ) && (irq_r == ~o_fail));

  a_flushed_after_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flushed_r |-> $past(
      i_idle, 1
  ) && $past(
      i_idle, 2
  ) && !$past(
      event_r, 1
  ) && !$past(
      event_r, 2
  ));

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    a_flr_reset_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        init_flr_in[s] || stall_in[s] |=> func_reset_r[s] [* FUNC_RESET_CYCLES]);
  end

  a_us_tick_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_us_tick |=> !o_us_tick [* (US_CYCLES - 1)] ##1 o_us_tick);

  a_cause_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cause_valid_r && !record_clear |=> cause_valid_r && $stable(
      cause_side_r
  ) && $stable(
      cause_code_r
  ));

  a_hdr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hdr_valid_r && !record_clear |=> hdr_valid_r && $stable(
      hdr_r
  ));

  a_hdr_with_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_valid_r |-> cause_valid_r);

  a_cause_code_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cause_valid_r |-> cause_code_r inside {EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR,
          EVENT_INIT_FLR, EVENT_STALL});

  a_dropped_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dropped_r == '1 && !dropped_clear |=> dropped_r == '1);

  // No drop pulse waits in its register while the flush reads as finished
  a_flushed_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flushed_r |-> drop_r == '0);

  a_dropped_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dropped_clear |=> dropped_r == COUNTER_W'($past(
      late_sum
  )));

  a_dropped_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !dropped_clear && dropped_r != '1 && !dropped_sum[COUNTER_W] |=>
      dropped_r == $past(
      dropped_r
  ) + COUNTER_W'($past(
      drop_step
  )));

  // A write taken before the cycle an event is acted on arms nothing after it, and a record
  // clear taken before that cycle leaves the event and its first header recorded
  for (genvar lag = 1; lag <= WRITE_LAG; lag++) begin : g_write_lag
    a_no_arm_from_before_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        event_now, lag
    ) |-> (armed_nxt & ~armed_r) == '0);

    a_clear_keeps_later_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) record_clear && $past(
        event_now, lag
    ) |=> cause_valid_r);

    a_clear_keeps_event_header :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        record_clear
    ) && $past(
        event_now, lag + 1
    ) && $past(
        offer_valid, lag
    ) |-> hdr_valid_r);
  end

  // A drop in the cycle of the clear is added one cycle later
  for (genvar lag = 2; lag <= WRITE_LAG; lag++) begin : g_drop_lag
    a_dropped_clear_keeps_event_drops :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        dropped_clear
    ) && $past(
        event_now, lag + 1
    ) && $past(
        drop_in, lag
    ) != '0 |-> dropped_r != '0);
  end
`endif

endmodule
