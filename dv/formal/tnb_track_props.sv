// One tracked entry and a reference count of a queue, for the queue property modules.
module tnb_track_props #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 32,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [COUNT_W-1:0] o_held,     // entries pushed and not popped
    output logic               o_start,    // this push is tracked
    output logic               o_tracked,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_ahead,    // entries that leave before the tracked one
    output logic               o_at_head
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

  // TRACKED ENTRY
  logic               tracked_r;
  logic [  WIDTH-1:0] data_r;
  logic [COUNT_W-1:0] ahead_r;
  logic               start;
  logic               at_head;

  assign start   = i_push && pick && !tracked_r;
  assign at_head = tracked_r && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
      ahead_r   <= '0;
    end else if (start) begin
      tracked_r <= 1'b1;
      ahead_r   <= held_r - COUNT_W'(i_pop);
    end else if (at_head && i_pop) begin
      tracked_r <= 1'b0;
    end else if (tracked_r && i_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      data_r <= i_data;
    end
  end

  assign o_held    = held_r;
  assign o_start   = start;
  assign o_tracked = tracked_r;
  assign o_data    = data_r;
  assign o_ahead   = ahead_r;
  assign o_at_head = at_head;

endmodule
