module tcn_sram_1r1w #(
    parameter  int unsigned DEPTH     = 256,
    parameter  int unsigned WIDTH     = 32,
    // write lanes of WIDTH / LANES bits, each with its own enable
    parameter  int unsigned LANES     = 1,
    // keep read data until the next read; without it the data is valid for one cycle
    parameter  bit          READ_HOLD = 1'b1,
    // the simulation model has one form for every mapping
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          MACRO     = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned AddrW     = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LaneW     = WIDTH / LANES
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [LANES-1:0] wlane_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q  [DEPTH];
  logic [WIDTH-1:0] read_q;

  initial begin
    if (WIDTH % LANES != 0) begin
      $fatal(1, "%m: WIDTH %0d is not a multiple of LANES %0d", WIDTH, LANES);
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (wlane_i[lane]) begin
          mem_q[waddr_i][lane*LaneW+:LaneW] <= wdata_i[lane*LaneW+:LaneW];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      read_q <= mem_q[raddr_i];
    end
  end

  // the macros leave a read of the word being written undefined, so every such read is an error
  always_ff @(posedge clk_i) begin
    assert (!(re_i && we_i && (|wlane_i) && (raddr_i == waddr_i)))
    else $error("%m: word %0d read in the cycle it is written", raddr_i);
  end

  // without the hold, data outside the cycle after a read is unknown
  if (READ_HOLD) begin : g_hold
    assign rdata_o = read_q;
  end else begin : g_no_hold
    logic read_valid_q;

    always_ff @(posedge clk_i) begin
      read_valid_q <= re_i;
    end

    assign rdata_o = read_valid_q ? read_q : 'x;
  end

endmodule
