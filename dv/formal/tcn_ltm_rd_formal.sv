module tcn_ltm_rd_formal
  import tcn_pkg::*;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,

    // free inputs chosen by the solver
    input logic                                 halt_i,
    input logic                                 flush_i,
    input logic                                 pass_start_i,
    input tcn_ltm_rd_stream_t [ RD_STREAMS-1:0] stream_i,
    input logic               [ RD_STREAMS-1:0] beat_ready_i,
    input logic                                 arready_i,
    input logic                                 rvalid_i,
    input logic                                 rstray_i,
    input logic                                 rstray_last_i,
    input logic                                 rstray_data_i,
    input logic               [   AXI_ID_W-1:0] rid_i,
    input logic               [            1:0] rresp_i,
    input logic               [RD_STREAM_W-1:0] watched_stream_i,
    input logic               [            7:0] watched_beat_i
);

  localparam int unsigned BeatNumW = 8;
  localparam int unsigned CountW = BURST_LEN_W + 1;
  localparam int unsigned SlotW = 3;
  localparam int unsigned OutDepth = 3;

  // stream of each id, as the unit splits them
  function automatic logic [RD_STREAM_W-1:0] id_range(int unsigned id);
    return (id < 8) ? RD_STREAM_W'(0) : ((id < 12) ? RD_STREAM_W'(1) : RD_STREAM_W'(2));
  endfunction

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // one watched beat of one stream, both chosen freely, with beats numbered from the last flush
  logic [RD_STREAM_W-1:0] watched_stream;
  logic [   BeatNumW-1:0] watched_beat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_stream <= watched_stream_i;
      watched_beat   <= watched_beat_i;
    end
  end

  function automatic logic watched_at(logic [RD_STREAM_W-1:0] stream, logic [BeatNumW-1:0] beat);
    return stream == watched_stream && beat == watched_beat;
  endfunction

  // pass with the three read streams, the other fields unused by the unit
  tcn_ltm_pass_t pass;

  always_comb begin
    pass    = '0;
    pass.rd = stream_i;
  end

  // slave bookkeeping
  logic [AXI_IDS-1:0]                  open_q;
  logic [AXI_IDS-1:0][     CountW-1:0] left_q;
  logic [AXI_IDS-1:0][BURST_LEN_W-1:0] burst_len_q;

  // stream, first beat number, length and order queue slot of each id, recorded at its grant
  logic [AXI_IDS-1:0][RD_STREAM_W-1:0] id_stream_q;
  logic [AXI_IDS-1:0][   BeatNumW-1:0] id_start_q;
  logic [AXI_IDS-1:0][BURST_LEN_W-1:0] id_len_q;
  logic [AXI_IDS-1:0][      SlotW-1:0] id_slot_q;

  logic                                rlast;
  logic                                rdata_bit;
  logic [ CountW-1:0]                  r_index;

  assign rlast = rstray_i ? rstray_last_i : (left_q[rid_i] == CountW'(1));
  assign r_index = CountW'(burst_len_q[rid_i]) + 1'b1 - left_q[rid_i];
  assign rdata_bit = rstray_i ? rstray_data_i : watched_at(
      id_stream_q[rid_i], id_start_q[rid_i] + BeatNumW'(r_index)
  );

  // design under test
  logic                              done;
  logic                              idle;
  logic             [RD_STREAMS-1:0] beat_valid;
  tcn_ltm_rd_beat_t [RD_STREAMS-1:0] beat;
  logic                              err_valid;
  tcn_ltm_axi_err_t                  err;
  logic                              proto_err;
  logic             [  AXI_ID_W-1:0] arid;
  logic             [AXI_ADDR_W-1:0] araddr;
  logic             [ AXI_LEN_W-1:0] arlen;
  logic             [           2:0] arsize;
  logic             [           1:0] arburst;
  logic             [           3:0] arcache;
  logic             [           2:0] arprot;
  logic                              arvalid;
  logic                              rready;

  tcn_ltm_rd u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .halt_i         (halt_i),
      .flush_i        (flush_i),
      .pass_start_i   (pass_start_i),
      .pass_i         (pass),
      .done_o         (done),
      .idle_o         (idle),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready_i),
      .beat_ready_shared_i('0),
      .beat_o         (beat),
      .err_valid_o    (err_valid),
      .err_o          (err),
      .proto_err_o    (proto_err),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready_i),
      .m_axi_rid_i    (rid_i),
      .m_axi_rdata_i  (AXI_DATA_W'(rdata_bit)),
      .m_axi_rresp_i  (rresp_i),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid_i),
      .m_axi_rready_o (rready)
  );

  logic                  ar_fire;
  logic                  r_fire;
  logic                  r_known;
  logic [RD_STREAMS-1:0] delivered;

  assign ar_fire   = arvalid && arready_i;
  assign r_fire    = rvalid_i && rready;
  assign r_known   = r_fire && !rstray_i;
  assign delivered = beat_valid & beat_ready_i;

  // a request is granted when a stream's address generator hands it to the AR register
  logic                   grant;
  logic [RD_STREAM_W-1:0] grant_stream;
  logic [   AXI_ID_W-1:0] grant_id;
  logic [BURST_LEN_W-1:0] grant_len;
  logic                   drain;
  logic [RD_STREAM_W-1:0] drain_stream;

  assign grant        = u_dut.issue;
  assign grant_stream = u_dut.ar_stream;
  assign grant_id     = u_dut.free_id[grant_stream];
  assign grant_len    = u_dut.gen_len[grant_stream];
  assign drain        = u_dut.drain;
  assign drain_stream = u_dut.drain_stream;

  // beats granted, drained from the reorder buffer and delivered, per stream since the flush
  logic [ RD_STREAMS-1:0][BeatNumW-1:0] granted_q;
  logic [ RD_STREAMS-1:0][BeatNumW-1:0] drained_q;
  logic [ RD_STREAMS-1:0][BeatNumW-1:0] delivered_q;

  // the request waiting in the AR register
  logic [ AXI_ADDR_W-1:0]               granted_addr_q;
  logic [BURST_LEN_W-1:0]               granted_len_q;

  // flags of the request that holds the watched beat, and whether it is its last beat
  logic                                 watched_bottom_q;
  logic                                 watched_chunk_end_q;
  logic                                 watched_row_end_q;
  logic                                 watched_frame_end_q;
  logic                                 watched_last_q;
  logic [   BeatNumW-1:0]               grant_offset;

  assign grant_offset = watched_beat - granted_q[grant_stream];

  // queue slot that a grant writes
  logic [RD_STREAMS-1:0][SlotW-1:0] order_wr_ptr;

  assign order_wr_ptr[0] = SlotW'(u_dut.g_stream[0].u_order.wr_ptr_q);
  assign order_wr_ptr[1] = SlotW'(u_dut.g_stream[1].u_order.wr_ptr_q);
  assign order_wr_ptr[2] = SlotW'(u_dut.g_stream[2].u_order.wr_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q   <= '0;
      drained_q   <= '0;
      delivered_q <= '0;
      open_q      <= '0;
      left_q      <= '0;
    end else if (flush_i) begin
      granted_q   <= '0;
      drained_q   <= '0;
      delivered_q <= '0;
    end else begin
      if (grant) begin
        granted_q[grant_stream] <= granted_q[grant_stream] + BeatNumW'(grant_len) + 1'b1;
      end
      if (drain) begin
        drained_q[drain_stream] <= drained_q[drain_stream] + 1'b1;
      end
      for (int s = 0; s < RD_STREAMS; s++) begin
        if (delivered[s]) begin
          delivered_q[s] <= delivered_q[s] + 1'b1;
        end
      end

      // slave bookkeeping
      for (int id = 0; id < AXI_IDS; id++) begin
        if (ar_fire && arid == AXI_ID_W'(id)) begin
          open_q[id]      <= 1'b1;
          left_q[id]      <= CountW'(arlen) + 1'b1;
          burst_len_q[id] <= BURST_LEN_W'(arlen);
        end else if (r_known && rid_i == AXI_ID_W'(id)) begin
          left_q[id] <= left_q[id] - 1'b1;
          if (rlast) begin
            open_q[id] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      granted_addr_q        <= u_dut.gen_addr[grant_stream];
      granted_len_q         <= grant_len;
      id_stream_q[grant_id] <= grant_stream;
      id_start_q[grant_id]  <= granted_q[grant_stream];
      id_len_q[grant_id]    <= grant_len;
      id_slot_q[grant_id]   <= order_wr_ptr[grant_stream];
      if (grant_stream == watched_stream && grant_offset <= BeatNumW'(grant_len)) begin
        watched_bottom_q    <= u_dut.gen_bottom[grant_stream];
        watched_chunk_end_q <= u_dut.gen_chunk_end[grant_stream];
        watched_row_end_q   <= u_dut.gen_row_end[grant_stream];
        watched_frame_end_q <= u_dut.gen_frame_end[grant_stream];
        watched_last_q      <= grant_offset == BeatNumW'(grant_len);
      end
    end
  end

  // flags the watched beat must carry
  function automatic logic flags_match(tcn_ltm_rd_beat_t beat);
    return beat.bottom == watched_bottom_q
        && beat.chunk_last == (watched_last_q && watched_chunk_end_q)
        && beat.row_last == (watched_last_q && watched_row_end_q)
        && beat.frame_last == (watched_last_q && watched_frame_end_q);
  endfunction

  // environment
  logic halt_q;
  logic idle_q;
  logic arvalid_q;
  logic running_q;

  always_ff @(posedge clk_i) begin
    halt_q    <= halt_i;
    idle_q    <= idle;
    arvalid_q <= arvalid;
  end

  // a pass runs from its start to its done pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (flush_i) begin
      running_q <= 1'b0;
    end else if (pass_start_i) begin
      running_q <= 1'b1;
    end else if (done) begin
      running_q <= 1'b0;
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!halt_i && !flush_i && !pass_start_i);
    end

    // a pass starts only after the previous one is done, with aligned bases and strides
    if (pass_start_i) begin
      assume (!running_q && !halt_i && !flush_i);
      for (int s = 0; s < RD_STREAMS; s++) begin
        assume (stream_i[s].base[3:0] == '0 && stream_i[s].stride[3:0] == '0);
      end
    end

    // a halt lasts until the flush, which follows a cycle in which the unit was idle and drops
    // the halt
    if (rst_ni && halt_q && !flush_i) begin
      assume (halt_i);
    end
    if (flush_i) begin
      assume (halt_q && idle_q && !halt_i);
    end

    // beats only for open ids, strays only on ids that are neither open nor being opened
    if (rvalid_i && !rstray_i) begin
      assume (open_q[rid_i]);
    end
    if (rvalid_i && rstray_i) begin
      assume (!open_q[rid_i] && !(ar_fire && arid == rid_i));
    end

    assume (watched_stream < RD_STREAM_W'(RD_STREAMS));
  end

  // properties
  logic [RD_STREAMS-1:0] watched_delivery;

  always_comb begin
    for (int s = 0; s < RD_STREAMS; s++) begin
      watched_delivery[s] = delivered[s] && watched_at(RD_STREAM_W'(s), delivered_q[s]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (rready);

      // every burst is an incr burst of 1 to 16 beats of 16 bytes within a 4 KB page
      if (arvalid) begin
        assert (arsize == 3'd4 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000);
        assert (arlen < AXI_LEN_W'(AXI_MAX_BEATS));
        assert (araddr[3:0] == '0);
        assert (32'(araddr[11:4]) + 32'(arlen) < PAGE_BYTES / BEAT_BYTES);
      end

      // ar carries the granted request on an id that is not outstanding
      if (ar_fire) begin
        assert (!open_q[arid]);
        assert (araddr == granted_addr_q);
        assert (arlen == AXI_LEN_W'(granted_len_q));
      end

      // the master counts a burst open exactly from its AR until its last beat, and stores
      // every beat of it once
      assert (u_dut.open_q == open_q);
      for (int id = 0; id < AXI_IDS; id++) begin
        if (open_q[id]) begin
          assert (u_dut.received_q[id] + left_q[id] == CountW'(burst_len_q[id]) + 1'b1);
        end
      end

      // stray beats are never stored
      if (u_dut.r_store) begin
        assert (!rstray_i);
      end

      // each stream delivers its granted beats in grant order, each once, with its own flags
      for (int s = 0; s < RD_STREAMS; s++) begin
        if (delivered[s]) begin
          assert (delivered_q[s] != granted_q[s]);
          assert (beat[s].data[0] == watched_delivery[s]);
        end
        if (watched_delivery[s]) begin
          assert (flags_match(beat[s]));
        end
        if (u_dut.out_push[s]) begin
          assert (u_dut.out_ready[s]);
        end
      end

      // a halt issues no new AR and queues no beat for the streams
      if (halt_q && !arvalid_q) begin
        assert (!arvalid);
      end
      if (halt_i) begin
        assert (u_dut.out_push == '0);
      end

      // idle exactly when no AR waits and no burst is open, so in the cycle after the last
      // beat of a halt
      assert (idle == (!arvalid && open_q == '0));

      // idle in a halt stays idle until the flush
      if (halt_q && idle_q) begin
        assert (idle);
      end
    end
  end

  // a stray beat is reported in the next cycle, in a flush as well, and a known one never is
  logic stray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= 1'b0;
    end else begin
      stray_q <= r_fire && rstray_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (proto_err == stray_q);
    end
  end

  // lemmas on the unit state, so that the proof closes by induction
  logic [AXI_IDS-1:0] awaiting_ar;

  always_comb begin
    for (int id = 0; id < AXI_IDS; id++) begin
      awaiting_ar[id] = u_dut.ar_valid_q && u_dut.ar_id_q == AXI_ID_W'(id);
    end
  end

  // the word being read holds the beat drained last
  logic read_watched;

  assign read_watched = watched_at(u_dut.read_stream_q, drained_q[u_dut.read_stream_q] - 1'b1);

  // the reorder word of an id and beat holds the bit of that beat
  function automatic logic expected_bit(int unsigned id, int unsigned index);
    return watched_at(id_stream_q[id], id_start_q[id] + BeatNumW'(index));
  endfunction

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.ar_turn_q < RD_STREAM_W'(RD_STREAMS));
      assert (u_dut.drain_turn_q < RD_STREAM_W'(RD_STREAMS));
      assert (u_dut.read_stream_q < RD_STREAM_W'(RD_STREAMS));
      if (u_dut.read_q) begin
        assert (u_dut.u_reorder.g_no_hold.read_valid_q);
      end

      // id table against the slave
      for (int id = 0; id < AXI_IDS; id++) begin
        if (u_dut.allocated_q[id]) begin
          assert (id_stream_q[id] == id_range(id));
        end
        if (awaiting_ar[id]) begin
          assert (u_dut.allocated_q[id] && !open_q[id] && !u_dut.returned_q[id]);
          assert (u_dut.received_q[id] == '0);
          assert (u_dut.ar_len_q == id_len_q[id]);
        end
        if (open_q[id]) begin
          assert (u_dut.allocated_q[id] && !u_dut.returned_q[id]);
          assert (left_q[id] != '0 && left_q[id] <= CountW'(burst_len_q[id]) + 1'b1);
          assert (burst_len_q[id] == id_len_q[id]);
        end
        if (u_dut.allocated_q[id] && !open_q[id] && !awaiting_ar[id]) begin
          assert (u_dut.returned_q[id]);
          assert (burst_len_q[id] == id_len_q[id]);
          assert (u_dut.received_q[id] == CountW'(burst_len_q[id]) + 1'b1);
        end
      end
      if (u_dut.ar_valid_q) begin
        assert (u_dut.ar_addr_q == granted_addr_q && u_dut.ar_len_q == granted_len_q);
      end

      // reorder words received and not yet reused
      for (int id = 0; id < AXI_IDS; id++) begin
        for (int index = 0; index < AXI_MAX_BEATS; index++) begin
          if (u_dut.allocated_q[id] && CountW'(index) < u_dut.received_q[id]) begin
            assert (u_dut.u_reorder.mem_q[(id<<BURST_LEN_W)+index][0] == expected_bit(id, index));
          end
        end
      end

      // the rule of the RAM model: no word is read in the cycle it is written
      assert (!(u_dut.u_reorder.re_i && u_dut.u_reorder.we_i
                && u_dut.u_reorder.raddr_i == u_dut.u_reorder.waddr_i));

      // the word read last cycle
      if (u_dut.read_q) begin
        assert (u_dut.u_reorder.read_q[0] == read_watched);
        if (read_watched) begin
          assert (u_dut.read_bottom_q == watched_bottom_q);
          assert (u_dut.read_chunk_last_q == (watched_last_q && watched_chunk_end_q));
          assert (u_dut.read_row_last_q == (watched_last_q && watched_row_end_q));
          assert (u_dut.read_frame_last_q == (watched_last_q && watched_frame_end_q));
        end
      end
    end
  end

  // the stream queues, one generate branch per stream because their depths differ
  for (genvar s = 0; s < RD_STREAMS; s++) begin : g_lemma
    localparam int unsigned Depth = (s == 0) ? 8 : 4;
    localparam int unsigned PtrW = $clog2(Depth);

    // start of the burst in a slot, and the beat number at which the next one starts
    function automatic logic [BeatNumW-1:0] slot_start(int unsigned slot);
      return id_start_q[u_dut.g_stream[s].u_order.mem_q[slot].id];
    endfunction

    function automatic logic [BeatNumW-1:0] slot_end(int unsigned slot);
      return slot_start(slot) + BeatNumW'(u_dut.g_stream[s].u_order.mem_q[slot].len) + 1'b1;
    endfunction

    logic [   Depth-1:0]               slot_valid;
    logic [   Depth-1:0][BeatNumW-1:0] watched_offset;
    logic [    PtrW-1:0]               head_slot;
    logic [    PtrW-1:0]               tail_slot;
    logic [AXI_ID_W-1:0]               head_id;
    logic [      PtrW:0]               allocated_count;
    logic [OutDepth-1:0]               out_valid;
    logic [OutDepth-1:0][BeatNumW-1:0] out_number;
    logic                              read_here;

    assign head_slot = u_dut.g_stream[s].u_order.rd_ptr_q;
    assign tail_slot = u_dut.g_stream[s].u_order.wr_ptr_q - 1'b1;
    assign head_id   = u_dut.g_stream[s].u_order.mem_q[head_slot].id;
    assign read_here = u_dut.read_q && u_dut.read_stream_q == RD_STREAM_W'(s);

    always_comb begin
      allocated_count = '0;
      for (int id = 0; id < AXI_IDS; id++) begin
        if (id_range(id) == RD_STREAM_W'(s)) begin
          allocated_count = allocated_count + (PtrW + 1)'(u_dut.allocated_q[id]);
        end
      end
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        slot_valid[slot] = (PtrW + 1)'(PtrW'(PtrW'(slot) - head_slot))
            < u_dut.g_stream[s].u_order.count_q;
        watched_offset[slot] = watched_beat - slot_start(slot);
      end
      for (int unsigned slot = 0; slot < OutDepth; slot++) begin
        logic [1:0] offset;
        offset = 2'((slot + OutDepth - 32'(u_dut.g_stream[s].u_out.rd_ptr_q)) % OutDepth);
        out_valid[slot] = offset < u_dut.g_stream[s].u_out.count_q;
        out_number[slot] = delivered_q[s] + BeatNumW'(offset);
      end
    end

    always_comb begin
      if (rst_ni) begin
        // order queue holds every allocated id of the stream once, oldest grant first
        assert (u_dut.g_stream[s].u_order.count_q <= (PtrW + 1)'(Depth));
        assert (u_dut.g_stream[s].u_order.wr_ptr_q
                == PtrW'(u_dut.g_stream[s].u_order.rd_ptr_q + u_dut.g_stream[s].u_order.count_q));
        assert (u_dut.g_stream[s].u_order.count_q == allocated_count);
        for (int id = 0; id < AXI_IDS; id++) begin
          if (u_dut.allocated_q[id] && id_range(id) == RD_STREAM_W'(s)) begin
            assert (slot_valid[PtrW'(id_slot_q[id])]);
            assert (32'(id_slot_q[id]) < Depth);
            assert (u_dut.g_stream[s].u_order.mem_q[PtrW'(id_slot_q[id])].id == AXI_ID_W'(id));
          end
        end
        for (int unsigned slot = 0; slot < Depth; slot++) begin
          if (slot_valid[slot]) begin
            assert (u_dut.allocated_q[u_dut.g_stream[s].u_order.mem_q[slot].id]);
            assert (id_range(u_dut.g_stream[s].u_order.mem_q[slot].id) == RD_STREAM_W'(s));
            assert (id_slot_q[u_dut.g_stream[s].u_order.mem_q[slot].id] == SlotW'(slot));
            assert (u_dut.g_stream[s].u_order.mem_q[slot].len
                    == id_len_q[u_dut.g_stream[s].u_order.mem_q[slot].id]);
          end
        end

        // bursts follow each other in beat numbers, from the drain position to the last grant
        for (int unsigned slot = 0; slot < Depth; slot++) begin
          if (slot_valid[slot] && slot_valid[PtrW'(slot+1)] && PtrW'(slot + 1) != head_slot) begin
            assert (slot_start(PtrW'(slot + 1)) == slot_end(slot));
          end
        end
        if (u_dut.g_stream[s].u_order.count_q != '0) begin
          assert (slot_start(head_slot) + BeatNumW'(u_dut.position_q[s]) == drained_q[s]);
          assert (slot_end(tail_slot) == granted_q[s]);
          assert (u_dut.position_q[s] <= u_dut.g_stream[s].u_order.mem_q[head_slot].len);
          assert (CountW'(u_dut.position_q[s]) <= u_dut.received_q[head_id]);
        end else begin
          assert (granted_q[s] == drained_q[s]);
          assert (u_dut.position_q[s] == '0);
        end

        // order entries that hold the watched beat carry its flags
        for (int unsigned slot = 0; slot < Depth; slot++) begin
          if (slot_valid[slot] && RD_STREAM_W'(s) == watched_stream
              && watched_offset[slot] <= BeatNumW'(u_dut.g_stream[s].u_order.mem_q[slot].len)) begin
            assert (u_dut.g_stream[s].u_order.mem_q[slot].bottom == watched_bottom_q);
            assert (u_dut.g_stream[s].u_order.mem_q[slot].chunk_end == watched_chunk_end_q);
            assert (u_dut.g_stream[s].u_order.mem_q[slot].row_end == watched_row_end_q);
            assert (u_dut.g_stream[s].u_order.mem_q[slot].frame_end == watched_frame_end_q);
            assert ((watched_offset[slot] == BeatNumW'(u_dut.g_stream[s].u_order.mem_q[slot].len))
                    == watched_last_q);
          end
        end

        // output queue holds the next beats to deliver, with their own bit and flags
        assert (u_dut.g_stream[s].u_out.count_q <= 2'(OutDepth));
        assert (u_dut.g_stream[s].u_out.rd_ptr_q < 2'(OutDepth));
        assert (u_dut.g_stream[s].u_out.wr_ptr_q
                == 2'((32'(u_dut.g_stream[s].u_out.rd_ptr_q)
                       + 32'(u_dut.g_stream[s].u_out.count_q)) % OutDepth));
        for (int unsigned slot = 0; slot < OutDepth; slot++) begin
          if (out_valid[slot]) begin
            assert (u_dut.g_stream[s].u_out.mem_q[slot].data[0] == watched_at(
                RD_STREAM_W'(s), out_number[slot]
            ));
            if (watched_at(RD_STREAM_W'(s), out_number[slot])) begin
              assert (flags_match(u_dut.g_stream[s].u_out.mem_q[slot]));
            end
          end
        end

        // queued beats were drained, and a halt grants nothing, so fewer beats are in flight
        // than the order queue and output queue can hold
        assert (BeatNumW'(drained_q[s] - delivered_q[s])
                >= BeatNumW'(u_dut.g_stream[s].u_out.count_q));
        assert (BeatNumW'(drained_q[s] - delivered_q[s])
                <= BeatNumW'(granted_q[s] - delivered_q[s]));
        assert (32'(BeatNumW'(granted_q[s] - delivered_q[s]))
                <= Depth * AXI_MAX_BEATS + OutDepth + 1);

        // outside a halt every drained beat is queued or on its way
        if (!halt_q) begin
          assert (32'(u_dut.g_stream[s].u_out.count_q) + 32'(read_here) <= OutDepth);
          assert (drained_q[s] == delivered_q[s] + BeatNumW'(u_dut.g_stream[s].u_out.count_q)
                  + BeatNumW'(read_here));
        end
      end
    end
  end

  // address generators: aligned addresses and bursts that stay within their page
  for (genvar s = 0; s < RD_STREAMS; s++) begin : g_addr_lemma
    always_comb begin
      if (rst_ni) begin
        if (u_dut.g_gen[s].u_addr.req_valid_q) begin
          assert (u_dut.g_gen[s].u_addr.req_addr_q[3:0] == '0);
          assert (32'(u_dut.g_gen[s].u_addr.req_addr_q[11:4])
                  + 32'(u_dut.g_gen[s].u_addr.req_len_q) < PAGE_BYTES / BEAT_BYTES);
        end
        if (u_dut.g_gen[s].u_addr.active_q) begin
          assert (u_dut.g_gen[s].u_addr.step_q[3:0] == '0);
          assert (u_dut.g_gen[s].u_addr.top_row_q[3:0] == '0);
          assert (u_dut.g_gen[s].u_addr.bottom_row_q[3:0] == '0);
          assert (u_dut.g_gen[s].u_addr.top_addr_q[3:0] == '0);
          assert (u_dut.g_gen[s].u_addr.bottom_addr_q[3:0] == '0);
          assert (u_dut.g_gen[s].u_addr.last_beats_q != '0);
          assert (u_dut.g_gen[s].u_addr.last_beats_q <= CountW'(AXI_MAX_BEATS));
        end
        if (u_dut.g_gen[s].u_addr.split_q) begin
          assert (u_dut.g_gen[s].u_addr.active_q);
          assert (u_dut.g_gen[s].u_addr.split_addr_q[11:0] == '0);
          assert (u_dut.g_gen[s].u_addr.split_beats_q != '0);
          assert (u_dut.g_gen[s].u_addr.split_beats_q < CountW'(AXI_MAX_BEATS));
        end
      end
    end
  end

  // reachability
  logic raw_out_of_order;
  logic outstanding_halt_q;
  logic flush_q;

  // a raw burst completes before the oldest one of its stream
  assign raw_out_of_order = r_known && rlast && rid_i < AXI_ID_W'(8) && rid_i != g_lemma[0].head_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_halt_q <= 1'b0;
    end else if (halt_i && open_q != '0) begin
      outstanding_halt_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (open_q == '1);
      cover (watched_delivery[0] && watched_last_q && watched_beat == 8'd15);
      cover (watched_delivery[2] && watched_bottom_q && watched_last_q && watched_frame_end_q);
      cover (u_dut.g_gen[0].u_addr.advance && u_dut.g_gen[0].u_addr.cut);
      cover (ar_fire && araddr[11:0] == '0 && arlen != '0);
      cover (raw_out_of_order);
      cover (proto_err);
      cover (proto_err && flush_q);
      cover (done);
      cover (halt_i && delivered != '0);
      cover (flush_i && outstanding_halt_q);
    end
  end

endmodule
