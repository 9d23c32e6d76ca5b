module tcn_fetch_axi_rd_formal
  import tcn_pkg::*;
  import tcn_fetch_pkg::*;
(
    input logic clk_i,

    // free inputs chosen by the solver
    input logic                   halt_i,
    input logic                   flush_i,
    input logic                   win_offer_i,
    input logic [            3:0] win_addr_i,
    input logic [BURST_LEN_W-1:0] win_len_i,
    input logic [            1:0] win_row_i,
    input logic [     RING_W-1:0] win_ring_i,
    input logic                   win_row_end_i,
    input logic                   est_offer_i,
    input logic [            3:0] est_addr_i,
    input logic [BURST_LEN_W-1:0] est_len_i,
    input logic                   est_dat_ready_i,
    input logic                   arready_i,
    input logic                   rvalid_i,
    input logic                   rstray_i,
    input logic [   AXI_ID_W-1:0] rid_i,
    input logic [            1:0] rresp_i
);

  localparam int unsigned WinDepth = AXI_IDS;
  localparam int unsigned WinW = $clog2(WinDepth);
  localparam int unsigned EstDepth = 2 * AXI_IDS;
  localparam int unsigned EstW = $clog2(EstDepth);
  localparam int unsigned CountW = BURST_LEN_W + 1;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // clients hold a request until it is taken
  logic           win_valid_q;
  tcn_fetch_req_t win_req_q;
  logic           est_valid_q;
  tcn_rreq_t      est_req_q;
  logic           win_ready;
  logic           est_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
      est_valid_q <= 1'b0;
    end else if (flush_i) begin
      win_valid_q <= 1'b0;
      est_valid_q <= 1'b0;
    end else begin
      if (!win_valid_q || win_ready) begin
        win_valid_q <= win_offer_i && !halt_i;
      end
      if (!est_valid_q || est_ready) begin
        est_valid_q <= est_offer_i && !halt_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!win_valid_q || win_ready) begin
      win_req_q <= '{
          addr: AXI_ADDR_W'({win_addr_i, 8'h00}),
          len: win_len_i,
          row: ROW_ID_W'(win_row_i),
          ring: win_ring_i,
          row_end: win_row_end_i
      };
    end
    if (!est_valid_q || est_ready) begin
      est_req_q <= '{addr: AXI_ADDR_W'({est_addr_i, 8'h00}), len: est_len_i};
    end
  end

  // slave bookkeeping
  logic [AXI_IDS-1:0]                  open_q;
  logic [AXI_IDS-1:0][     CountW-1:0] left_q;
  logic [AXI_IDS-1:0][BURST_LEN_W-1:0] burst_len_q;
  logic                                rlast;

  assign rlast = rstray_i || (left_q[rid_i] == CountW'(1));

  // design under test
  logic                            win_req_ready;
  logic                            est_req_ready;
  logic                            est_dat_valid;
  tcn_rdat_t                       est_dat;
  logic                            store_we;
  logic         [STORE_ADDR_W-1:0] store_waddr;
  logic         [  AXI_DATA_W-1:0] store_wdata;
  logic         [       SEQ_W-1:0] win_drained;
  logic                            outstanding;
  logic                            allocated;
  logic                            err_valid;
  tcn_axi_err_t                    err;
  logic                            proto_err;
  logic         [    AXI_ID_W-1:0] arid;
  logic         [  AXI_ADDR_W-1:0] araddr;
  logic         [   AXI_LEN_W-1:0] arlen;
  logic         [             2:0] arsize;
  logic         [             1:0] arburst;
  logic         [             3:0] arcache;
  logic         [             2:0] arprot;
  logic                            arvalid;
  logic                            rready;

  assign win_ready = win_req_ready;
  assign est_ready = est_req_ready;

  tcn_fetch_axi_rd u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .halt_i         (halt_i),
      .tag_i          ('0),
      .win_req_valid_i(win_valid_q),
      .win_req_ready_o(win_req_ready),
      .win_req_i      (win_req_q),
      .est_req_valid_i(est_valid_q),
      .est_req_ready_o(est_req_ready),
      .est_req_i      (est_req_q),
      .est_dat_valid_o(est_dat_valid),
      .est_dat_ready_i(est_dat_ready_i),
      .est_dat_o      (est_dat),
      .store_we_o     (store_we),
      .store_waddr_o  (store_waddr),
      .store_wdata_o  (store_wdata),
      .win_drained_o  (win_drained),
      .outstanding_o  (outstanding),
      .allocated_o    (allocated),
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
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  (rresp_i),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid_i),
      .m_axi_rready_o (rready)
  );

  logic ar_fire;
  logic r_fire;
  logic r_known;
  logic win_take;
  logic est_take;
  logic win_grant;
  logic est_grant;

  assign ar_fire   = arvalid && arready_i;
  assign r_fire    = rvalid_i && rready;
  assign r_known   = r_fire && !rstray_i;
  assign win_take  = win_valid_q && win_req_ready;
  assign est_take  = est_valid_q && est_req_ready;
  assign win_grant = u_dut.grant_window;
  assign est_grant = u_dut.grant_estimator;

  // requests taken at the ports and not yet granted an id, one queue per client
  localparam int unsigned WaitDepth = 2;

  tcn_fetch_req_t       win_wait_q       [WaitDepth];
  logic                 win_wait_head_q;
  logic                 win_wait_tail_q;
  logic           [1:0] win_wait_count_q;
  tcn_fetch_req_t       win_granted;
  tcn_rreq_t            est_wait_q       [WaitDepth];
  logic                 est_wait_head_q;
  logic                 est_wait_tail_q;
  logic           [1:0] est_wait_count_q;
  tcn_rreq_t            est_granted;

  assign win_granted = win_wait_q[win_wait_head_q];
  assign est_granted = est_wait_q[est_wait_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_wait_head_q  <= '0;
      win_wait_tail_q  <= '0;
      win_wait_count_q <= '0;
      est_wait_head_q  <= '0;
      est_wait_tail_q  <= '0;
      est_wait_count_q <= '0;
    end else if (flush_i) begin
      win_wait_head_q  <= '0;
      win_wait_tail_q  <= '0;
      win_wait_count_q <= '0;
      est_wait_head_q  <= '0;
      est_wait_tail_q  <= '0;
      est_wait_count_q <= '0;
    end else begin
      if (win_take) begin
        win_wait_tail_q <= !win_wait_tail_q;
      end
      if (win_grant) begin
        win_wait_head_q <= !win_wait_head_q;
      end
      win_wait_count_q <= win_wait_count_q + 2'(win_take) - 2'(win_grant);
      if (est_take) begin
        est_wait_tail_q <= !est_wait_tail_q;
      end
      if (est_grant) begin
        est_wait_head_q <= !est_wait_head_q;
      end
      est_wait_count_q <= est_wait_count_q + 2'(est_take) - 2'(est_grant);
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_take) begin
      win_wait_q[win_wait_tail_q] <= win_req_q;
    end
    if (est_take) begin
      est_wait_q[est_wait_tail_q] <= est_req_q;
    end
  end

  // requests in grant order, one list per client
  logic [BURST_LEN_W-1:0] win_len_q      [WinDepth];
  logic [   ROW_ID_W-1:0] win_row_q      [WinDepth];
  logic [     RING_W-1:0] win_ring_q     [WinDepth];
  logic [       WinW-1:0] win_head_q;
  logic [       WinW-1:0] win_tail_q;
  logic [         WinW:0] win_count_q;
  logic [BURST_LEN_W-1:0] win_beat_q;
  logic                   win_pop;

  logic [BURST_LEN_W-1:0] est_len_q      [EstDepth];
  logic [       EstW-1:0] est_head_q;
  logic [       EstW-1:0] est_tail_q;
  logic [         EstW:0] est_count_q;
  logic [BURST_LEN_W-1:0] est_beat_q;
  logic                   est_fire;
  logic                   est_pop;

  // the request waiting in the AR register
  logic [ AXI_ADDR_W-1:0] granted_addr_q;
  logic [BURST_LEN_W-1:0] granted_len_q;

  logic                   halt_seen_q;

  assign win_pop  = store_we && (win_beat_q == win_len_q[win_head_q]);
  assign est_fire = est_dat_valid && est_dat_ready_i;
  assign est_pop  = est_fire && (est_beat_q == est_len_q[est_head_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_head_q  <= '0;
      win_tail_q  <= '0;
      win_count_q <= '0;
      win_beat_q  <= '0;
      est_head_q  <= '0;
      est_tail_q  <= '0;
      est_count_q <= '0;
      est_beat_q  <= '0;
      open_q      <= '0;
      left_q      <= '0;
      halt_seen_q <= 1'b0;
    end else if (flush_i) begin
      win_head_q  <= '0;
      win_tail_q  <= '0;
      win_count_q <= '0;
      win_beat_q  <= '0;
      est_head_q  <= '0;
      est_tail_q  <= '0;
      est_count_q <= '0;
      est_beat_q  <= '0;
      halt_seen_q <= 1'b0;
    end else begin
      if (halt_i) begin
        halt_seen_q <= 1'b1;
      end

      if (win_grant) begin
        win_len_q[win_tail_q]  <= win_granted.len;
        win_row_q[win_tail_q]  <= win_granted.row;
        win_ring_q[win_tail_q] <= win_granted.ring;
        win_tail_q             <= win_tail_q + 1'b1;
      end
      if (est_grant) begin
        est_len_q[est_tail_q] <= est_granted.len;
        est_tail_q            <= est_tail_q + 1'b1;
      end

      if (store_we) begin
        win_beat_q <= win_pop ? '0 : win_beat_q + 1'b1;
      end
      if (win_pop) begin
        win_head_q <= win_head_q + 1'b1;
      end
      win_count_q <= win_count_q + (WinW + 1)'(win_grant) - (WinW + 1)'(win_pop);

      if (est_fire) begin
        est_beat_q <= est_pop ? '0 : est_beat_q + 1'b1;
      end
      if (est_pop) begin
        est_head_q <= est_head_q + 1'b1;
      end
      est_count_q <= est_count_q + (EstW + 1)'(est_grant) - (EstW + 1)'(est_pop);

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
    if (win_grant || est_grant) begin
      granted_addr_q <= win_grant ? win_granted.addr : est_granted.addr;
      granted_len_q  <= win_grant ? win_granted.len : est_granted.len;
    end
  end

  // environment
  logic halt_q;
  logic flush_q;

  always_ff @(posedge clk_i) begin
    halt_q  <= halt_i;
    flush_q <= flush_i;
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!halt_i && !flush_i);
    end

    // a halt lasts until the flush, which comes once no burst is outstanding
    if (rst_ni && halt_q && !flush_q) begin
      assume (halt_i);
    end
    if (flush_i) begin
      assume (halt_i && !outstanding);
    end

    // beats only for open ids, strays only on ids that are neither open nor being opened
    if (rvalid_i && !rstray_i) begin
      assume (open_q[rid_i]);
    end
    if (rvalid_i && rstray_i) begin
      assume (!open_q[rid_i] && !(ar_fire && arid == rid_i));
    end
  end

  // properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (rready);

      // only a request taken at its port is granted an id, in the order taken
      if (win_grant) begin
        assert (win_wait_count_q != '0);
      end
      if (est_grant) begin
        assert (est_wait_count_q != '0);
      end
      assert (!(win_grant && est_grant));
      assert (win_wait_count_q <= 2'(WaitDepth) && est_wait_count_q <= 2'(WaitDepth));

      // ar carries the granted request on an id that is not outstanding
      if (ar_fire) begin
        assert (!open_q[arid]);
        assert (araddr == granted_addr_q);
        assert (arlen == AXI_LEN_W'(granted_len_q));
        assert (arsize == 3'd4 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000);
      end

      // no new ar during a halt
      if (halt_q && !flush_q && !$past(arvalid)) begin
        assert (!arvalid);
      end

      // the master counts a burst outstanding exactly until its last beat
      assert (outstanding == (arvalid || (open_q != '0)));

      // every window burst is stored once, beat by beat, in request order
      if (store_we) begin
        assert (win_count_q != '0);
        assert (store_waddr == {win_row_q[win_head_q], win_ring_q[win_head_q] + RING_W'(win_beat_q)});
      end

      // estimator bursts come back whole and in request order outside a halt
      if (est_fire && !halt_seen_q) begin
        assert (est_count_q != '0);
        assert (est_dat.last == (est_beat_q == est_len_q[est_head_q]));
      end

      assert (win_count_q <= (WinW + 1)'(WinDepth));
    end
  end

  // a stray beat is reported in the next cycle, in the flush as well, and a known one never
  logic stray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= 1'b0;
    end else begin
      stray_q <= r_fire && rstray_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (proto_err == stray_q);
    end
  end

  // lemmas on the master state, so that the proof closes by induction
  localparam int unsigned EstDataDepth = 4;

  // queue and slot of each allocated id, recorded at the grant
  logic [AXI_IDS-1:0]           owner_est_q;
  logic [AXI_IDS-1:0][WinW-1:0] owner_slot_q;

  always_ff @(posedge clk_i) begin
    if (win_grant) begin
      owner_est_q[u_dut.free_id]  <= 1'b0;
      owner_slot_q[u_dut.free_id] <= u_dut.u_win_order.wr_ptr_q;
    end
    if (est_grant) begin
      owner_est_q[u_dut.free_id]  <= 1'b1;
      owner_slot_q[u_dut.free_id] <= u_dut.u_est_order.wr_ptr_q;
    end
  end

  logic               win_flight;
  logic [AXI_IDS-1:0] win_slot_valid;
  logic [AXI_IDS-1:0] est_slot_valid;
  logic [AXI_IDS-1:0] awaiting_ar;
  logic [ AXI_ID_W:0] allocated_count;
  logic               est_chain_ok;
  logic [ CountW-1:0] est_index;
  logic [     EstW:0] est_done;

  assign win_flight = u_dut.win_read_q && u_dut.win_read_last_q;

  always_comb begin
    allocated_count = '0;
    for (int slot = 0; slot < AXI_IDS; slot++) begin
      win_slot_valid[slot] = (WinW + 1)'(WinW'(WinW'(slot) - u_dut.u_win_order.rd_ptr_q))
          < u_dut.u_win_order.count_q;
      est_slot_valid[slot] = (WinW + 1)'(WinW'(WinW'(slot) - u_dut.u_est_order.rd_ptr_q))
          < u_dut.u_est_order.count_q;
      awaiting_ar[slot] = u_dut.ar_valid_q && u_dut.ar_id_q == AXI_ID_W'(slot);
      allocated_count = allocated_count + (AXI_ID_W + 1)'(u_dut.allocated_q[slot]);
    end
  end

  // estimator beats past the order queue, oldest first, against the request list
  always_comb begin
    logic present;
    logic last;
    est_chain_ok = 1'b1;
    est_index    = CountW'(est_beat_q);
    est_done     = '0;
    for (int beat = 0; beat <= EstDataDepth; beat++) begin
      if (beat < EstDataDepth) begin
        present = 32'(beat) < 32'(u_dut.u_est_data.count_q);
        last    = u_dut.u_est_data.mem_q[2'(32'(u_dut.u_est_data.rd_ptr_q) + beat)].last;
      end else begin
        present = u_dut.est_read_q;
        last    = u_dut.est_read_last_q;
      end
      if (present) begin
        if (est_done >= est_count_q) begin
          est_chain_ok = 1'b0;
        end
        if (last != (est_index == CountW'(est_len_q[EstW'(est_head_q+est_done)]))) begin
          est_chain_ok = 1'b0;
        end
        if (last) begin
          est_done  = est_done + 1'b1;
          est_index = '0;
        end else begin
          est_index = est_index + 1'b1;
        end
      end
    end
  end

  // estimator list entry that an order queue slot holds, counted back from the tails
  function automatic logic [EstW-1:0] est_entry_at(logic [WinW-1:0] slot);
    logic [WinW:0] back;
    back = (WinW + 1)'(WinW'(u_dut.u_est_order.wr_ptr_q - slot));
    if (back == '0) begin
      back = (WinW + 1)'(AXI_IDS);
    end
    return EstW'(est_tail_q - EstW'(back));
  endfunction

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // request buffers against the requests taken
      assert (u_dut.u_win_req.count_q == win_wait_count_q);
      assert (u_dut.u_win_req.rd_ptr_q == win_wait_head_q);
      assert (u_dut.u_win_req.wr_ptr_q == win_wait_tail_q);
      assert (win_wait_tail_q == (win_wait_head_q ^ win_wait_count_q[0]));
      assert (u_dut.u_est_req.count_q == est_wait_count_q);
      assert (u_dut.u_est_req.rd_ptr_q == est_wait_head_q);
      assert (u_dut.u_est_req.wr_ptr_q == est_wait_tail_q);
      assert (est_wait_tail_q == (est_wait_head_q ^ est_wait_count_q[0]));
      for (int slot = 0; slot < WaitDepth; slot++) begin
        if (32'(1'(1'(slot) - win_wait_head_q)) < 32'(win_wait_count_q)) begin
          assert (u_dut.u_win_req.mem_q[slot] == win_wait_q[slot]);
        end
        if (32'(1'(1'(slot) - est_wait_head_q)) < 32'(est_wait_count_q)) begin
          assert (u_dut.u_est_req.mem_q[slot] == est_wait_q[slot]);
        end
      end

      // order queues hold every allocated id once
      assert (u_dut.u_win_order.count_q <= (WinW + 1)'(AXI_IDS));
      assert (u_dut.u_est_order.count_q <= (WinW + 1)'(AXI_IDS));
      assert (u_dut.u_win_order.wr_ptr_q == WinW'(u_dut.u_win_order.rd_ptr_q + u_dut.u_win_order.count_q));
      assert (u_dut.u_est_order.wr_ptr_q == WinW'(u_dut.u_est_order.rd_ptr_q + u_dut.u_est_order.count_q));
      assert (32'(u_dut.u_win_order.count_q) + 32'(u_dut.u_est_order.count_q) == 32'(allocated_count));
      if (win_flight) begin
        assert (32'(u_dut.u_win_order.count_q) + 32'(u_dut.u_est_order.count_q) < AXI_IDS);
      end
      for (int id = 0; id < AXI_IDS; id++) begin
        if (u_dut.allocated_q[id]) begin
          if (owner_est_q[id]) begin
            assert (est_slot_valid[owner_slot_q[id]]);
            assert (u_dut.u_est_order.mem_q[owner_slot_q[id]].id == AXI_ID_W'(id));
          end else begin
            assert (win_slot_valid[owner_slot_q[id]]);
            assert (u_dut.u_win_order.mem_q[owner_slot_q[id]].id == AXI_ID_W'(id));
          end
        end
      end
      for (int slot = 0; slot < AXI_IDS; slot++) begin
        if (win_slot_valid[slot]) begin
          assert (u_dut.allocated_q[u_dut.u_win_order.mem_q[slot].id]);
          assert (!owner_est_q[u_dut.u_win_order.mem_q[slot].id]);
          assert (owner_slot_q[u_dut.u_win_order.mem_q[slot].id] == WinW'(slot));
        end
        if (est_slot_valid[slot]) begin
          assert (u_dut.allocated_q[u_dut.u_est_order.mem_q[slot].id]);
          assert (owner_est_q[u_dut.u_est_order.mem_q[slot].id]);
          assert (owner_slot_q[u_dut.u_est_order.mem_q[slot].id] == WinW'(slot));
        end
      end

      // id table against the slave
      assert (open_q == u_dut.open_q);
      for (int id = 0; id < AXI_IDS; id++) begin
        if (awaiting_ar[id]) begin
          assert (u_dut.allocated_q[id] && !open_q[id] && !u_dut.returned_q[id]);
          assert (u_dut.received_q[id] == '0);
        end
        if (open_q[id]) begin
          assert (u_dut.allocated_q[id] && !u_dut.returned_q[id]);
          assert (left_q[id] != '0 && left_q[id] <= CountW'(burst_len_q[id]) + 1'b1);
          assert (u_dut.received_q[id] + left_q[id] == CountW'(burst_len_q[id]) + 1'b1);
        end
        if (u_dut.allocated_q[id] && !open_q[id] && !awaiting_ar[id]) begin
          assert (u_dut.returned_q[id]);
          assert (u_dut.received_q[id] == CountW'(burst_len_q[id]) + 1'b1);
        end
      end
      if (u_dut.ar_valid_q) begin
        assert (u_dut.ar_addr_q == granted_addr_q && u_dut.ar_len_q == granted_len_q);
      end
      for (int slot = 0; slot < AXI_IDS; slot++) begin
        if (win_slot_valid[slot]) begin
          assert (u_dut.u_win_order.mem_q[slot].len ==
                  (awaiting_ar[u_dut.u_win_order.mem_q[slot].id] ? u_dut.ar_len_q
                   : burst_len_q[u_dut.u_win_order.mem_q[slot].id]));
        end
        if (est_slot_valid[slot]) begin
          assert (u_dut.u_est_order.mem_q[slot].len ==
                  (awaiting_ar[u_dut.u_est_order.mem_q[slot].id] ? u_dut.ar_len_q
                   : burst_len_q[u_dut.u_est_order.mem_q[slot].id]));
        end
      end

      // window list against the order queue, one burst behind while its last beat is stored
      assert (win_tail_q == u_dut.u_win_order.wr_ptr_q);
      assert (win_head_q == WinW'(u_dut.u_win_order.rd_ptr_q - win_flight));
      assert (win_count_q == u_dut.u_win_order.count_q + win_flight);
      for (int slot = 0; slot < AXI_IDS; slot++) begin
        if (win_slot_valid[slot]) begin
          assert (win_len_q[slot] == u_dut.u_win_order.mem_q[slot].len);
          assert (win_row_q[slot] == u_dut.u_win_order.mem_q[slot].row);
          assert (win_ring_q[slot] == u_dut.u_win_order.mem_q[slot].ring);
        end
      end
      if (u_dut.win_read_q) begin
        assert (win_count_q != '0);
        assert (u_dut.win_read_last_q == (win_beat_q == win_len_q[win_head_q]));
        assert (u_dut.win_read_addr_q == {win_row_q[win_head_q], win_ring_q[win_head_q] + RING_W'(win_beat_q)});
      end
      if (u_dut.win_read_q && !u_dut.win_read_last_q) begin
        assert (u_dut.win_position_q == CountW'(win_beat_q) + 1'b1);
      end
      if (!u_dut.win_read_q) begin
        assert (u_dut.win_position_q == CountW'(win_beat_q));
      end
      if (win_flight || u_dut.u_win_order.count_q == '0) begin
        assert (u_dut.win_position_q == '0);
      end
      if (u_dut.u_win_order.count_q != '0) begin
        assert (u_dut.win_position_q <= CountW'(u_dut.u_win_order.mem_q[u_dut.u_win_order.rd_ptr_q].len));
      end

      // estimator list against the order queue and the beats in flight
      assert (32'(u_dut.u_est_data.count_q) + 32'(u_dut.est_read_q) <= EstDataDepth);
      assert (u_dut.u_est_data.wr_ptr_q == 2'(u_dut.u_est_data.rd_ptr_q + u_dut.u_est_data.count_q));
      if (u_dut.u_est_order.count_q != '0) begin
        assert (u_dut.est_position_q <= CountW'(u_dut.u_est_order.mem_q[u_dut.u_est_order.rd_ptr_q].len));
      end else begin
        assert (u_dut.est_position_q == '0);
      end
      if (!halt_seen_q) begin
        assert (est_count_q <= (EstW + 1)'(EstDepth));
        assert (est_tail_q == EstW'(est_head_q + est_count_q));
        assert (est_chain_ok);
        assert (u_dut.est_position_q == est_index);
        assert (est_count_q == (EstW + 1)'(u_dut.u_est_order.count_q) + est_done);
        for (int slot = 0; slot < AXI_IDS; slot++) begin
          if (est_slot_valid[slot]) begin
            assert (est_len_q[est_entry_at(WinW'(slot))] == u_dut.u_est_order.mem_q[slot].len);
          end
        end
      end
    end
  end

  // reachability
  logic window_done_q;
  logic all_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_done_q <= 1'b0;
      all_open_q    <= 1'b0;
    end else begin
      if (win_pop) begin
        window_done_q <= 1'b1;
      end
      if (open_q == '1) begin
        all_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (ar_fire && arid == '0 && window_done_q);
      cover (win_pop && win_len_q[win_head_q] == BURST_LEN_W'(2));
      cover (est_pop);
      cover (ar_fire && arid == AXI_ID_W'(1) && win_count_q == '0);
      cover (proto_err);
      cover (flush_i);
      cover (flush_i && r_fire && rstray_i);
      cover (open_q == '1);
      cover (all_open_q && win_pop && win_len_q[win_head_q] == BURST_LEN_W'(AXI_MAX_BEATS - 1));
    end
  end

endmodule
