`timescale 1ps / 1ps

module tcn_gls_regfile #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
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

  // inputs are sampled 1 ps late, as in tcn_gls_ram
  logic wen_held;
  logic [$clog2(DEPTH)-1:0] waddr_held;
  logic [WIDTH-1:0] wdata_held;
  logic [WIDTH-1:0] wmask_held;
  logic ren_held;
  logic [$clog2(DEPTH)-1:0] raddr_held;

  assign #1 wen_held   = wen_in;
  assign #1 waddr_held = waddr_in;
  assign #1 wdata_held = wdata_in;
  assign #1 wmask_held = wmask_in;
  assign #1 ren_held   = ren_in;
  assign #1 raddr_held = raddr_in;

  always @(posedge wclk) begin
    if (wclk !== 1'b1 || ^wen_held === 1'bx) begin
      tb_gls.macro_unknown($sformatf("%m: write clock %b, write enable %b", wclk, wen_held));
    end else if (wen_held) begin
      if (^waddr_held === 1'bx) begin
        tb_gls.macro_unknown($sformatf("%m: write address %h", waddr_held));
      end else begin
        mem[waddr_held] <= (mem[waddr_held] & ~wmask_held) | (wdata_held & wmask_held);
      end
    end
  end

  // read data is unknown after any cycle without a read
  always @(posedge rclk) begin
    rdata_out <= 'x;
    if (rclk !== 1'b1 || ^ren_held === 1'bx) begin
      tb_gls.macro_unknown($sformatf("%m: read clock %b, read enable %b", rclk, ren_held));
    end else if (ren_held) begin
      if (^raddr_held === 1'bx) begin
        tb_gls.macro_unknown($sformatf("%m: read address %h", raddr_held));
      end else begin
        rdata_out <= mem[raddr_held];
      end
    end
  end

endmodule
