module tcn_out_beat_fifo #(
    parameter  int unsigned WIDTH  = 145,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);

  logic [         AddrW-1:0] write_pointer_q;
  logic [         AddrW-1:0] read_pointer_q;
  logic [        CountW-1:0] stored_q;
  logic                      read_pending_q;
  logic                      push;
  logic                      read;
  logic [         WIDTH-1:0] read_data;
  logic [PrefetchCountW-1:0] prefetch_count;
  // reads are issued only with prefetch space, so this ready is only watched by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic                      prefetch_ready;
  // verilator lint_on UNUSEDSIGNAL

  assign in_ready_o = (stored_q != CountW'(DEPTH));
  assign push = in_valid_i && in_ready_o;

  // keep reads in flight within the prefetch space
  assign read = (stored_q != '0) && ((32'(prefetch_count) + 32'(read_pending_q)) < PrefetchDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
    end else if (flush_i) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
    end else begin
      if (push) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (read) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (push != read) begin
        stored_q <= push ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      if (read || read_pending_q) begin
        read_pending_q <= read;
      end
    end
  end

  tcn_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .READ_HOLD(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .wlane_i(1'b1),
      .waddr_i(write_pointer_q),
      .wdata_i(in_data_i),
      .re_i   (read),
      .raddr_i(read_pointer_q),
      .rdata_o(read_data)
  );

  tcn_fifo #(
      .T    (logic [WIDTH-1:0]),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (prefetch_ready),
      .in_data_i  (read_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (prefetch_count)
  );

endmodule
