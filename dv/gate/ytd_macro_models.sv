// Behavioural models of the platform's RAM macros, for simulating a synthesized netlist.

// Single-port RAM. A read returns the word one cycle later and the output holds
// until the next read.
module ytd_fakeram_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
endmodule

// Register file with one read and one write port and a bit write mask. A read
// of the address written in the same cycle returns the old word.
module ytd_fakeregfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              wclk,
    input  logic              rclk,
    input  logic              wen_in,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
endmodule

// MACROS BY NAME
`define YTD_FAKERAM(name, depth, width) \
module name ( \
    input  logic                       clk, \
    input  logic                       ce_in, \
    input  logic                       we_in, \
    input  logic [$clog2(depth)-1:0]   addr_in, \
    input  logic [width-1:0]           wd_in, \
    output logic [width-1:0]           rd_out \
); \
  ytd_fakeram_model #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define YTD_FAKEREGFILE(name, depth, width) \
module name ( \
    input  logic                       wclk, \
    input  logic                       rclk, \
    input  logic                       wen_in, \
    input  logic                       ren_in, \
    input  logic [$clog2(depth)-1:0]   waddr_in, \
    input  logic [$clog2(depth)-1:0]   raddr_in, \
    input  logic [width-1:0]           wdata_in, \
    input  logic [width-1:0]           wmask_in, \
    output logic [width-1:0]           rdata_out \
); \
  ytd_fakeregfile_model #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .wclk     (wclk), \
      .rclk     (rclk), \
      .wen_in   (wen_in), \
      .ren_in   (ren_in), \
      .waddr_in (waddr_in), \
      .raddr_in (raddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in), \
      .rdata_out(rdata_out) \
  ); \
endmodule

`YTD_FAKERAM(fakeram7_2048x39, 2048, 39)
`YTD_FAKERAM(fakeram7_256x256, 256, 256)
`YTD_FAKERAM(fakeram_256x128, 256, 128)
`YTD_FAKERAM(fakeram_256x64, 256, 64)
`YTD_FAKERAM(fakeram7_256x34, 256, 34)
`YTD_FAKERAM(fakeram7_256x32, 256, 32)
`YTD_FAKERAM(fakeram7_128x64, 128, 64)
`YTD_FAKERAM(fakeram7_64x256, 64, 256)
`YTD_FAKERAM(fakeram7_64x28, 64, 28)
`YTD_FAKERAM(fakeram7_64x25, 64, 25)
`YTD_FAKERAM(fakeram7_64x21, 64, 21)
`YTD_FAKERAM(fakeram_64x22, 64, 22)
`YTD_FAKERAM(fakeram_64x20, 64, 20)
`YTD_FAKERAM(fakeram_32x46, 32, 46)
`YTD_FAKERAM(fakeram_512x8, 512, 8)
`YTD_FAKEREGFILE(fakeregfile_128x64, 128, 64)
`YTD_FAKEREGFILE(fakeregfile_64x64, 64, 64)
`YTD_FAKEREGFILE(fakeregfile_32x46, 32, 46)
