// Simulation models of the ASAP7 macros with the read behavior of the RAM wrappers' own models.

// RAM contents start unknown, like the flops of the cell models.
module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  reg [255:0] mem[0:255];
  reg [255:0] rd_r;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_r <= mem[addr_in];
    end
  end

  assign rd_out = rd_r;
endmodule

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  reg [255:0] mem[0:63];
  reg [255:0] rd_r;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_r <= mem[addr_in];
    end
  end

  assign rd_out = rd_r;
endmodule

module fakeram7_256x32 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [31:0] wd_in,
    output [31:0] rd_out
);
  reg [31:0] mem[0:255];
  reg [31:0] rd_r;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_r <= mem[addr_in];
    end
  end

  assign rd_out = rd_r;
endmodule

module fakeregfile_128x64 (
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
  reg [63:0] mem[0:127];
  reg [63:0] rdata_r;

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_r <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata_r;
endmodule
