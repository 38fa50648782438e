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

  // TRACKED ITEM
  logic [COUNT_W-1:0] held;
  logic               tracked;
  logic [  WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] ahead;
  logic               at_head;
  logic               leaves;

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
      .o_start  (),
      .o_tracked(tracked),
      .o_data   (tracked_data),
      .o_ahead  (ahead),
      .o_at_head(at_head)
  );

  assign leaves = at_head && i_pop;

  // INPUT RULES
  // A push into a full FIFO needs a pop in the same cycle, and a pop needs an entry
  logic push_legal;
  logic pop_legal;

  assign push_legal = !i_push || (held != COUNT_W'(DEPTH)) || i_pop;
  assign pop_legal  = !i_pop || (held != '0);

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
      p_count : assert (i_count == held && i_free == COUNT_W'(DEPTH) - held);
      p_valid : assert (i_valid == (held != '0));
      p_full : assert (i_full == (held == COUNT_W'(DEPTH)));
      p_tracked_order : assert (!leaves || i_head == tracked_data);
      p_tracked_inside : assert (!tracked || ahead < held);
    end
  end
`else
  a_push_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_legal);

  a_pop_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_legal);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_count == held && i_free == COUNT_W'(DEPTH) - held);

  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid == (held != '0));

  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_full == (held == COUNT_W'(DEPTH)));

  a_tracked_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaves |-> i_head == tracked_data);

  a_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked |-> ahead < held);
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
