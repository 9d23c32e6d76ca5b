module tcn_ltm_rd
  import tcn_pkg::AXI_ID_W;
  import tcn_pkg::AXI_IDS;
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_LEN_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_MAX_BEATS;
  import tcn_pkg::BURST_LEN_W;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic halt_i,
    input logic flush_i,

    input  logic          pass_start_i,
    // only the read stream settings of the pass are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_ltm_pass_t pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          done_o,
    output logic          idle_o,

    output logic             [RD_STREAMS-1:0] beat_valid_o,
    input  logic             [RD_STREAMS-1:0] beat_ready_i,
    input  logic             [RD_STREAMS-1:0] beat_ready_shared_i,
    output tcn_ltm_rd_beat_t [RD_STREAMS-1:0] beat_o,

    output logic             err_valid_o,
    output tcn_ltm_axi_err_t err_o,
    output logic             proto_err_o,

    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o
);

  // A stream shared by two consumers takes the ready of either, which is formed here so that
  // no gate of the block top sits between two units.
  logic [RD_STREAMS-1:0] beat_ready;
  assign beat_ready = beat_ready_i | beat_ready_shared_i;

  localparam int unsigned CountW = BURST_LEN_W + 1;
  localparam int unsigned ReorderDepth = AXI_IDS * AXI_MAX_BEATS;
  localparam int unsigned ReorderAddrW = AXI_ID_W + BURST_LEN_W;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;

  // ids 0 to 7 belong to the raw stream, 8 to 11 and 12 to 15 to the two plane streams
  localparam int unsigned IdFirst[RD_STREAMS] = '{0, 8, 12};
  localparam int unsigned IdCount[RD_STREAMS] = '{8, 4, 4};

  function automatic logic [RD_STREAM_W-1:0] stream_of(logic [AXI_ID_W-1:0] id);
    logic [RD_STREAM_W-1:0] stream;
    stream = '0;
    for (int s = 1; s < RD_STREAMS; s++) begin
      if (32'(id) >= IdFirst[s]) begin
        stream = RD_STREAM_W'(s);
      end
    end
    return stream;
  endfunction

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [BURST_LEN_W-1:0] len;
    logic                   bottom;
    logic                   chunk_end;
    logic                   row_end;
    logic                   frame_end;
  } order_t;

  // clock gate
  logic gate_enable;
  logic clk_gated;
  logic unit_busy;

  assign gate_enable = unit_busy || flush_i;

  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  // address generators
  logic [RD_STREAMS-1:0]                  gen_valid;
  logic [RD_STREAMS-1:0]                  gen_ready;
  logic [RD_STREAMS-1:0][ AXI_ADDR_W-1:0] gen_addr;
  logic [RD_STREAMS-1:0][BURST_LEN_W-1:0] gen_len;
  logic [RD_STREAMS-1:0]                  gen_bottom;
  logic [RD_STREAMS-1:0]                  gen_chunk_end;
  logic [RD_STREAMS-1:0]                  gen_row_end;
  logic [RD_STREAMS-1:0]                  gen_frame_end;
  logic [RD_STREAMS-1:0]                  gen_used;
  logic [RD_STREAMS-1:0]                  gen_active;

  for (genvar s = 0; s < RD_STREAMS; s++) begin : g_gen
    tcn_ltm_rd_addr u_addr (
        .clk_i          (clk_gated),
        .rst_ni         (rst_ni),
        .flush_i        (flush_i),
        .start_i        (pass_start_i),
        .stream_i       (pass_i.rd[s]),
        .used_o         (gen_used[s]),
        .active_o       (gen_active[s]),
        .req_valid_o    (gen_valid[s]),
        .req_ready_i    (gen_ready[s]),
        .req_addr_o     (gen_addr[s]),
        .req_len_o      (gen_len[s]),
        .req_bottom_o   (gen_bottom[s]),
        .req_chunk_end_o(gen_chunk_end[s]),
        .req_row_end_o  (gen_row_end[s]),
        .req_frame_end_o(gen_frame_end[s])
    );
  end

  // id table
  logic [   AXI_IDS-1:0]                 allocated_q;
  logic [   AXI_IDS-1:0]                 open_q;
  logic [   AXI_IDS-1:0]                 returned_q;
  logic [   AXI_IDS-1:0]                 err_seen_q;
  logic [   AXI_IDS-1:0][    CountW-1:0] received_q;
  logic [   AXI_IDS-1:0][AXI_ADDR_W-1:0] burst_addr_q;

  // free id per stream, lowest first
  logic [RD_STREAMS-1:0]                 free_found;
  logic [RD_STREAMS-1:0][  AXI_ID_W-1:0] free_id;

  for (genvar s = 0; s < RD_STREAMS; s++) begin : g_free
    always_comb begin
      free_found[s] = 1'b0;
      free_id[s]    = '0;
      for (int i = IdFirst[s] + IdCount[s] - 1; i >= int'(IdFirst[s]); i--) begin
        if (!allocated_q[i]) begin
          free_found[s] = 1'b1;
          free_id[s]    = AXI_ID_W'(i);
        end
      end
    end
  end

  // address arbitration
  logic                   ar_valid_q;
  logic [   AXI_ID_W-1:0] ar_id_q;
  logic [ AXI_ADDR_W-1:0] ar_addr_q;
  logic [BURST_LEN_W-1:0] ar_len_q;
  logic [ RD_STREAMS-1:0] ar_request;
  logic [ RD_STREAMS-1:0] ar_grant;
  logic [RD_STREAM_W-1:0] ar_stream;
  logic [RD_STREAM_W-1:0] ar_turn_q;
  logic                   ar_slot_free;
  logic                   ar_handshake;
  logic                   issue;

  assign ar_slot_free = !ar_valid_q || m_axi_arready_i;
  assign ar_handshake = ar_valid_q && m_axi_arready_i;
  assign ar_request   = gen_valid & free_found & {RD_STREAMS{ar_slot_free && !halt_i}};
  assign issue        = (ar_request != '0);

  // round robin from the stream after the last one granted
  always_comb begin
    ar_grant  = '0;
    ar_stream = '0;
    for (int offset = RD_STREAMS; offset >= 1; offset--) begin
      int index;
      index = int'(ar_turn_q) + offset;
      if (index >= int'(RD_STREAMS)) begin
        index -= int'(RD_STREAMS);
      end
      if (ar_request[index]) begin
        ar_grant  = RD_STREAMS'(1) << index;
        ar_stream = RD_STREAM_W'(index);
      end
    end
  end

  assign gen_ready = ar_grant;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_turn_q  <= '0;
    end else if (flush_i) begin
      ar_valid_q <= 1'b0;
      ar_turn_q  <= '0;
    end else begin
      if (ar_slot_free) begin
        ar_valid_q <= issue;
      end
      if (issue) begin
        ar_turn_q <= ar_stream;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (issue) begin
      ar_id_q   <= free_id[ar_stream];
      ar_addr_q <= gen_addr[ar_stream];
      ar_len_q  <= gen_len[ar_stream];
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = ar_id_q;
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = AXI_LEN_W'(ar_len_q);
  assign m_axi_arsize_o  = AxiSize16;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arcache_o = AxiCacheModifiable;
  assign m_axi_arprot_o  = 3'b000;

  // read data channel
  logic r_beat;
  logic r_known;
  logic r_store;
  logic r_error;
  logic r_first_error;

  // the block top gates this ready with the reset, so it is low in reset and high in the
  // first cycle after
  assign m_axi_rready_o = 1'b1;
  assign r_beat         = m_axi_rvalid_i;
  assign r_known        = open_q[m_axi_rid_i];
  assign r_store        = r_beat && r_known && !received_q[m_axi_rid_i][BURST_LEN_W];
  assign r_error        = m_axi_rresp_i[1];
  assign r_first_error  = r_beat && r_known && r_error && !err_seen_q[m_axi_rid_i];

  // drain side
  logic   [ RD_STREAMS-1:0]                  head_valid;
  order_t [ RD_STREAMS-1:0]                  head;
  logic   [ RD_STREAMS-1:0]                  head_pop;
  logic   [ RD_STREAMS-1:0][BURST_LEN_W-1:0] position_q;
  logic   [ RD_STREAMS-1:0]                  drain_request;
  logic   [ RD_STREAMS-1:0]                  drain_grant;
  logic   [RD_STREAM_W-1:0]                  drain_stream;
  logic   [RD_STREAM_W-1:0]                  drain_turn_q;
  logic                                      drain;
  logic                                      drain_last;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
      open_q      <= '0;
      returned_q  <= '0;
      err_seen_q  <= '0;
      received_q  <= '0;
    end else if (flush_i) begin
      allocated_q <= '0;
      open_q      <= '0;
      returned_q  <= '0;
      err_seen_q  <= '0;
      received_q  <= '0;
    end else begin
      for (int s = 0; s < RD_STREAMS; s++) begin
        if (head_pop[s]) begin
          allocated_q[head[s].id] <= 1'b0;
        end
      end
      if (r_beat && r_known) begin
        if (r_store) begin
          received_q[m_axi_rid_i] <= received_q[m_axi_rid_i] + 1'b1;
        end
        if (r_error) begin
          err_seen_q[m_axi_rid_i] <= 1'b1;
        end
        if (m_axi_rlast_i) begin
          open_q[m_axi_rid_i]     <= 1'b0;
          returned_q[m_axi_rid_i] <= 1'b1;
        end
      end
      if (ar_handshake) begin
        open_q[ar_id_q] <= 1'b1;
      end
      if (issue) begin
        allocated_q[free_id[ar_stream]] <= 1'b1;
        returned_q[free_id[ar_stream]]  <= 1'b0;
        err_seen_q[free_id[ar_stream]]  <= 1'b0;
        received_q[free_id[ar_stream]]  <= '0;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (issue) begin
      burst_addr_q[free_id[ar_stream]] <= gen_addr[ar_stream];
    end
  end

  // reorder buffer, one slot of sixteen beats per id
  logic [ReorderAddrW-1:0] reorder_raddr;
  logic [  AXI_DATA_W-1:0] reorder_rdata;

  tcn_sram_1r1w #(
      .DEPTH    (ReorderDepth),
      .WIDTH    (AXI_DATA_W),
      .READ_HOLD(1'b0)
  ) u_reorder (
      .clk_i  (clk_gated),
      .we_i   (r_store),
      .wlane_i(1'b1),
      .waddr_i({m_axi_rid_i, received_q[m_axi_rid_i][BURST_LEN_W-1:0]}),
      .wdata_i(m_axi_rdata_i),
      .re_i   (drain),
      .raddr_i(reorder_raddr),
      .rdata_o(reorder_rdata)
  );

  // burst order per stream, one entry per id of the stream, so it never fills
  logic [RD_STREAMS-1:0] order_push;
  order_t order_in;

  assign order_in = '{
          id: free_id[ar_stream],
          len: gen_len[ar_stream],
          bottom: gen_bottom[ar_stream],
          chunk_end: gen_chunk_end[ar_stream],
          row_end: gen_row_end[ar_stream],
          frame_end: gen_frame_end[ar_stream]
      };

  assign order_push = ar_grant;

  // output queues
  logic             [ RD_STREAMS-1:0]                out_push;
  logic             [ RD_STREAMS-1:0][OutCountW-1:0] out_count;
  logic             [ RD_STREAMS-1:0]                out_credit;
  // reads are issued only with a free entry counted, so this ready is only watched by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic             [ RD_STREAMS-1:0]                out_ready;
  // verilator lint_on UNUSEDSIGNAL
  tcn_ltm_rd_beat_t                                  out_beat;

  logic                                              read_q;
  logic             [RD_STREAM_W-1:0]                read_stream_q;
  logic                                              read_bottom_q;
  logic                                              read_chunk_last_q;
  logic                                              read_row_last_q;
  logic                                              read_frame_last_q;

  for (genvar s = 0; s < RD_STREAMS; s++) begin : g_stream
    // verilator lint_off PINCONNECTEMPTY
    tcn_fifo #(
        .T    (order_t),
        .DEPTH(IdCount[s])
    ) u_order (
        .clk_i      (clk_gated),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (order_push[s]),
        .in_ready_o (),
        .in_data_i  (order_in),
        .out_valid_o(head_valid[s]),
        .out_ready_i(head_pop[s]),
        .out_data_o (head[s]),
        .count_o    ()
    );
    // verilator lint_on PINCONNECTEMPTY

    // a burst whose rlast came early drains as if complete, so a short response cannot
    // hang the stream
    assign drain_request[s] = head_valid[s] && (out_credit[s] || halt_i)
                              && ((received_q[head[s].id] > {1'b0, position_q[s]})
                                  || returned_q[head[s].id]);
    assign head_pop[s] = drain_grant[s] && (position_q[s] == head[s].len);

    assign out_credit[s] = (32'(out_count[s]) + 32'(read_q && (read_stream_q == RD_STREAM_W'(s))))
                           < OutDepth;
    // the controller drops halt in the cycle of its flush, when a word drained without credit
    // during the halt may still be on its way to the queue
    assign out_push[s] = read_q && (read_stream_q == RD_STREAM_W'(s)) && !halt_i && !flush_i;

    tcn_fifo #(
        .T    (tcn_ltm_rd_beat_t),
        .DEPTH(OutDepth)
    ) u_out (
        .clk_i      (clk_gated),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (out_push[s]),
        .in_ready_o (out_ready[s]),
        .in_data_i  (out_beat),
        .out_valid_o(beat_valid_o[s]),
        .out_ready_i(beat_ready[s]),
        .out_data_o (beat_o[s]),
        .count_o    (out_count[s])
    );
  end

  // drain arbitration, round robin like the address side
  always_comb begin
    drain_grant  = '0;
    drain_stream = '0;
    for (int offset = RD_STREAMS; offset >= 1; offset--) begin
      int index;
      index = int'(drain_turn_q) + offset;
      if (index >= int'(RD_STREAMS)) begin
        index -= int'(RD_STREAMS);
      end
      if (drain_request[index]) begin
        drain_grant  = RD_STREAMS'(1) << index;
        drain_stream = RD_STREAM_W'(index);
      end
    end
  end

  assign drain         = (drain_request != '0);
  assign drain_last    = (position_q[drain_stream] == head[drain_stream].len);
  assign reorder_raddr = {head[drain_stream].id, position_q[drain_stream]};

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q    <= '0;
      drain_turn_q  <= '0;
      read_q        <= 1'b0;
      read_stream_q <= '0;
    end else if (flush_i) begin
      position_q    <= '0;
      drain_turn_q  <= '0;
      read_q        <= 1'b0;
      read_stream_q <= '0;
    end else begin
      read_q <= drain;
      if (drain) begin
        drain_turn_q             <= drain_stream;
        read_stream_q            <= drain_stream;
        position_q[drain_stream] <= drain_last ? '0 : position_q[drain_stream] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (drain) begin
      read_bottom_q     <= head[drain_stream].bottom;
      read_chunk_last_q <= drain_last && head[drain_stream].chunk_end;
      read_row_last_q   <= drain_last && head[drain_stream].row_end;
      read_frame_last_q <= drain_last && head[drain_stream].frame_end;
    end
  end

  assign out_beat = '{
          data: reorder_rdata,
          bottom: read_bottom_q,
          chunk_last: read_chunk_last_q,
          row_last: read_row_last_q,
          frame_last: read_frame_last_q
      };

  // pass completion
  logic                  pass_active_q;
  logic [RD_STREAMS-1:0] finished_q;
  logic                  done_q;
  logic                  done_fire;

  assign done_fire = pass_active_q && (finished_q == '1);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q <= 1'b0;
      finished_q    <= '0;
      done_q        <= 1'b0;
    end else if (flush_i) begin
      pass_active_q <= 1'b0;
      finished_q    <= '0;
      done_q        <= 1'b0;
    end else begin
      done_q <= done_fire;
      if (pass_start_i) begin
        pass_active_q <= 1'b1;
      end else if (done_fire) begin
        pass_active_q <= 1'b0;
      end
      for (int s = 0; s < RD_STREAMS; s++) begin
        if (pass_start_i) begin
          finished_q[s] <= !gen_used[s];
        end else if (beat_valid_o[s] && beat_ready[s] && beat_o[s].frame_last) begin
          finished_q[s] <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;

  // errors
  logic             err_valid_q;
  tcn_ltm_axi_err_t err_q;
  logic             proto_err_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (flush_i) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= r_first_error;
    end
  end

  // the flush does not clear a stray report, so a beat taken in the flush cycle is counted
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q <= 1'b0;
    end else begin
      proto_err_q <= r_beat && !r_known;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (r_first_error) begin
      err_q <= '{
          write: 1'b0,
          resp: m_axi_rresp_i,
          addr: burst_addr_q[m_axi_rid_i],
          source: stream_of(m_axi_rid_i)
      };
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign proto_err_o = proto_err_q;

  // status
  assign idle_o = !ar_valid_q && (open_q == '0);

  assign unit_busy = pass_start_i || pass_active_q || (gen_active != '0) || ar_valid_q
                     || (allocated_q != '0) || read_q || (beat_valid_o != '0) || m_axi_rvalid_i
                     || done_q || err_valid_q || proto_err_q;

endmodule
