// Flop queue whose head is offered only once its ordering stamp has been passed.
module tnb_ord_queue
  import tnb_pkg::*;
#(
    parameter  int WIDTH   = 32,                // entry, with the stamp in its low ARRIVAL_W bits
    parameter  int DEPTH   = 32,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [ARRIVAL_W-1:0] i_retire_ptr,  // oldest arrival number not retired
    input  logic                 i_push,
    input  logic [    WIDTH-1:0] i_data,
    input  logic                 i_bypass,      // eligible at once, whatever the stamp
    output logic                 o_valid,       // head present and eligible
    output logic [    WIDTH-1:0] o_data,
    input  logic                 i_pop,
    output logic [  COUNT_W-1:0] o_count
);

  // A stamp is passed when the retire pointer is at or up to 63 numbers past it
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
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[wr_ptr_r] <= i_data;
    end
  end

  // ELIGIBLE FLAGS
  // Every slot is compared in every cycle. The retire pointer moves by at most one a
  // cycle, so a waiting entry sees the pointer reach its stamp and keeps the flag even
  // after the pointer has run 64 or more numbers past it. Slots without an entry
  // collect stale flags that the next push overwrites.
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (i_push && (wr_ptr_r == PTR_W'(slot))) begin
        eligible_nxt[slot] = i_bypass || stamp_passed(i_retire_ptr, i_data[ARRIVAL_W-1:0]);
      end else begin
        eligible_nxt[slot] = eligible_r[slot] ||
            stamp_passed(i_retire_ptr, entry_r[slot][ARRIVAL_W-1:0]);
      end
    end
  end

  // POINTERS
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;

    if (i_push) begin
      wr_ptr_nxt = (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
    end

    if (i_pop) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
    end

    case ({
      i_push, i_pop
    })
      2'b10:   count_nxt = count_r + 1'b1;
      2'b01:   count_nxt = count_r - 1'b1;
      default: count_nxt = count_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      count_r    <= '0;
      eligible_r <= '0;
    end else begin
      wr_ptr_r   <= wr_ptr_nxt;
      rd_ptr_r   <= rd_ptr_nxt;
      count_r    <= count_nxt;
      eligible_r <= eligible_nxt;
    end
  end

  // HEAD
  assign o_valid = (count_r != '0) && eligible_r[rd_ptr_r];
  assign o_data  = entry_r[rd_ptr_r];
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [DEPTH-1:0] occupied;
  logic [DEPTH-1:0] popped;
  logic [PTR_W-1:0] offset[DEPTH];

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      offset[slot]   = PTR_W'(PTR_W'(slot) - rd_ptr_r);
      occupied[slot] = (COUNT_W'(offset[slot]) < count_r);
      popped[slot]   = i_pop && (rd_ptr_r == PTR_W'(slot));
    end
  end

  a_pop_only_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (count_r != COUNT_W'(DEPTH)) || i_pop);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(wr_ptr_r - rd_ptr_r) == count_r[PTR_W-1:0]);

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
      wr_ptr_r
  )]);

  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
