module tcn_dn_ram #(
    parameter  int unsigned DEPTH = 32,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic             read_i,
    input  logic [AddrW-1:0] read_address_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] write_address_i,
    input  logic [WIDTH-1:0] write_data_i,
    output logic [WIDTH-1:0] read_data_o,
    output logic             busy_o
);

  // requests are registered here so that each macro has its own drivers
  logic             read_q;
  logic             write_q;
  logic [AddrW-1:0] read_address_q;
  logic [AddrW-1:0] write_address_q;
  logic [WIDTH-1:0] write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      write_q <= 1'b0;
    end else if (clear_i) begin
      read_q  <= 1'b0;
      write_q <= 1'b0;
    end else begin
      read_q  <= read_i;
      write_q <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_address_q <= read_address_i;
    end
    if (write_i) begin
      write_address_q <= write_address_i;
      write_data_q    <= write_data_i;
    end
  end

  tcn_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(1'b1),
      .READ_HOLD(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write_q),
      .wlane_i(1'b1),
      .waddr_i(write_address_q),
      .wdata_i(write_data_q),
      .re_i   (read_q),
      .raddr_i(read_address_q),
      .rdata_o(read_data_o)
  );

  assign busy_o = read_q || write_q;

endmodule
