// One-read one-write synchronous RAM wrapper with a behavioral model and an ASAP7 macro mapping.
module tnb_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef TNB_ASAP7_MACROS

  // MACRO TILES
  // The flow keeps arrays of up to 4,096 bits in flops
  localparam int FLOP_BITS_MAX = 4096;
  localparam bit IN_FLOPS = (DEPTH * WIDTH <= FLOP_BITS_MAX);
  localparam int TILE_W = 64;
  localparam int TILES = WIDTH / TILE_W;

  if (!IN_FLOPS && ((DEPTH != 128) || (WIDTH % TILE_W != 0))) begin : g_bad_shape
    $error("tnb_ram_1r1w: no ASAP7 macro for this shape");
  end

  if (IN_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_ren),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata[tile*TILE_W+:TILE_W]),
          .wclk     (i_clk),
          .wen_in   (i_wen),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata[tile*TILE_W+:TILE_W]),
          .wmask_in ({TILE_W{1'b1}})
      );
    end
  end

`else

  // BEHAVIORAL MODEL
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_wen) begin
      mem[i_waddr] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ren) begin
      rdata_r <= mem[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_known :
  assert property (@(posedge i_clk) i_wen |-> !$isunknown(i_waddr));

  a_raddr_known :
  assert property (@(posedge i_clk) i_ren |-> !$isunknown(i_raddr));

  // The macro gives no defined read data for an address written in the same cycle
  a_no_read_during_write :
  assert property (@(posedge i_clk) !(i_wen && i_ren && i_waddr == i_raddr));
`endif

endmodule
