// behavioural stand-ins for the platform macros; read data is garbage after any cycle
// without a read, so a wrapper that does not hold its own data fails the comparison

module tb_fakeram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [((WIDTH+31)/32)*32-1:0] garbage;

  always @(negedge clk) begin
    for (int b = 0; b < WIDTH; b += 32) begin
      garbage[b+:32] = $urandom();
    end
  end

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= garbage[WIDTH-1:0];
    end
  end

endmodule

module tb_fakeregfile #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [((WIDTH+31)/32)*32-1:0] garbage;

  always @(negedge rclk) begin
    for (int b = 0; b < WIDTH; b += 32) begin
      garbage[b+:32] = $urandom();
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= garbage[WIDTH-1:0];
    end
  end

endmodule

`define TB_FAKERAM(NAME, WORDS, BITS, ADDR_BITS) \
module NAME ( \
    input  logic              clk, \
    input  logic              ce_in, \
    input  logic              we_in, \
    input  logic [ADDR_BITS-1:0] addr_in, \
    input  logic [   BITS-1:0] wd_in, \
    output logic [   BITS-1:0] rd_out \
); \
  tb_fakeram #(.DEPTH(WORDS), .WIDTH(BITS)) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define TB_FAKEREGFILE(NAME, WORDS, BITS, ADDR_BITS) \
module NAME ( \
    input  logic              wclk, \
    input  logic              wen_in, \
    input  logic [ADDR_BITS-1:0] waddr_in, \
    input  logic [   BITS-1:0] wdata_in, \
    input  logic [   BITS-1:0] wmask_in, \
    input  logic              rclk, \
    input  logic              ren_in, \
    input  logic [ADDR_BITS-1:0] raddr_in, \
    output logic [   BITS-1:0] rdata_out \
); \
  tb_fakeregfile #(.DEPTH(WORDS), .WIDTH(BITS)) u_model ( \
      .wclk     (wclk), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in), \
      .rclk     (rclk), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out) \
  ); \
endmodule

`TB_FAKERAM(fakeram7_2048x39, 2048, 39, 11)
`TB_FAKERAM(fakeram7_256x256, 256, 256, 8)
`TB_FAKERAM(fakeram7_64x256, 64, 256, 6)
`TB_FAKERAM(fakeram7_256x32, 256, 32, 8)
`TB_FAKERAM(fakeram7_256x34, 256, 34, 8)
`TB_FAKERAM(fakeram7_128x64, 128, 64, 7)
`TB_FAKERAM(fakeram7_64x21, 64, 21, 6)
`TB_FAKERAM(fakeram7_64x25, 64, 25, 6)
`TB_FAKERAM(fakeram7_64x28, 64, 28, 6)
`TB_FAKERAM(fakeram_256x128, 256, 128, 8)
`TB_FAKERAM(fakeram_256x64, 256, 64, 8)
`TB_FAKERAM(fakeram_512x8, 512, 8, 9)
`TB_FAKEREGFILE(fakeregfile_128x64, 128, 64, 7)
`TB_FAKEREGFILE(fakeregfile_64x64, 64, 64, 6)
`TB_FAKEREGFILE(fakeregfile_32x46, 32, 46, 5)
