// Containment safety rules and the re-arm bound for tnb_cont, bound into the unit.
module tnb_cont_props #(
    parameter int REARM_BOUND = 17,  // quiet cycles after which both armed bits must have re-armed
    parameter int WRITE_LAG   = 5    // RX last beat of a register write to its pulse at the unit
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [ 1:0] i_link_up,      // bit 0 side A
    input logic [ 1:0] i_hot_reset,
    input logic [ 1:0] i_flr,
    input logic [ 1:0] i_init_flr,
    input logic [ 1:0] i_stall,
    input logic [ 1:0] i_arm,
    input logic [ 1:0] i_cause_clear,
    input logic        i_idle,
    input logic        i_event,
    input logic [ 1:0] i_fail,
    input logic        i_epoch,
    input logic        i_contained,
    input logic [31:0] i_status,
    input logic [31:0] i_cause
);

  localparam int STATUS_FLUSHED = 1;
  localparam int STATUS_ARMED_LSB = 2;
  localparam int STATUS_RESET_LSB = 4;
  localparam int CAUSE_VALID = 31;
  localparam int RUN_W = $clog2(REARM_BOUND + 1);
  localparam int HISTORY = 3;

  // STATUS FIELDS
  logic       flushed;
  logic [1:0] armed;
  logic [1:0] func_reset;

  assign flushed    = i_status[STATUS_FLUSHED];
  assign armed      = i_status[STATUS_ARMED_LSB+:2];
  assign func_reset = i_status[STATUS_RESET_LSB+:2];

  // HISTORY
  // Index 0 is the previous cycle. Entries count only after that many cycles out of reset.
  logic [  HISTORY-1:0][1:0] link_up_r;
  logic [  HISTORY-1:0]      out_of_reset_r;
  logic [          1:0]      idle_r;
  logic                      event_r;
  logic                      contained_r;
  logic [          1:0]      armed_r;
  logic [          1:0]      func_reset_r;
  logic                      flushed_r;
  logic [          1:0]      arm_r;
  logic                      cause_clear_r;
  logic [WRITE_LAG-1:0]      events_r;  // events of the last WRITE_LAG cycles, bit 0 the previous

  always_ff @(posedge i_clk) begin
    link_up_r     <= {link_up_r[HISTORY-2:0], i_link_up};
    idle_r        <= {idle_r[0], i_idle};
    event_r       <= i_event;
    contained_r   <= i_contained;
    armed_r       <= armed;
    func_reset_r  <= func_reset;
    flushed_r     <= flushed;
    arm_r         <= i_arm;
    if (!i_rst_n) begin
      out_of_reset_r <= '0;
      cause_clear_r  <= 1'b0;
      events_r       <= '0;
    end else begin
      out_of_reset_r <= {out_of_reset_r[HISTORY-2:0], 1'b1};
      cause_clear_r  <= (i_cause_clear != '0);
      events_r       <= {events_r[WRITE_LAG-2:0], i_event};
    end
  end

  // QUIET RUN
  // Cycles in a row that are contained with both sides armed, both links up, no reset
  // indication, no event source and the flush idle
  logic             quiet;
  logic [RUN_W-1:0] quiet_run_r;

  assign quiet = (&i_link_up) && (i_hot_reset == '0) && (i_flr == '0) && (i_init_flr == '0) &&
      (i_stall == '0) && i_idle && i_contained && (armed == 2'b11);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !quiet) begin
      quiet_run_r <= '0;
    end else if (quiet_run_r != RUN_W'(REARM_BOUND)) begin
      quiet_run_r <= quiet_run_r + 1'b1;
    end
  end

  // RULES
  logic rearmed;
  logic rearm_legal;
  logic event_contains;
  logic armed_contained;
  logic armed_by_write;
  logic armed_after_event;
  logic clear_keeps_event;
  logic flush_legal;
  logic link_down_event;
  logic rearm_in_bound;

  assign rearmed = out_of_reset_r[0] && contained_r && !i_contained;
  assign rearm_legal = (armed_r == 2'b11) && (func_reset_r == '0) && (&link_up_r[1]) &&
      flushed_r && !i_event && i_epoch && (armed == '0);
  assign event_contains = i_contained && (armed == '0) && (i_fail != '0);
  assign armed_contained = (armed == '0) || i_contained;
  assign armed_by_write = ((armed & ~armed_r) & ~(arm_r & {2{contained_r}})) == '0;
  assign flush_legal = idle_r[0] && idle_r[1] && !i_event && !event_r;

  // An arm write or record clear reaches the unit WRITE_LAG cycles after RX took it. An armed bit
  // rises one cycle later, so an event acted on in one of the last WRITE_LAG + 1 cycles came after
  // the write. A clear taken before an event leaves that event recorded.
  assign armed_after_event = ((armed & ~armed_r) == '0) || (!i_event && (events_r == '0));
  assign clear_keeps_event = !(cause_clear_r && (events_r != '0)) || i_cause[CAUSE_VALID];
  assign rearm_in_bound = (quiet_run_r != RUN_W'(REARM_BOUND));

  // A link that falls is an event of its side two cycles later
  always_comb begin
    link_down_event = 1'b1;
    for (int s = 0; s < 2; s++) begin
      if (out_of_reset_r[2] && link_up_r[2][s] && !link_up_r[1][s] && !(i_event && i_fail[s])) begin
        link_down_event = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Proofs start in reset
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  always_comb begin
    if (first_cycle_r) begin
      u_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      p_rearm_legal : assert (!rearmed || rearm_legal);
      p_event_contains : assert (!i_event || event_contains);
      p_armed_contained : assert (armed_contained);
      p_link_down_event : assert (link_down_event);
      p_rearm_in_bound : assert (rearm_in_bound);
    end
    if (i_rst_n && out_of_reset_r[0]) begin
      p_armed_by_write : assert (armed_by_write);
      p_armed_after_event : assert (armed_after_event);
      p_clear_keeps_event : assert (clear_keeps_event);
      p_flush_legal : assert (!flushed || flush_legal);
    end
  end
`else
  a_rearm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rearmed |-> rearm_legal);

  a_event_contains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event |-> event_contains);

  a_armed_contained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed_contained);

  a_link_down_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_down_event);

  a_rearm_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rearm_in_bound);

  a_armed_by_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r[0] |-> armed_by_write);

  a_armed_after_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r[0] |-> armed_after_event);

  a_clear_keeps_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r[0] |-> clear_keeps_event);

  a_flush_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset_r[0] && flushed |-> flush_legal);
`endif

endmodule

bind tnb_cont tnb_cont_props u_cont_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_link_up    ({i_b_link_up, i_a_link_up}),
    .i_hot_reset  ({i_b_hot_reset, i_a_hot_reset}),
    .i_flr        ({i_b_flr, i_a_flr}),
    .i_init_flr   ({i_b_init_flr, i_a_init_flr}),
    .i_stall      ({i_b_stall, i_a_stall}),
    .i_arm        ({i_b_arm, i_a_arm}),
    .i_cause_clear({i_b_cause_clear, i_a_cause_clear}),
    .i_idle       (i_idle),
    .i_event      (o_event),
    .i_fail       (o_fail),
    .i_epoch      (o_epoch),
    .i_contained  (o_contained),
    .i_status     (o_status),
    .i_cause      (o_cause)
);
