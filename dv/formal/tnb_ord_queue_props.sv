// Stamp order and entry order of tnb_ord_queue, bound into every instance.
module tnb_ord_queue_props
  import tnb_pkg::*;
#(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 32,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [ARRIVAL_W-1:0] i_retire_ptr,
    input logic                 i_push,
    input logic [    WIDTH-1:0] i_data,
    input logic                 i_bypass,
    input logic                 i_all_eligible,
    input logic                 i_shown,         // head offered to the egress
    input logic                 i_taken,         // head present in any form
    input logic [    WIDTH-1:0] i_head,
    input logic                 i_pop,
    input logic [  COUNT_W-1:0] i_count,
    input logic [    PTR_W-1:0] i_rd_ptr,        // internal, for the induction
    input logic [    PTR_W-1:0] i_wr_ptr,
    input logic [    DEPTH-1:0] i_eligible,
    input logic [    WIDTH-1:0] i_entry   [DEPTH]
);

  localparam int HALF = 2 ** (ARRIVAL_W - 1);

  // TRACKED ENTRY
  // steps_r counts the retire pointer steps still needed before the entry may be shown. A stamp
  // up to 63 numbers behind the pointer is already passed.
  logic [  COUNT_W-1:0] held;
  logic                 start;
  logic                 tracked;
  logic [    WIDTH-1:0] tracked_data;
  logic [  COUNT_W-1:0] ahead;
  logic                 at_head;

  tnb_track_props #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_push),
      .i_data   (i_data),
      .i_pop    (i_pop),
      .o_held   (held),
      .o_start  (start),
      .o_tracked(tracked),
      .o_data   (tracked_data),
      .o_ahead  (ahead),
      .o_at_head(at_head)
  );

  logic [ARRIVAL_W-1:0] push_distance;
  logic [ARRIVAL_W-1:0] steps_r;
  logic [ARRIVAL_W-1:0] retire_ptr_r;
  logic                 step;

  assign push_distance = i_data[ARRIVAL_W-1:0] - i_retire_ptr;
  assign step          = (i_retire_ptr != retire_ptr_r);

  always_ff @(posedge i_clk) begin
    retire_ptr_r <= i_retire_ptr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
    end else if (start) begin
      if (i_bypass || i_all_eligible || (push_distance >= ARRIVAL_W'(HALF))) begin
        steps_r <= '0;
      end else begin
        steps_r <= push_distance;
      end
    end else if (tracked) begin
      if (i_all_eligible) begin
        steps_r <= '0;
      end else if (step && (steps_r != '0)) begin
        steps_r <= steps_r - 1'b1;
      end
    end
  end

  // INPUT RULES
  // The retire pointer moves by at most one number a cycle, a pushed stamp is at most 63
  // numbers ahead of it and never more than 63 behind, pushes keep to the depth and pops take
  // a present head. The stamp of a bypass entry is never compared, so it may lie anywhere.
  logic [ARRIVAL_W-1:0] retire_move;
  logic                 inputs_legal;

  assign retire_move = i_retire_ptr - retire_ptr_r;
  assign inputs_legal = (retire_move <= ARRIVAL_W'(1))
      && (!i_push || i_bypass || (push_distance != ARRIVAL_W'(HALF)))
      && (!i_push || (held != COUNT_W'(DEPTH)) || i_pop) && (!i_pop || i_taken);

  // RULES
  logic order_kept;
  logic head_present;  // nothing shown from an empty queue, and a passed head is shown
  logic stamp_kept;

  assign order_kept   = !at_head || (i_head == tracked_data);
  assign head_present = (!i_taken || (held != '0)) && (!at_head || (steps_r != '0) || i_taken);
  assign stamp_kept   = !(at_head && i_shown && (steps_r != '0));

  // INDUCTION INVARIANTS
  // The tracked entry sits ahead slots behind the read pointer. Its eligible flag is clear
  // exactly while steps are left, and the steps are its stamp's distance from the pointer.
  logic [PTR_W-1:0] tracked_slot;
  logic             slot_kept;
  logic             pointers_kept;

  assign tracked_slot = PTR_W'(i_rd_ptr + PTR_W'(ahead));
  assign pointers_kept = (i_count == held) && (held <= COUNT_W'(DEPTH)) && (PTR_W'(i_wr_ptr - i_rd_ptr) == PTR_W'(held))
      && (!tracked || (ahead < held));
  assign slot_kept = !tracked || ((i_entry[tracked_slot] == tracked_data)
      && (i_eligible[tracked_slot] == (steps_r == '0)) && (steps_r < ARRIVAL_W'(HALF))
      && ((steps_r == '0)
      || (steps_r == ARRIVAL_W'(tracked_data[ARRIVAL_W-1:0] - retire_ptr_r))));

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
    if (i_rst_n && !first_cycle_r) begin
      u_inputs_legal : assume (inputs_legal);
    end
    if (i_rst_n) begin
      p_order_kept : assert (order_kept);
      p_head_present : assert (head_present);
      p_stamp_kept : assert (stamp_kept);
      h_pointers_kept : assert (pointers_kept);
      c_waited : cover (at_head && !i_shown && (steps_r != '0) && !i_all_eligible);
      c_shown_after_wait : cover (at_head && i_shown && i_pop && (retire_ptr_r == tracked_data[ARRIVAL_W-1:0]));
    end
    if (i_rst_n && !first_cycle_r) begin
      h_slot_kept : assert (slot_kept);
    end
  end
`else
  a_inputs_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> inputs_legal);

  a_order_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_kept);

  a_head_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_present);

  a_stamp_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stamp_kept);

  a_pointers_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pointers_kept);

  a_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> slot_kept);
`endif

endmodule

bind tnb_ord_queue tnb_ord_queue_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ord_queue_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_retire_ptr  (i_retire_ptr),
    .i_push        (i_push),
    .i_data        (i_data),
    .i_bypass      (i_bypass),
    .i_all_eligible(i_all_eligible),
    .i_shown       (o_valid),
    .i_taken       (o_valid || o_drop_valid || o_answer_valid),
    .i_head        (o_data),
    .i_pop         (i_pop),
    .i_count       (o_count),
    .i_rd_ptr      (rd_ptr),
    .i_wr_ptr      (wr_ptr),
    .i_eligible    (eligible_r),
    .i_entry       (entry_r)
);
