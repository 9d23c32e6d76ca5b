// the platform's macro names, with the pins of their Liberty views, around a behavioural model
// that each testbench names

`ifndef TCN_RAM_MODEL
`define TCN_RAM_MODEL tb_fakeram
`endif
`ifndef TCN_REGFILE_MODEL
`define TCN_REGFILE_MODEL tb_fakeregfile
`endif

`define TCN_MACRO_RAM(NAME, WORDS, BITS, ADDR_BITS) \
module NAME ( \
    input  logic                 clk, \
    input  logic                 ce_in, \
    input  logic                 we_in, \
    input  logic [ADDR_BITS-1:0] addr_in, \
    input  logic [     BITS-1:0] wd_in, \
    output logic [     BITS-1:0] rd_out \
); \
  `TCN_RAM_MODEL #(.DEPTH(WORDS), .WIDTH(BITS)) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define TCN_MACRO_REGFILE(NAME, WORDS, BITS, ADDR_BITS) \
module NAME ( \
    input  logic                 wclk, \
    input  logic                 wen_in, \
    input  logic [ADDR_BITS-1:0] waddr_in, \
    input  logic [     BITS-1:0] wdata_in, \
    input  logic [     BITS-1:0] wmask_in, \
    input  logic                 rclk, \
    input  logic                 ren_in, \
    input  logic [ADDR_BITS-1:0] raddr_in, \
    output logic [     BITS-1:0] rdata_out \
); \
  `TCN_REGFILE_MODEL #(.DEPTH(WORDS), .WIDTH(BITS)) u_model ( \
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

`TCN_MACRO_RAM(fakeram7_2048x39, 2048, 39, 11)
`TCN_MACRO_RAM(fakeram7_256x256, 256, 256, 8)
`TCN_MACRO_RAM(fakeram7_64x256, 64, 256, 6)
`TCN_MACRO_RAM(fakeram7_256x32, 256, 32, 8)
`TCN_MACRO_RAM(fakeram7_256x34, 256, 34, 8)
`TCN_MACRO_RAM(fakeram7_128x64, 128, 64, 7)
`TCN_MACRO_RAM(fakeram7_64x21, 64, 21, 6)
`TCN_MACRO_RAM(fakeram7_64x25, 64, 25, 6)
`TCN_MACRO_RAM(fakeram7_64x28, 64, 28, 6)
`TCN_MACRO_RAM(fakeram_256x128, 256, 128, 8)
`TCN_MACRO_RAM(fakeram_256x64, 256, 64, 8)
`TCN_MACRO_RAM(fakeram_512x8, 512, 8, 9)
`TCN_MACRO_REGFILE(fakeregfile_128x64, 128, 64, 7)
`TCN_MACRO_REGFILE(fakeregfile_64x64, 64, 64, 6)
`TCN_MACRO_REGFILE(fakeregfile_32x46, 32, 46, 5)
