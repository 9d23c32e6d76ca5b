module tcn_sram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    // the simulation model has one form for every mapping
    /* verilator lint_off UNUSEDPARAM */
    parameter bit MACRO = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // unknown controls
  always_ff @(posedge clk_i) begin
    assert (!$isunknown(req_i) && !(req_i && $isunknown({we_i, addr_i})))
    else $error("%m: request %b, write %b, address %h", req_i, we_i, addr_i);
  end

  // read data holds until the next read
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

endmodule
