module tcn_dn_row_port #(
    parameter int unsigned ADDR_W = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_address_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_address_i,
    output logic              request_o,
    output logic              write_o,
    output logic [ADDR_W-1:0] address_o
);

  // a write takes the port when both come in the same cycle
  logic              request_q;
  logic              write_q;
  logic [ADDR_W-1:0] address_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
      write_q   <= 1'b0;
    end else if (clear_i) begin
      request_q <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      request_q <= read_i || write_i;
      write_q   <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      address_q <= write_address_i;
    end else if (read_i) begin
      address_q <= read_address_i;
    end
  end

  assign request_o = request_q;
  assign write_o   = write_q;
  assign address_o = address_q;

endmodule
