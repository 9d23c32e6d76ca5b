module tcn_out_beat_fifo_formal (
    input logic clk_i,

    // free inputs chosen by the solver
    input logic       flush_i,
    input logic       in_valid_i,
    input logic [0:0] in_data_i,
    input logic       out_ready_i,
    input logic [7:0] watched_i
);

  localparam int unsigned Depth = 64;
  localparam int unsigned PrefetchDepth = 4;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // design under test
  logic       in_ready;
  logic       out_valid;
  logic [0:0] out_data;

  tcn_out_beat_fifo #(
      .WIDTH(1),
      .DEPTH(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // one watched beat, numbered from the last flush; any number may be watched
  logic [7:0] watched;
  logic [7:0] pushed_q;
  logic [7:0] popped_q;
  logic [7:0] held;
  logic       tracked_q;
  logic [0:0] tracked_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched <= watched_i;
    end
  end

  assign held = pushed_q - popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q  <= '0;
      popped_q  <= '0;
      tracked_q <= 1'b0;
    end else if (flush_i) begin
      pushed_q  <= '0;
      popped_q  <= '0;
      tracked_q <= 1'b0;
    end else begin
      pushed_q <= pushed_q + 8'(push);
      popped_q <= popped_q + 8'(pop);
      if (push && pushed_q == watched) begin
        tracked_q <= 1'b1;
      end else if (pop && popped_q == watched) begin
        tracked_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && pushed_q == watched) begin
      tracked_data_q <= in_data_i;
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      // beats leave in the order they were taken, with their own data
      if (out_valid) begin
        assert (held != '0);
      end
      if (pop && popped_q == watched) begin
        assert (tracked_q && out_data == tracked_data_q);
      end

      // a beat is taken while fewer than 64 are held, or 64 with one being handed out
      if (32'(held) < Depth || (32'(held) == Depth && out_valid)) begin
        assert (in_ready);
      end
    end
  end

  // lemmas on the buffer state, so that the proof closes by induction
  logic [7:0] offset;
  logic [7:0] prefetched;
  logic [7:0] in_flight;

  assign offset     = watched - popped_q;
  assign prefetched = 8'(u_dut.u_prefetch.count_q);
  assign in_flight  = prefetched + 8'(u_dut.read_pending_q);

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.stored_q <= 7'(Depth));
      assert (32'(u_dut.u_prefetch.count_q) + 32'(u_dut.read_pending_q) <= PrefetchDepth);
      assert (held == 8'(u_dut.stored_q) + in_flight);
      assert (u_dut.write_pointer_q == 6'(pushed_q));
      assert (u_dut.read_pointer_q == 6'(popped_q + in_flight));
      assert (u_dut.u_prefetch.rd_ptr_q == 2'(popped_q));
      assert (u_dut.u_prefetch.wr_ptr_q == 2'(popped_q + prefetched));
      if (u_dut.read_pending_q) begin
        assert (u_dut.u_ram.g_no_hold.read_valid_q);
      end
      assert (tracked_q == (offset < held));
      if (tracked_q && offset < prefetched) begin
        assert (u_dut.u_prefetch.mem_q[2'(watched)] == tracked_data_q);
      end
      if (tracked_q && offset == prefetched && u_dut.read_pending_q) begin
        assert (u_dut.u_ram.read_q == tracked_data_q);
      end
      if (tracked_q && offset >= in_flight) begin
        assert (u_dut.u_ram.mem_q[6'(watched)] == tracked_data_q);
      end
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (pop && popped_q == watched && watched == 8'd6);
      cover (u_dut.read_pending_q && u_dut.u_prefetch.count_q == 3'd3 && u_dut.stored_q != '0);
      cover (flush_i && held != '0);
    end
  end

endmodule
