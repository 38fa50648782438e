// One-port synchronous RAM wrapper with a behavioral model and an ASAP7 macro mapping.
module tnb_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef TNB_ASAP7_MACROS

  // MACRO TILES
  // The flow keeps arrays of up to 4,096 bits in flops. A 256-bit array of at most 64 words
  // takes the 64-word macro and leaves its upper words unused.
  localparam int FLOP_BITS_MAX = 4096;
  localparam bit IN_FLOPS = (DEPTH * WIDTH <= FLOP_BITS_MAX);
  localparam int TILE_W = (WIDTH % 256 == 0) ? 256 : 32;
  localparam int TILES = WIDTH / TILE_W;
  localparam int TILE_DEPTH = ((TILE_W == 256) && (DEPTH <= 64)) ? 64 : 256;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);

  if (!IN_FLOPS && ((DEPTH > 256) || (WIDTH % 32 != 0))) begin : g_bad_shape
    $error("tnb_ram_1p: no ASAP7 macro for this shape");
  end

  if (IN_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    logic [TILE_ADDR_W-1:0] tile_addr;

    assign tile_addr = TILE_ADDR_W'(i_addr);

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if ((TILE_W == 256) && (TILE_DEPTH == 64)) begin : g_short
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (i_wdata[tile*TILE_W+:TILE_W]),
            .rd_out (o_rdata[tile*TILE_W+:TILE_W])
        );
      end else if (TILE_W == 256) begin : g_wide
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (i_wdata[tile*TILE_W+:TILE_W]),
            .rd_out (o_rdata[tile*TILE_W+:TILE_W])
        );
      end else begin : g_narrow
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (i_ce),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (i_wdata[tile*TILE_W+:TILE_W]),
            .rd_out (o_rdata[tile*TILE_W+:TILE_W])
        );
      end
    end
  end

`else

  // BEHAVIORAL MODEL
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_ce) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end
      rdata_r <= mem[i_addr];
    end
  end

  assign o_rdata = rdata_r;

`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}));
`endif

endmodule
