module tcn_merge_out_fifo
  import tcn_pkg::*;
#(
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  tcn_px_beat_t              in_data_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output tcn_px_beat_t              out_data_o,
    output logic         [CountW-1:0] count_o
);

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] stored_q;
  logic read_q;
  logic [OutCountW-1:0] out_count_q;
  logic [OutCountW-1:0] out_kept;
  logic push;
  logic pop;
  logic read;
  tcn_px_beat_t read_data;
  tcn_px_beat_t [OutDepth-1:0] out_q;

  assign count_o = stored_q + CountW'(read_q) + CountW'(out_count_q);
  assign in_ready_o = (count_o < CountW'(DEPTH));
  assign out_valid_o = (out_count_q != '0);
  assign out_data_o = out_q[0];
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign out_kept = out_count_q - OutCountW'(pop);

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // read ahead while the output registers can take the word
  assign read = (stored_q != '0) &&
                ((OutCountW + 1)'(out_count_q) + (OutCountW + 1)'(read_q) <=
                 (OutCountW + 1)'(1) + (OutCountW + 1)'(pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      read_q      <= 1'b0;
      out_count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      read_q      <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (read) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (push != read) begin
        stored_q <= push ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      read_q      <= read;
      out_count_q <= out_kept + OutCountW'(read_q);
    end
  end

  tcn_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(tcn_px_beat_t)),
      .MACRO(1'b1),
      .READ_HOLD(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .wlane_i(1'b1),
      .waddr_i(write_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (read),
      .raddr_i(read_ptr_q),
      .rdata_o(read_data)
  );

  // output registers, entry 0 is the head
  always_ff @(posedge clk_i) begin
    if (read_q && (out_kept == '0)) begin
      out_q[0] <= read_data;
    end else if (pop) begin
      out_q[0] <= out_q[1];
    end
    if (read_q && (out_kept == OutCountW'(1))) begin
      out_q[1] <= read_data;
    end
  end

endmodule
