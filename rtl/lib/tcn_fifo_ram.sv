module tcn_fifo_ram #(
    parameter  type         T      = logic             [7:0],
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // three output registers hide the read latency, so a stream leaves at one entry per cycle
  localparam int unsigned OutDepth = 3;
  localparam int unsigned SlotW = 2;

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] stored_q;
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic              read_pending_q;
  logic [ SlotW-1:0] out_head_q;
  logic [ SlotW-1:0] out_count_q;
  T                  out_entries    [OutDepth];

  logic              push;
  logic              pop;
  logic              out_room;
  logic              bypass;
  logic              ram_write;
  logic              ram_read;
  logic [ SlotW-1:0] read_slot;
  logic [ SlotW-1:0] bypass_slot;
  logic [ Width-1:0] read_data;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  function automatic logic [SlotW-1:0] slot(logic [SlotW-1:0] base, logic [SlotW-1:0] offset);
    logic [SlotW:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    return (sum >= (SlotW + 1)'(OutDepth)) ? SlotW'(sum - (SlotW + 1)'(OutDepth)) : SlotW'(sum);
  endfunction

  assign in_ready_o  = (count_q != CountW'(DEPTH));
  assign out_valid_o = (out_count_q != '0);
  assign out_data_o  = out_entries[out_head_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // an entry skips the RAM while the RAM holds no older one
  assign out_room    = ({1'b0, out_count_q} + {2'b0, read_pending_q}) < (SlotW + 1)'(OutDepth);
  assign bypass      = push && (stored_q == '0) && out_room;
  assign ram_write   = push && !bypass;
  assign ram_read    = (stored_q != '0) && out_room;

  // read data lands behind the current entries, a bypassed entry behind that
  assign read_slot   = slot(out_head_q, out_count_q);
  assign bypass_slot = slot(read_slot, SlotW'(read_pending_q));

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      stored_q       <= '0;
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      read_pending_q <= 1'b0;
      out_head_q     <= '0;
      out_count_q    <= '0;
    end else if (flush_i) begin
      count_q        <= '0;
      stored_q       <= '0;
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      read_pending_q <= 1'b0;
      out_head_q     <= '0;
      out_count_q    <= '0;
    end else begin
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (ram_write != ram_read) begin
        stored_q <= ram_write ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      if (ram_write) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (ram_read) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (ram_read || read_pending_q) begin
        read_pending_q <= ram_read;
      end
      if (pop) begin
        out_head_q <= slot(out_head_q, SlotW'(1));
      end
      if (read_pending_q || bypass || pop) begin
        out_count_q <= out_count_q + SlotW'(read_pending_q) + SlotW'(bypass) - SlotW'(pop);
      end
    end
  end

  // storage, in a macro even where flops would be allowed
  tcn_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(Width),
      .MACRO(1'b1),
      .READ_HOLD(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .wlane_i(1'b1),
      .waddr_i(write_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(read_data)
  );

  for (genvar s = 0; s < OutDepth; s++) begin : g_out
    T entry_q;

    always_ff @(posedge clk_i) begin
      if (read_pending_q && (read_slot == SlotW'(s))) begin
        entry_q <= T'(read_data);
      end else if (bypass && (bypass_slot == SlotW'(s))) begin
        entry_q <= in_data_i;
      end
    end

    assign out_entries[s] = entry_q;
  end

endmodule
