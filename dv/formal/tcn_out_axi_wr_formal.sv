module tcn_out_axi_wr_formal
  import tcn_pkg::*;
#(
    // with 1 or 16, every burst has that many beats and the writer runs flat out
    // with no response, to reach sixteen IDs outstanding or a full burst
    parameter int unsigned FLAT_OUT_BEATS = 0
) (
    input logic clk_i,

    // free inputs chosen by the solver
    input logic                   halt_i,
    input logic                   flush_i,
    input logic                   grant_i,
    input logic [BURST_LEN_W-1:0] grant_len_i,
    input logic [            3:0] grant_addr_i,
    input logic [      TAG_W-1:0] grant_tag_i,
    input logic                   grant_ingress_i,
    input logic                   beat_valid_i,
    input logic                   awready_i,
    input logic                   wready_i,
    input logic                   bvalid_i,
    input logic [   AXI_ID_W-1:0] bid_i,
    input logic [            1:0] bresp_i
);

  localparam int unsigned BufferBeats = 64;
  localparam int unsigned QueueBursts = 8;
  localparam int unsigned OrderDepth = AXI_IDS;
  localparam int unsigned OrderW = $clog2(OrderDepth);
  localparam int unsigned SeqDepth = 32;
  localparam int unsigned SeqW = $clog2(SeqDepth);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // design under test
  logic                           ready;
  logic                           reserve;
  logic                           beat_push;
  tcn_wdat_t                      beat;
  logic                           burst_push;
  logic                           complete_valid;
  tcn_client_e                    complete_client;
  logic         [      TAG_W-1:0] complete_tag;
  logic                           err_valid;
  tcn_axi_err_t                   err;
  logic                           proto_err;
  logic                           idle;
  logic         [   AXI_ID_W-1:0] awid;
  logic         [ AXI_ADDR_W-1:0] awaddr;
  logic         [  AXI_LEN_W-1:0] awlen;
  logic         [            2:0] awsize;
  logic         [            1:0] awburst;
  logic         [            3:0] awcache;
  logic         [            2:0] awprot;
  logic                           awvalid;
  logic         [ AXI_DATA_W-1:0] wdata;
  logic         [ AXI_STRB_W-1:0] wstrb;
  logic                           wlast;
  logic                           wvalid;
  logic                           bready;

  // client, one burst at a time as in the writer arbiter
  logic                           busy_q;
  logic                           drop_q;
  logic         [BURST_LEN_W-1:0] len_q;
  logic         [BURST_LEN_W-1:0] count_q;
  logic         [ AXI_ADDR_W-1:0] addr_q;
  logic         [      TAG_W-1:0] tag_q;
  tcn_client_e                    client_q;
  logic                           grant;
  logic                           beat_take;
  logic                           beat_last;
  logic                           dropping;

  assign grant      = grant_i && !busy_q && (ready || halt_i);
  assign beat_take  = busy_q && beat_valid_i;
  assign beat_last  = (count_q == len_q);
  assign dropping   = drop_q || halt_i;
  assign reserve    = grant && !halt_i;
  assign beat_push  = beat_take && !dropping;
  assign burst_push = beat_take && beat_last && !dropping;
  // data and strobes are held at zero so the buffer reduces to its last flags
  assign beat       = '{data: '0, strb: '0, last: beat_last};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      drop_q <= 1'b0;
    end else if (flush_i) begin
      busy_q <= 1'b0;
      drop_q <= 1'b0;
    end else if (grant) begin
      busy_q <= 1'b1;
      drop_q <= halt_i;
    end else if (beat_take) begin
      busy_q <= !beat_last;
      drop_q <= dropping && !beat_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      len_q    <= grant_len_i;
      addr_q   <= AXI_ADDR_W'({grant_addr_i, 4'h0});
      tag_q    <= grant_tag_i;
      client_q <= grant_ingress_i ? CLIENT_INGRESS : CLIENT_OUTPUT;
      count_q  <= '0;
    end else if (beat_take) begin
      count_q <= count_q + 1'b1;
    end
  end

  tcn_out_axi_wr #(
      .BUFFER_BEATS(BufferBeats),
      .QUEUE_BURSTS(QueueBursts)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .halt_i           (halt_i),
      .flush_i          (flush_i),
      .ready_o          (ready),
      .reserve_i        (reserve),
      .reserve_len_i    (grant_len_i),
      .beat_valid_i     (beat_push),
      .beat_i           (beat),
      .burst_valid_i    (burst_push),
      .burst_addr_i     (addr_q),
      .burst_len_i      (len_q),
      .burst_client_i   (client_q),
      .burst_tag_i      (tag_q),
      .complete_valid_o (complete_valid),
      .complete_client_o(complete_client),
      .complete_tag_o   (complete_tag),
      .err_valid_o      (err_valid),
      .err_o            (err),
      .proto_err_o      (proto_err),
      .idle_o           (idle),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awcache_o  (awcache),
      .m_axi_awprot_o   (awprot),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready_i),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready_i),
      .m_axi_bid_i      (bid_i),
      .m_axi_bresp_i    (bresp_i),
      .m_axi_bvalid_i   (bvalid_i),
      .m_axi_bready_o   (bready)
  );

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = awvalid && awready_i;
  assign w_fire  = wvalid && wready_i;
  assign b_fire  = bvalid_i && bready;

  // bursts queued by the client, in order
  logic        [ AXI_ADDR_W-1:0] queued_addr_q  [OrderDepth];
  logic        [BURST_LEN_W-1:0] queued_len_q   [OrderDepth];
  logic        [      TAG_W-1:0] queued_tag_q   [OrderDepth];
  tcn_client_e                   queued_client_q[OrderDepth];
  logic        [     OrderW-1:0] queued_head_q;
  logic        [     OrderW-1:0] queued_tail_q;
  logic        [       OrderW:0] queued_count_q;

  // AW handshakes still owed W beats, in order
  logic        [BURST_LEN_W-1:0] owed_len_q     [OrderDepth];
  logic        [     OrderW-1:0] owed_head_q;
  logic        [     OrderW-1:0] owed_tail_q;
  logic        [       OrderW:0] owed_count_q;
  logic        [BURST_LEN_W-1:0] beat_index_q;
  logic                          w_burst_done;

  assign w_burst_done = w_fire && wlast;

  // per id state of the slave
  logic        [ AXI_IDS-1:0] issued_q;
  logic        [ AXI_IDS-1:0] data_done_q;
  logic        [   TAG_W-1:0] id_tag_q    [   AXI_IDS];
  tcn_client_e                id_client_q [   AXI_IDS];
  logic        [AXI_ID_W-1:0] owed_id_q   [OrderDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_head_q  <= '0;
      queued_tail_q  <= '0;
      queued_count_q <= '0;
      owed_head_q    <= '0;
      owed_tail_q    <= '0;
      owed_count_q   <= '0;
      beat_index_q   <= '0;
      issued_q       <= '0;
      data_done_q    <= '0;
    end else if (flush_i) begin
      queued_head_q  <= '0;
      queued_tail_q  <= '0;
      queued_count_q <= '0;
    end else begin
      if (burst_push) begin
        queued_addr_q[queued_tail_q]   <= addr_q;
        queued_len_q[queued_tail_q]    <= len_q;
        queued_tag_q[queued_tail_q]    <= tag_q;
        queued_client_q[queued_tail_q] <= client_q;
        queued_tail_q                  <= queued_tail_q + 1'b1;
      end
      if (aw_fire) begin
        queued_head_q <= queued_head_q + 1'b1;
        owed_len_q[owed_tail_q] <= BURST_LEN_W'(awlen);
        owed_id_q[owed_tail_q] <= awid;
        owed_tail_q <= owed_tail_q + 1'b1;
        id_tag_q[awid] <= queued_tag_q[queued_head_q];
        id_client_q[awid] <= queued_client_q[queued_head_q];
      end
      queued_count_q <= queued_count_q + (OrderW + 1)'(burst_push) - (OrderW + 1)'(aw_fire);

      if (w_fire) begin
        beat_index_q <= wlast ? '0 : beat_index_q + 1'b1;
      end
      if (w_burst_done) begin
        owed_head_q <= owed_head_q + 1'b1;
      end
      owed_count_q <= owed_count_q + (OrderW + 1)'(aw_fire) - (OrderW + 1)'(w_burst_done);

      for (int id = 0; id < AXI_IDS; id++) begin
        if (aw_fire && awid == AXI_ID_W'(id)) begin
          issued_q[id]    <= 1'b1;
          data_done_q[id] <= 1'b0;
        end else if (b_fire && bid_i == AXI_ID_W'(id) && issued_q[id]) begin
          issued_q[id]    <= 1'b0;
          data_done_q[id] <= 1'b0;
        end else if (w_burst_done && owed_id_q[owed_head_q] == AXI_ID_W'(id)) begin
          data_done_q[id] <= 1'b1;
        end
      end
    end
  end

  // environment
  logic halt_q;
  logic flush_q;
  logic idle_q;
  logic awvalid_q;

  always_ff @(posedge clk_i) begin
    halt_q    <= halt_i;
    flush_q   <= flush_i;
    idle_q    <= idle;
    awvalid_q <= awvalid;
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!halt_i && !flush_i);
    end

    // a halt lasts until the flush, which comes while the writer is idle or, as the job
    // controller flushes, in the cycle after a halt cycle in which it was idle
    if (rst_ni && started_q && halt_q && !flush_q) begin
      assume (halt_i);
    end
    if (flush_i) begin
      assume (halt_i && (idle || (halt_q && idle_q)));
    end

    // a response only for a burst whose data is all accepted, or a stray one for a free id
    if (bvalid_i) begin
      assume ((issued_q[bid_i] && data_done_q[bid_i]) || (!issued_q[bid_i] && !(aw_fire && awid == bid_i)));
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      // ready out of reset
      assert (bready);

      // aw in queue order, never on an outstanding id
      if (aw_fire) begin
        assert (!issued_q[awid]);
        assert (queued_count_q != '0);
        assert (awaddr == queued_addr_q[queued_head_q]);
        assert (awlen == AXI_LEN_W'(queued_len_q[queued_head_q]));
        assert (awsize == 3'd4 && awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'b000);
      end

      // w beats follow their aw and match awlen
      if (w_fire) begin
        assert (owed_count_q != '0);
        assert (wlast == (beat_index_q == owed_len_q[owed_head_q]));
      end

      // no new aw during a halt
      if (halt_q && !flush_q && !awvalid_q) begin
        assert (!awvalid);
      end

      // harness queues stay in range
      assert (queued_count_q <= (OrderW + 1)'(QueueBursts + 1));
      assert (owed_count_q <= (OrderW + 1)'(AXI_IDS));

      // the writer is idle only with every burst retired
      if (idle) begin
        assert (issued_q == '0 && owed_count_q == '0);
      end
    end
  end

  // retirement one cycle after each response for an outstanding id, and a protocol error
  // two cycles after each stray one, in every cycle including the flush
  logic                b_known_q;
  logic                b_seen_q;
  logic [AXI_ID_W-1:0] b_id_q;
  logic                b_stray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_known_q <= 1'b0;
      b_seen_q  <= 1'b0;
      b_stray_q <= 1'b0;
    end else begin
      b_known_q <= b_fire && issued_q[bid_i];
      b_seen_q  <= b_fire;
      b_stray_q <= b_seen_q && !b_known_q;
      b_id_q    <= bid_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (complete_valid == b_known_q);
      if (b_known_q) begin
        assert (complete_tag == id_tag_q[b_id_q]);
        assert (complete_client == id_client_q[b_id_q]);
      end
      assert (proto_err == b_stray_q);
    end
  end

  // beat buffer model
  // The proof cuts the beat buffer's output and drives it from this model, which
  // hands out the pushed beats in order. The beat buffer proof shows that the
  // buffer does the same, so the cut loses nothing.
  localparam int unsigned BufferCountW = $clog2(BufferBeats + 1);
  localparam int unsigned BufferAddrW = $clog2(BufferBeats);

  logic [BufferCountW-1:0] buffered_q;
  logic                    buffer_pop;

  assign buffer_pop = u_dut.buffer_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffered_q <= '0;
    end else if (flush_i) begin
      buffered_q <= '0;
    end else begin
      buffered_q <= buffered_q + BufferCountW'(beat_push) - BufferCountW'(buffer_pop);
    end
  end

  // lemmas on the writer state, so that the proof closes by induction
  typedef struct packed {
    logic [SeqW-1:0]        seq;
    logic [BURST_LEN_W-1:0] index;
  } place_t;

  localparam int unsigned QueueW = $clog2(QueueBursts);

  // bursts are numbered at their grant, beats by burst number and index
  logic                     halt_seen_q;
  logic                     open_q;
  logic   [       SeqW-1:0] open_seq_q;
  logic   [       SeqW-1:0] next_seq_q;
  logic   [       SeqW-1:0] aw_seq_q;
  logic   [       SeqW-1:0] w_seq_q;
  logic   [BURST_LEN_W-1:0] len_by_seq_q[SeqDepth];
  place_t                   out_place_q;
  place_t                   w_place_q;
  logic   [     OrderW-1:0] owed_slot_q [ AXI_IDS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_seen_q <= 1'b0;
      open_q      <= 1'b0;
      next_seq_q  <= '0;
      aw_seq_q    <= '0;
      w_seq_q     <= '0;
      out_place_q <= '0;
    end else if (flush_i) begin
      halt_seen_q <= 1'b0;
      open_q      <= 1'b0;
      next_seq_q  <= '0;
      aw_seq_q    <= '0;
      w_seq_q     <= '0;
      out_place_q <= '0;
    end else begin
      if (halt_i) begin
        halt_seen_q <= 1'b1;
      end
      if (reserve) begin
        open_q     <= 1'b1;
        next_seq_q <= next_seq_q + 1'b1;
      end else if (burst_push) begin
        open_q <= 1'b0;
      end
      if (aw_fire) begin
        aw_seq_q <= aw_seq_q + 1'b1;
      end
      if (w_burst_done) begin
        w_seq_q <= w_seq_q + 1'b1;
      end
      if (buffer_pop) begin
        out_place_q <= following(out_place_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve) begin
      open_seq_q               <= next_seq_q;
      len_by_seq_q[next_seq_q] <= grant_len_i;
    end
    if (buffer_pop) begin
      w_place_q <= out_place_q;
    end
    if (aw_fire) begin
      owed_slot_q[awid] <= owed_tail_q;
    end
  end

  function automatic logic last_at(place_t place);
    return place.index == len_by_seq_q[place.seq];
  endfunction

  // a beat belongs to a burst between the one on W and the one the client fills
  function automatic logic alive_at(place_t place);
    return SeqW'(place.seq - w_seq_q) < SeqW'(next_seq_q - w_seq_q);
  endfunction

  function automatic place_t following(place_t place);
    place_t next;
    next.seq   = last_at(place) ? place.seq + 1'b1 : place.seq;
    next.index = last_at(place) ? '0 : place.index + 1'b1;
    return next;
  endfunction

  // buffer output
  always_comb begin
    if (rst_ni) begin
      if (u_dut.buffer_valid) begin
        assume (buffered_q != '0);
      end
      assume (u_dut.buffer_beat.last == last_at(out_place_q));
    end
  end

  logic                     calm;
  logic   [ OrderDepth-1:0] owed_valid;
  logic   [QueueBursts-1:0] queue_valid;
  place_t                   w_place;
  logic   [     AXI_ID_W:0] owing_count;

  assign calm    = !halt_seen_q;
  assign w_place = '{seq: w_seq_q, index: beat_index_q};

  always_comb begin
    for (int slot = 0; slot < QueueBursts; slot++) begin
      queue_valid[slot] = (QueueW + 1)'(QueueW'(QueueW'(slot) - u_dut.u_queue.rd_ptr_q))
          < u_dut.u_queue.count_q;
    end
    for (int slot = 0; slot < OrderDepth; slot++) begin
      owed_valid[slot] = (OrderW + 1)'(OrderW'(OrderW'(slot) - owed_head_q)) < owed_count_q;
    end
    owing_count = '0;
    for (int id = 0; id < AXI_IDS; id++) begin
      owing_count = owing_count + (AXI_ID_W + 1)'(issued_q[id] && !data_done_q[id]);
    end
  end

  // harness queue entry that a burst queue slot holds, counted back from the tails
  function automatic logic [OrderW-1:0] queued_entry_at(logic [QueueW-1:0] slot);
    logic [QueueW:0] back;
    back = (QueueW + 1)'(QueueW'(u_dut.u_queue.wr_ptr_q - slot));
    if (back == '0) begin
      back = (QueueW + 1)'(QueueBursts);
    end
    return OrderW'(queued_tail_q - OrderW'(back));
  endfunction

  always_comb begin
    if (rst_ni) begin
      if (halt_seen_q) begin
        assert (halt_q && !flush_q);
      end

      // the beat on W, then the next beat out of the buffer, in burst order
      assert (buffered_q <= BufferCountW'(BufferBeats));
      if (beat_push) begin
        assert (buffered_q != BufferCountW'(BufferBeats) || buffer_pop);
      end
      if (wvalid) begin
        assert (w_place_q == w_place);
        assert (wlast == last_at(w_place_q));
        assert (alive_at(w_place_q));
        assert (w_place_q.index <= len_by_seq_q[w_place_q.seq]);
        assert (out_place_q == following(w_place_q));
      end else begin
        assert (out_place_q == w_place);
      end
      if (owed_count_q != '0) begin
        assert (beat_index_q <= len_by_seq_q[w_seq_q]);
      end

      // bursts by number: owed, queued, then the one the client fills
      assert (owed_count_q == (OrderW + 1)'(SeqW'(aw_seq_q - w_seq_q)));
      assert (queued_count_q == (OrderW + 1)'(SeqW'(next_seq_q - aw_seq_q - open_q)));
      for (int offset = 0; offset < OrderDepth; offset++) begin
        if (32'(offset) < 32'(owed_count_q)) begin
          assert (owed_len_q[OrderW'(owed_head_q+offset)] == len_by_seq_q[SeqW'(w_seq_q+offset)]);
        end
        if (32'(offset) < 32'(queued_count_q)) begin
          assert (queued_len_q[OrderW'(queued_head_q + offset)] == len_by_seq_q[SeqW'(aw_seq_q + offset)]);
        end
      end
      if (owed_count_q == '0) begin
        assert (beat_index_q == '0);
      end
      if (open_q) begin
        assert (open_seq_q == SeqW'(next_seq_q - 1'b1));
      end
      if (calm) begin
        assert (!drop_q);
        assert (open_q == busy_q);
      end
      if (calm && open_q) begin
        assert (len_by_seq_q[open_seq_q] == len_q);
        assert (count_q <= len_q);
      end

      // data credit counts the owed bursts not yet handed to W
      assert (u_dut.w_credit_q == 5'(owed_count_q) - 5'(wvalid && wlast));
      if (wvalid) begin
        assert (owed_count_q != '0);
      end
      assert (owed_tail_q == OrderW'(owed_head_q + owed_count_q));

      // reservations while no halt has been seen
      if (calm) begin
        assert (32'(u_dut.bursts_reserved_q) == 32'(u_dut.u_queue.count_q) + 32'(busy_q));
        assert (32'(u_dut.beats_reserved_q) == 32'(buffered_q)
                + (busy_q ? 32'(len_q) + 1 - 32'(count_q) : 0));
        assert (32'(u_dut.beats_reserved_q) <= BufferBeats);
        assert (32'(u_dut.bursts_reserved_q) <= QueueBursts);
      end

      // burst queue against the harness queue
      assert (u_dut.u_queue.count_q <= (QueueW + 1)'(QueueBursts));
      assert (u_dut.u_queue.wr_ptr_q == QueueW'(u_dut.u_queue.rd_ptr_q + u_dut.u_queue.count_q));
      assert (queued_count_q == (OrderW + 1)'(u_dut.u_queue.count_q) + (OrderW + 1)'(u_dut.aw_valid_q));
      assert (queued_tail_q == OrderW'(queued_head_q + queued_count_q));
      for (int slot = 0; slot < QueueBursts; slot++) begin
        if (queue_valid[slot]) begin
          assert (u_dut.u_queue.mem_q[slot].addr == queued_addr_q[queued_entry_at(QueueW'(slot))]);
          assert (u_dut.u_queue.mem_q[slot].len == queued_len_q[queued_entry_at(QueueW'(slot))]);
          assert (u_dut.u_queue.mem_q[slot].tag == queued_tag_q[queued_entry_at(QueueW'(slot))]);
          assert (u_dut.u_queue.mem_q[slot].client == queued_client_q[queued_entry_at(
              QueueW'(slot)
          )]);
        end
      end
      if (u_dut.aw_valid_q) begin
        assert (u_dut.aw_addr_q == queued_addr_q[queued_head_q]);
        assert (u_dut.aw_len_q == queued_len_q[queued_head_q]);
        assert (u_dut.id_tag_q[u_dut.aw_id_q] == queued_tag_q[queued_head_q]);
        assert (u_dut.id_client_q[u_dut.aw_id_q] == queued_client_q[queued_head_q]);
        assert (!issued_q[u_dut.aw_id_q]);
      end

      // beat buffer pointers
      // The cut leaves the buffer's own state unrelated to the model, so only the pointer
      // rule that keeps its RAM from reading the word being written is stated here.
      assert (u_dut.u_buffer.stored_q <= BufferCountW'(BufferBeats));
      assert (u_dut.u_buffer.write_pointer_q
              == BufferAddrW'(u_dut.u_buffer.read_pointer_q + u_dut.u_buffer.stored_q));

      // id pool against the slave
      assert (issued_q == u_dut.id_issued_q);
      for (int id = 0; id < AXI_IDS; id++) begin
        assert (u_dut.id_reserved_q[id] ==
                (issued_q[id] || (u_dut.aw_valid_q && u_dut.aw_id_q == AXI_ID_W'(id))));
        if (issued_q[id]) begin
          assert (u_dut.id_tag_q[id] == id_tag_q[id]);
          assert (u_dut.id_client_q[id] == id_client_q[id]);
        end
        if (data_done_q[id]) begin
          assert (issued_q[id]);
        end
      end
      assert ((AXI_ID_W + 1)'(owed_count_q) == owing_count);
      for (int slot = 0; slot < OrderDepth; slot++) begin
        if (owed_valid[slot]) begin
          assert (issued_q[owed_id_q[slot]] && !data_done_q[owed_id_q[slot]]);
          assert (owed_slot_q[owed_id_q[slot]] == OrderW'(slot));
        end
      end

      // idle in the cycle before, apart from the response register
      if (halt_q && idle_q) begin
        assert (u_dut.id_reserved_q == '0 && u_dut.w_credit_q == '0 && !u_dut.w_valid_q);
      end

      // response pipeline
      assert (u_dut.b_valid_q == b_seen_q);
      assert (u_dut.b_hit_q == b_known_q);
      assert (u_dut.proto_err_q == b_stray_q);
      if (b_known_q) begin
        assert (b_seen_q);
      end
      if (b_seen_q) begin
        assert (u_dut.b_id_q == b_id_q);
      end
      if (b_known_q) begin
        assert (u_dut.id_tag_q[b_id_q] == id_tag_q[b_id_q]);
        assert (u_dut.id_client_q[b_id_q] == id_client_q[b_id_q]);
      end
    end
  end

  // reachability
  logic [1:0] completions_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completions_q <= '0;
    end else if (complete_valid && completions_q != '1) begin
      completions_q <= completions_q + 1'b1;
    end
  end

  if (FLAT_OUT_BEATS != 0) begin : g_flat_out
    always_comb begin
      if (rst_ni) begin
        assume (!halt_i && !flush_i && !bvalid_i);
        assume (grant_i && beat_valid_i && awready_i && wready_i);
        assume (grant_len_i == BURST_LEN_W'(FLAT_OUT_BEATS - 1));
        assume (grant_addr_i == '0 && grant_tag_i == '0 && !grant_ingress_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        if (FLAT_OUT_BEATS == 1) begin
          cover (issued_q == '1);
        end else begin
          cover (w_burst_done && owed_len_q[owed_head_q] == BURST_LEN_W'(AXI_MAX_BEATS - 1));
        end
      end
    end
  end else begin : g_any
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cover (aw_fire && awid == '0 && completions_q != '0);
        cover (w_fire && wlast && owed_len_q[owed_head_q] == BURST_LEN_W'(3));
        cover (completions_q == 2'd2);
        cover (proto_err);
        cover (flush_i && completions_q != '0);
        cover (flush_i && bvalid_i && !issued_q[bid_i]);
        cover (flush_i && b_seen_q && !b_known_q);
        cover (bvalid_i && !issued_q[bid_i] && u_dut.queue_pop && (u_dut.free_id == bid_i));
      end
    end
  end

endmodule
