// Tracked-item order, loss and duplication checks for tnb_fifo, bound into every instance.
module tnb_fifo_props #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 32,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_data,
    input logic               i_pop,
    input logic               i_valid,
    input logic [  WIDTH-1:0] i_head,
    input logic               i_full,
    input logic [COUNT_W-1:0] i_count,
    input logic [COUNT_W-1:0] i_free
);

  // TRACK CHOICE
  // The prover picks the tracked push. Simulation tracks the next push whenever it is free.
  logic pick;

`ifdef FORMAL
  (* anyseq *) logic pick_any;
  assign pick = pick_any;
`else
  assign pick = 1'b1;
`endif

  // REFERENCE COUNT
  logic [COUNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // TRACKED ITEM
  // ahead_r counts the items that leave before the tracked one
  logic               tracked_r;
  logic [  WIDTH-1:0] tracked_data_r;
  logic [COUNT_W-1:0] ahead_r;
  logic               start;
  logic               leaves;

  assign start  = i_push && pick && !tracked_r;
  assign leaves = tracked_r && i_pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
      ahead_r   <= '0;
    end else if (start) begin
      tracked_r <= 1'b1;
      ahead_r   <= held_r - COUNT_W'(i_pop);
    end else if (leaves) begin
      tracked_r <= 1'b0;
    end else if (tracked_r && i_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      tracked_data_r <= i_data;
    end
  end

  // INPUT RULES
  // A push into a full FIFO needs a pop in the same cycle, and a pop needs an entry
  logic push_legal;
  logic pop_legal;

  assign push_legal = !i_push || (held_r != COUNT_W'(DEPTH)) || i_pop;
  assign pop_legal  = !i_pop || (held_r != '0);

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
  end

  always_comb begin
    if (i_rst_n) begin
      u_push_legal : assume (push_legal);
      u_pop_legal : assume (pop_legal);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_count : assert (i_count == held_r && i_free == COUNT_W'(DEPTH) - held_r);
      p_valid : assert (i_valid == (held_r != '0));
      p_full : assert (i_full == (held_r == COUNT_W'(DEPTH)));
      p_tracked_order : assert (!leaves || i_head == tracked_data_r);
      p_tracked_inside : assert (!tracked_r || ahead_r < held_r);
    end
  end
`else
  a_push_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_legal);

  a_pop_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_legal);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_count == held_r && i_free == COUNT_W'(DEPTH) - held_r);

  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid == (held_r != '0));

  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_full == (held_r == COUNT_W'(DEPTH)));

  a_tracked_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaves |-> i_head == tracked_data_r);

  a_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_r |-> ahead_r < held_r);
`endif

endmodule

bind tnb_fifo tnb_fifo_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_props (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_data (i_data),
    .i_pop  (i_pop),
    .i_valid(o_valid),
    .i_head (o_data),
    .i_full (o_full),
    .i_count(o_count),
    .i_free (o_free)
);
