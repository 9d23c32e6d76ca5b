module tcn_fetch_axi_rd
  import tcn_pkg::*;
  import tcn_fetch_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             halt_i,
    input logic [TAG_W-1:0] tag_i,

    input  logic           win_req_valid_i,
    output logic           win_req_ready_o,
    input  tcn_fetch_req_t win_req_i,

    input  logic      est_req_valid_i,
    output logic      est_req_ready_o,
    input  tcn_rreq_t est_req_i,
    output logic      est_dat_valid_o,
    input  logic      est_dat_ready_i,
    output tcn_rdat_t est_dat_o,

    output logic                    store_we_o,
    output logic [STORE_ADDR_W-1:0] store_waddr_o,
    output logic [  AXI_DATA_W-1:0] store_wdata_o,
    output logic [       SEQ_W-1:0] win_drained_o,

    output logic         outstanding_o,
    output logic         allocated_o,
    output logic         err_valid_o,
    output tcn_axi_err_t err_o,
    output logic         proto_err_o,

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

  localparam int unsigned CountW = BURST_LEN_W + 1;
  localparam int unsigned EstFifoDepth = 4;
  localparam int unsigned EstFifoCountW = $clog2(EstFifoDepth + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [BURST_LEN_W-1:0] len;
  } est_order_t;

  // id table
  logic             [       AXI_IDS-1:0]                 allocated_q;
  logic             [       AXI_IDS-1:0]                 open_q;
  logic             [       AXI_IDS-1:0]                 returned_q;
  logic             [       AXI_IDS-1:0]                 err_seen_q;
  logic             [       AXI_IDS-1:0]                 estimator_q;
  logic             [       AXI_IDS-1:0][    CountW-1:0] received_q;
  logic             [       AXI_IDS-1:0][AXI_ADDR_W-1:0] burst_addr_q;

  logic                                                  ar_valid_q;
  logic             [      AXI_ID_W-1:0]                 ar_id_q;
  logic             [    AXI_ADDR_W-1:0]                 ar_addr_q;
  logic             [   BURST_LEN_W-1:0]                 ar_len_q;

  // client request buffers
  logic                                                  ready_enable_q;
  logic                                                  win_buffer_ready;
  logic                                                  win_valid;
  tcn_fetch_req_t                                        win_req;
  logic                                                  est_buffer_ready;
  logic                                                  est_valid;
  tcn_rreq_t                                             est_req;

  logic                                                  free_found;
  logic             [      AXI_ID_W-1:0]                 free_id;
  logic                                                  ar_slot_free;
  logic                                                  grant_window;
  logic                                                  grant_estimator;
  logic                                                  issue;
  logic                                                  prefer_estimator_q;

  // client order
  logic                                                  win_order_valid;
  logic                                                  win_order_pop;
  tcn_fetch_order_t                                      win_order_in;
  tcn_fetch_order_t                                      win_order;
  logic                                                  est_order_valid;
  logic                                                  est_order_pop;
  est_order_t                                            est_order_in;
  est_order_t                                            est_order;

  // drains
  logic             [        CountW-1:0]                 win_position_q;
  logic             [        CountW-1:0]                 est_position_q;
  logic                                                  win_beat_ready;
  logic                                                  est_beat_ready;
  logic                                                  win_drain;
  logic                                                  est_drain;
  logic                                                  drain_turn_q;
  logic                                                  reorder_re;
  logic             [REORDER_ADDR_W-1:0]                 reorder_raddr;
  logic             [    AXI_DATA_W-1:0]                 reorder_rdata;

  logic                                                  win_read_q;
  logic                                                  win_read_last_q;
  logic                                                  win_read_row_end_q;
  logic             [  STORE_ADDR_W-1:0]                 win_read_addr_q;
  logic             [         SEQ_W-1:0]                 win_drained_q;
  logic                                                  est_read_q;
  logic                                                  est_read_last_q;
  logic             [ EstFifoCountW-1:0]                 est_fifo_count;
  logic                                                  est_credit;

  // r channel
  logic                                                  r_beat;
  logic                                                  r_known;
  logic                                                  r_error;
  logic                                                  err_valid_q;
  tcn_axi_err_t                                          err_q;
  logic                                                  proto_err_q;

  // the top gates rready with rst_ni
  assign m_axi_rready_o = 1'b1;
  assign r_beat         = m_axi_rvalid_i;
  assign r_known        = open_q[m_axi_rid_i];
  assign r_error        = m_axi_rresp_i[1];

  // free id
  always_comb begin
    free_found = 1'b0;
    free_id    = '0;
    for (int i = AXI_IDS - 1; i >= 0; i--) begin
      if (!allocated_q[i]) begin
        free_found = 1'b1;
        free_id    = AXI_ID_W'(i);
      end
    end
  end

  // client request buffers
  // each client gets a two-entry buffer, so that its ready comes from flops and it can still
  // hand over one request per cycle. the readies stay low until the first edge after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_enable_q <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
    end
  end

  assign win_req_ready_o = ready_enable_q && win_buffer_ready;
  assign est_req_ready_o = ready_enable_q && est_buffer_ready;

  // fill levels unused
  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (tcn_fetch_req_t),
      .DEPTH(2)
  ) u_win_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (win_req_valid_i && ready_enable_q),
      .in_ready_o (win_buffer_ready),
      .in_data_i  (win_req_i),
      .out_valid_o(win_valid),
      .out_ready_i(grant_window),
      .out_data_o (win_req),
      .count_o    ()
  );

  tcn_fifo #(
      .T    (tcn_rreq_t),
      .DEPTH(2)
  ) u_est_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (est_req_valid_i && ready_enable_q),
      .in_ready_o (est_buffer_ready),
      .in_data_i  (est_req_i),
      .out_valid_o(est_valid),
      .out_ready_i(grant_estimator),
      .out_data_o (est_req),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // request arbitration
  assign ar_slot_free = !ar_valid_q || m_axi_arready_i;
  assign issue = ar_slot_free && free_found && !halt_i && (win_valid || est_valid);
  assign grant_estimator = issue && est_valid && (prefer_estimator_q || !win_valid);
  assign grant_window = issue && !grant_estimator;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q         <= 1'b0;
      prefer_estimator_q <= 1'b0;
    end else if (flush_i) begin
      ar_valid_q         <= 1'b0;
      prefer_estimator_q <= 1'b0;
    end else begin
      if (ar_slot_free) begin
        ar_valid_q <= issue;
      end
      if (issue && win_valid && est_valid) begin
        prefer_estimator_q <= grant_window;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_id_q   <= free_id;
      ar_addr_q <= grant_window ? win_req.addr : est_req.addr;
      ar_len_q  <= grant_window ? win_req.len : est_req.len;
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = ar_id_q;
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = AXI_LEN_W'(ar_len_q);
  assign m_axi_arsize_o  = 3'd4;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;

  // id table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
      open_q      <= '0;
      returned_q  <= '0;
      err_seen_q  <= '0;
      estimator_q <= '0;
      received_q  <= '0;
    end else if (flush_i) begin
      allocated_q <= '0;
      open_q      <= '0;
      returned_q  <= '0;
      err_seen_q  <= '0;
      estimator_q <= '0;
      received_q  <= '0;
    end else begin
      if (win_order_pop) begin
        allocated_q[win_order.id] <= 1'b0;
      end
      if (est_order_pop) begin
        allocated_q[est_order.id] <= 1'b0;
      end
      if (r_beat && r_known) begin
        if (received_q[m_axi_rid_i] != CountW'(AXI_MAX_BEATS)) begin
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
      if (ar_valid_q && m_axi_arready_i) begin
        open_q[ar_id_q] <= 1'b1;
      end
      if (issue) begin
        allocated_q[free_id] <= 1'b1;
        returned_q[free_id]  <= 1'b0;
        err_seen_q[free_id]  <= 1'b0;
        estimator_q[free_id] <= grant_estimator;
        received_q[free_id]  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      burst_addr_q[free_id] <= grant_window ? win_req.addr : est_req.addr;
    end
  end

  // reorder buffer
  tcn_sram_1r1w #(
      .DEPTH(REORDER_DEPTH),
      .WIDTH(AXI_DATA_W),
      .READ_HOLD(1'b0)
  ) u_reorder (
      .clk_i  (clk_i),
      .we_i   (r_beat && r_known),
      .wlane_i(1'b1),
      .waddr_i({m_axi_rid_i, received_q[m_axi_rid_i][BURST_LEN_W-1:0]}),
      .wdata_i(m_axi_rdata_i),
      .re_i   (reorder_re),
      .raddr_i(reorder_raddr),
      .rdata_o(reorder_rdata)
  );

  // order queues
  assign win_order_in = '{
          id: free_id,
          len: win_req.len,
          row: win_req.row,
          ring: win_req.ring,
          row_end: win_req.row_end
      };
  assign est_order_in = '{id: free_id, len: est_req.len};

  // an order queue holds one entry per ID, so it never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (tcn_fetch_order_t),
      .DEPTH(AXI_IDS)
  ) u_win_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (grant_window),
      .in_ready_o (),
      .in_data_i  (win_order_in),
      .out_valid_o(win_order_valid),
      .out_ready_i(win_order_pop),
      .out_data_o (win_order),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (est_order_t),
      .DEPTH(AXI_IDS)
  ) u_est_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (grant_estimator),
      .in_ready_o (),
      .in_data_i  (est_order_in),
      .out_valid_o(est_order_valid),
      .out_ready_i(est_order_pop),
      .out_data_o (est_order),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // drain arbitration
  // a burst whose rlast came early is drained as if complete, so a short
  // response cannot hang the client.
  assign win_beat_ready = win_order_valid
                          && ((received_q[win_order.id] > win_position_q) || returned_q[win_order.id]);
  assign est_credit = (32'(est_fifo_count) + 32'(est_read_q)) < EstFifoDepth;
  assign est_beat_ready = est_order_valid && est_credit
                          && ((received_q[est_order.id] > est_position_q) || returned_q[est_order.id]);
  assign est_drain = est_beat_ready && (drain_turn_q || !win_beat_ready);
  assign win_drain = win_beat_ready && !est_drain;
  assign win_order_pop = win_drain && (win_position_q == CountW'(win_order.len));
  assign est_order_pop = est_drain && (est_position_q == CountW'(est_order.len));
  assign reorder_re = win_drain || est_drain;
  assign reorder_raddr  = est_drain ? {est_order.id, est_position_q[BURST_LEN_W-1:0]}
                                    : {win_order.id, win_position_q[BURST_LEN_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_position_q <= '0;
      est_position_q <= '0;
      drain_turn_q   <= 1'b0;
      win_read_q     <= 1'b0;
      est_read_q     <= 1'b0;
      win_drained_q  <= '0;
    end else if (flush_i) begin
      win_position_q <= '0;
      est_position_q <= '0;
      drain_turn_q   <= 1'b0;
      win_read_q     <= 1'b0;
      est_read_q     <= 1'b0;
      win_drained_q  <= '0;
    end else begin
      win_read_q <= win_drain;
      est_read_q <= est_drain;
      if (win_drain && est_beat_ready) begin
        drain_turn_q <= 1'b1;
      end else if (est_drain) begin
        drain_turn_q <= 1'b0;
      end
      if (win_drain) begin
        win_position_q <= win_order_pop ? '0 : win_position_q + 1'b1;
      end
      if (est_drain) begin
        est_position_q <= est_order_pop ? '0 : est_position_q + 1'b1;
      end
      if (win_read_q && win_read_last_q && win_read_row_end_q) begin
        win_drained_q <= win_drained_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_drain) begin
      win_read_last_q    <= win_order_pop;
      win_read_row_end_q <= win_order.row_end;
      win_read_addr_q <= {win_order.row, win_order.ring + win_position_q[RING_W-1:0]};
    end
    if (est_drain) begin
      est_read_last_q <= est_order_pop;
    end
  end

  // window beats go straight from the reorder buffer into the row store
  assign store_we_o    = win_read_q;
  assign store_waddr_o = win_read_addr_q;
  assign store_wdata_o = reorder_rdata;
  assign win_drained_o = win_drained_q;

  // estimator data, dropped at the drain during a halt
  // the drain reads only with a free entry counted, so the ready is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (tcn_rdat_t),
      .DEPTH(EstFifoDepth)
  ) u_est_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (est_read_q && !halt_i),
      .in_ready_o (),
      .in_data_i  ('{data: reorder_rdata, last: est_read_last_q}),
      .out_valid_o(est_dat_valid_o),
      .out_ready_i(est_dat_ready_i),
      .out_data_o (est_dat_o),
      .count_o    (est_fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (flush_i) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= r_beat && r_known && r_error && !err_seen_q[m_axi_rid_i];
    end
  end

  // the flush does not clear a stray report, so a beat taken in the flush cycle is counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q <= 1'b0;
    end else begin
      proto_err_q <= r_beat && !r_known;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_beat && r_known && r_error && !err_seen_q[m_axi_rid_i]) begin
      err_q.write  <= 1'b0;
      err_q.resp   <= m_axi_rresp_i;
      err_q.addr   <= burst_addr_q[m_axi_rid_i];
      err_q.tag    <= tag_i;
      err_q.client <= estimator_q[m_axi_rid_i] ? CLIENT_ESTIMATOR : CLIENT_WINDOW;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign proto_err_o = proto_err_q;
  assign outstanding_o = ar_valid_q || (open_q != '0);

  // a buffered request counts, so that the clock gate stays open until it is granted
  assign allocated_o = (allocated_q != '0) || win_valid || est_valid || win_read_q || est_read_q ||
                       est_dat_valid_o;

endmodule
