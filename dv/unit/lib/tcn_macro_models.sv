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
