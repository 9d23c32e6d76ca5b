`timescale 1ps / 1ps

module tcn_gls_ram #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The inputs are sampled 1 ps late, so that a flop that switches in the same time step as the
  // clock edge cannot race the macro. In a zero-delay netlist they hold the value they had before
  // the edge.
  logic ce_held;
  logic we_held;
  logic [$clog2(DEPTH)-1:0] addr_held;
  logic [WIDTH-1:0] wd_held;

  assign #1 ce_held   = ce_in;
  assign #1 we_held   = we_in;
  assign #1 addr_held = addr_in;
  assign #1 wd_held   = wd_in;

  // read data is unknown after any cycle without a read
  always @(posedge clk) begin
    rd_out <= 'x;
    if (clk !== 1'b1 || ^ce_held === 1'bx) begin
      tb_gls.macro_unknown($sformatf("%m: clock %b, chip enable %b", clk, ce_held));
    end else if (ce_held) begin
      if (^{we_held, addr_held} === 1'bx) begin
        tb_gls.macro_unknown($sformatf("%m: write enable %b, address %h", we_held, addr_held));
      end else if (we_held) begin
        mem[addr_held] <= wd_held;
      end else begin
        rd_out <= mem[addr_held];
      end
    end
  end

endmodule
