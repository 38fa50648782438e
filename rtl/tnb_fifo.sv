// Flop FIFO with the head visible at the output.
module tnb_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 32,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count,
    output logic [COUNT_W-1:0] o_free
);

  // STORAGE
  logic [  WIDTH-1:0] entry_r[DEPTH];
  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] count;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[wr_ptr] <= i_data;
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

  assign o_valid = (count != '0);
  assign o_data  = entry_r[rd_ptr];
  assign o_full  = (count == COUNT_W'(DEPTH));
  assign o_count = count;
  assign o_free  = COUNT_W'(DEPTH) - count;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
`endif

endmodule
