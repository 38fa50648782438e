// Flop queue whose head is offered once its ordering stamp is passed, with containment marks.
module tnb_ord_queue #(
    parameter  int WIDTH     = 32,                  // entry, stamp in its low ARRIVAL_W bits
    parameter  int DEPTH     = 32,
    parameter  bit MARKS     = 1'b0,                // drop and answer-only marks are kept
    parameter  int ARRIVAL_W = tnb_pkg::ARRIVAL_W,
    localparam int PTR_W     = $clog2(DEPTH),
    localparam int COUNT_W   = $clog2(DEPTH + 1)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [ARRIVAL_W-1:0] i_retire_ptr,    // oldest arrival number not retired
    input  logic                 i_push,
    input  logic [    WIDTH-1:0] i_data,
    input  logic                 i_bypass,        // eligible at once, whatever the stamp
    input  logic                 i_push_answer,   // pushed entry is answered only
    input  logic                 i_all_eligible,
    input  logic                 i_mark_drop,     // every entry, the pushed one included
    input  logic                 i_mark_answer,
    input  logic                 i_keep_head,     // head left unmarked
    output logic                 o_valid,         // head present, eligible and unmarked
    output logic                 o_drop_valid,    // head present and dropped
    output logic                 o_answer_valid,  // head present, answered only and not dropped
    output logic [    WIDTH-1:0] o_data,
    input  logic                 i_pop,
    output logic [  COUNT_W-1:0] o_count
);

  // A stamp is passed when the retire pointer is at or less than half the ring past it
  function automatic logic stamp_passed(input logic [ARRIVAL_W-1:0] retire_ptr,
                                        input logic [ARRIVAL_W-1:0] stamp);
    logic [ARRIVAL_W-1:0] distance;
    distance = retire_ptr - stamp;
    return !distance[ARRIVAL_W-1];
  endfunction

  // STORAGE
  logic [WIDTH-1:0] entry_r[DEPTH];
  logic [DEPTH-1:0] eligible_r;
  logic [DEPTH-1:0] eligible_nxt;
  logic [DEPTH-1:0] drop_r;
  logic [DEPTH-1:0] drop_nxt;
  logic [DEPTH-1:0] answer_r;
  logic [DEPTH-1:0] answer_nxt;
  logic [DEPTH-1:0] markable;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] count;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[wr_ptr] <= i_data;
    end
  end

  // ELIGIBLE FLAGS
  // Every slot is compared in every cycle. The retire pointer moves by at most one a
  // cycle, so a waiting entry sees the pointer reach its stamp and keeps the flag even
  // after the pointer has run half the ring or more past it. Slots without an entry
  // collect stale flags that the next push overwrites.
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (i_push && (wr_ptr == PTR_W'(slot))) begin
        eligible_nxt[slot] = i_bypass || i_all_eligible ||
            stamp_passed(i_retire_ptr, i_data[ARRIVAL_W-1:0]);
      end else begin
        eligible_nxt[slot] = eligible_r[slot] || i_all_eligible ||
            stamp_passed(i_retire_ptr, entry_r[slot][ARRIVAL_W-1:0]);
      end
    end
  end

  // CONTAINMENT MARKS
  // A push in the cycle of a mark came in before the event, so it is marked too. The kept
  // head is only ever a slot in use, since a pop in that cycle frees it anyway.
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      markable[slot] = !(i_keep_head && (rd_ptr == PTR_W'(slot)));
      if (i_push && (wr_ptr == PTR_W'(slot))) begin
        drop_nxt[slot]   = i_mark_drop;
        answer_nxt[slot] = i_push_answer || i_mark_answer;
      end else begin
        drop_nxt[slot]   = drop_r[slot] || (i_mark_drop && markable[slot]);
        answer_nxt[slot] = answer_r[slot] || (i_mark_answer && markable[slot]);
      end
    end

    if (!MARKS) begin
      drop_nxt   = '0;
      answer_nxt = '0;
    end
  end

  // POINTERS
  tnb_fifo_ptr #(
      .DEPTH(DEPTH)
  ) u_ptr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (i_push),
      .i_pop   (i_pop),
      .o_wr_ptr(wr_ptr),
      .o_rd_ptr(rd_ptr),
      .o_count (count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '0;
      drop_r     <= '0;
      answer_r   <= '0;
    end else begin
      eligible_r <= eligible_nxt;
      drop_r     <= drop_nxt;
      answer_r   <= answer_nxt;
    end
  end

  // HEAD
  logic present;

  assign present = (count != '0);
  assign o_valid = present && eligible_r[rd_ptr] && !drop_r[rd_ptr] && !answer_r[rd_ptr];
  assign o_drop_valid = present && drop_r[rd_ptr];
  assign o_answer_valid = present && answer_r[rd_ptr] && !drop_r[rd_ptr];
  assign o_data = entry_r[rd_ptr];
  assign o_count = count;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [DEPTH-1:0] occupied;
  logic [DEPTH-1:0] popped;
  logic [PTR_W-1:0] offset[DEPTH];
  logic [DEPTH-1:0] kept;  // head slot left unmarked and not popped

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      offset[slot]   = PTR_W'(PTR_W'(slot) - rd_ptr);
      occupied[slot] = (COUNT_W'(offset[slot]) < count);
      popped[slot]   = i_pop && (rd_ptr == PTR_W'(slot));
      kept[slot]     = !markable[slot] && !popped[slot] && occupied[slot];
    end
  end

  a_pop_only_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> o_valid || o_drop_valid || o_answer_valid);

  a_head_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_valid, o_drop_valid, o_answer_valid}
  ));

  // Marks stay until the pop, and a mark reaches every entry but the kept head
  a_marks_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((drop_r & occupied & ~popped) & ~drop_nxt) == '0
    && ((answer_r & occupied & ~popped) & ~answer_nxt) == '0);

  a_mark_drop_reaches_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mark_drop |=> ((occupied & ~$past(
      kept
  )) & ~drop_r) == '0);

  a_mark_answer_reaches_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mark_answer |=> ((occupied & ~$past(
      kept
  )) & ~(answer_r | drop_r)) == '0);

  a_all_eligible_reaches_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_all_eligible |=> (occupied & ~eligible_r) == '0);

  // An entry that has become eligible stays eligible until it is popped
  a_eligible_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((eligible_r & occupied & ~popped) & ~eligible_nxt) == '0);

  // The sticky flags rely on seeing every value of the retire pointer
  a_retire_ptr_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ARRIVAL_W'(i_retire_ptr - $past(
      i_retire_ptr
  )) <= ARRIVAL_W'(1));

  a_bypass_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && i_bypass |=> eligible_r[$past(
      wr_ptr
  )]);

  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
