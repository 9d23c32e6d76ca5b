module tcn_ltm_wr
  import tcn_pkg::AXI_ID_W;
  import tcn_pkg::AXI_IDS;
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_LEN_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_STRB_W;
  import tcn_pkg::BURST_LEN_W;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic halt_i,
    input logic flush_i,

    input  logic            [WR_CLIENTS-1:0] beat_valid_i,
    output logic            [WR_CLIENTS-1:0] beat_ready_o,
    input  tcn_ltm_wbeat_t  [WR_CLIENTS-1:0] beat_i,
    input  logic            [WR_CLIENTS-1:0] burst_valid_i,
    output logic            [WR_CLIENTS-1:0] burst_ready_o,
    input  tcn_ltm_wburst_t [WR_CLIENTS-1:0] burst_i,

    output logic             idle_o,
    output logic             err_valid_o,
    output tcn_ltm_axi_err_t err_o,
    output logic             proto_err_o,

    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o
);

  localparam int unsigned StageBeats = 32;
  localparam int unsigned QueueBursts = 4;
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int unsigned CreditW = $clog2(AXI_IDS + 1);
  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;

  typedef struct packed {
    logic [WR_CLIENT_W-1:0] client;
    logic [BURST_LEN_W-1:0] len;
  } order_t;

  typedef struct packed {
    tcn_ltm_wbeat_t beat;
    logic           last;
  } w_beat_t;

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

  // the staging and the idle flag see the halt a cycle late, so that no client ready or idle
  // output follows the halt input through logic
  logic halt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
    end else begin
      halt_q <= halt_i;
    end
  end

  // client staging
  logic            [ WR_CLIENTS-1:0] head_valid;
  tcn_ltm_wburst_t [ WR_CLIENTS-1:0] head;
  logic            [ WR_CLIENTS-1:0] head_take;
  logic                              read;
  logic            [WR_CLIENT_W-1:0] read_client;
  tcn_ltm_wbeat_t                    read_beat;
  logic                              staged;

  tcn_ltm_wr_stage #(
      .STAGE_BEATS (StageBeats),
      .QUEUE_BURSTS(QueueBursts)
  ) u_stage (
      .clk_i        (clk_gated),
      .rst_ni       (rst_ni),
      .halt_i       (halt_q),
      .flush_i      (flush_i),
      .beat_valid_i (beat_valid_i),
      .beat_ready_o (beat_ready_o),
      .beat_i       (beat_i),
      .burst_valid_i(burst_valid_i),
      .burst_ready_o(burst_ready_o),
      .burst_i      (burst_i),
      .head_valid_o (head_valid),
      .head_o       (head),
      .head_take_i  (head_take),
      .read_i       (read),
      .read_client_i(read_client),
      .read_beat_o  (read_beat),
      .staged_o     (staged)
  );

  // id pool
  logic [ AXI_IDS-1:0]                  id_reserved_q;
  logic [ AXI_IDS-1:0]                  id_issued_q;
  logic [ AXI_IDS-1:0][WR_CLIENT_W-1:0] id_client_q;
  logic                                 id_available;
  logic [AXI_ID_W-1:0]                  free_id;

  always_comb begin
    id_available = 1'b0;
    free_id      = '0;
    for (int id = AXI_IDS - 1; id >= 0; id--) begin
      if (!id_reserved_q[id]) begin
        id_available = 1'b1;
        free_id      = AXI_ID_W'(id);
      end
    end
  end

  // address channel, round robin between clients at burst boundaries
  logic                   aw_valid_q;
  logic [   AXI_ID_W-1:0] aw_id_q;
  logic [ AXI_ADDR_W-1:0] aw_addr_q;
  logic [BURST_LEN_W-1:0] aw_len_q;
  logic                   aw_handshake;
  logic                   aw_slot_free;
  logic [ WR_CLIENTS-1:0] aw_request;
  logic [WR_CLIENT_W-1:0] aw_client;
  logic [WR_CLIENT_W-1:0] aw_turn_q;
  logic                   issue;

  assign aw_handshake = aw_valid_q && m_axi_awready_i;
  assign aw_slot_free = !aw_valid_q || m_axi_awready_i;
  assign aw_request   = head_valid & {WR_CLIENTS{aw_slot_free && id_available && !halt_i}};
  assign issue        = (aw_request != '0);

  always_comb begin
    head_take = '0;
    aw_client = '0;
    for (int offset = WR_CLIENTS; offset >= 1; offset--) begin
      logic [WR_CLIENT_W-1:0] index;
      index = aw_turn_q + WR_CLIENT_W'(offset);
      if (aw_request[index]) begin
        head_take = WR_CLIENTS'(1) << index;
        aw_client = index;
      end
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_turn_q  <= '0;
    end else if (flush_i) begin
      aw_valid_q <= 1'b0;
      aw_turn_q  <= '0;
    end else begin
      if (aw_slot_free) begin
        aw_valid_q <= issue;
      end
      if (issue) begin
        aw_turn_q <= aw_client;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (issue) begin
      aw_id_q   <= free_id;
      aw_addr_q <= head[aw_client].addr;
      aw_len_q  <= head[aw_client].len;
    end
  end

  assign m_axi_awid_o    = aw_id_q;
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = AXI_LEN_W'(aw_len_q);
  assign m_axi_awsize_o  = AxiSize16;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awcache_o = AxiCacheModifiable;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_awvalid_o = aw_valid_q;

  // bursts in AW order, one entry per id, so the queue never fills
  logic   order_valid;
  logic   order_pop;
  order_t order_in;
  order_t order_head;

  assign order_in = '{client: aw_client, len: head[aw_client].len};

  // verilator lint_off PINCONNECTEMPTY
  tcn_fifo #(
      .T    (order_t),
      .DEPTH(AXI_IDS)
  ) u_order (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (issue),
      .in_ready_o (),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // beat reads, only for bursts whose AW handshake is done
  logic    [       CreditW-1:0] w_credit_q;
  logic    [   BURST_LEN_W-1:0] read_beat_q;
  logic                         read_last;
  logic                         read_pending_q;
  logic                         read_last_q;
  logic    [PrefetchCountW-1:0] prefetch_count;
  logic                         prefetch_valid;
  logic                         prefetch_pop;
  w_beat_t                      prefetch_beat;
  // reads are issued only with a free entry counted, so this ready is only watched by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic                         prefetch_ready;
  // verilator lint_on UNUSEDSIGNAL

  assign read = order_valid && (w_credit_q != '0)
                && ((32'(prefetch_count) + 32'(read_pending_q)) < PrefetchDepth);
  assign read_client = order_head.client;
  assign read_last = (read_beat_q == order_head.len);
  assign order_pop = read && read_last;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      w_credit_q     <= '0;
      read_beat_q    <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      w_credit_q     <= '0;
      read_beat_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (aw_handshake != order_pop) begin
        w_credit_q <= aw_handshake ? w_credit_q + 1'b1 : w_credit_q - 1'b1;
      end
      if (read) begin
        read_beat_q <= read_last ? '0 : read_beat_q + 1'b1;
      end
      if (read || read_pending_q) begin
        read_pending_q <= read;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (read) begin
      read_last_q <= read_last;
    end
  end

  tcn_fifo #(
      .T    (w_beat_t),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (prefetch_ready),
      .in_data_i  ('{beat: read_beat, last: read_last_q}),
      .out_valid_o(prefetch_valid),
      .out_ready_i(prefetch_pop),
      .out_data_o (prefetch_beat),
      .count_o    (prefetch_count)
  );

  // data channel
  logic                  w_valid_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic                  w_last_q;

  assign prefetch_pop = prefetch_valid && (!w_valid_q || m_axi_wready_i);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (flush_i) begin
      w_valid_q <= 1'b0;
    end else if (prefetch_pop || m_axi_wready_i) begin
      w_valid_q <= prefetch_pop;
    end
  end

  // strobes are dropped when the beat is loaded, so a beat already on the bus keeps its payload
  always_ff @(posedge clk_gated) begin
    if (prefetch_pop) begin
      w_data_q <= prefetch_beat.beat.data;
      w_strb_q <= halt_i ? '0 : prefetch_beat.beat.strb;
      w_last_q <= prefetch_beat.last;
    end
  end

  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;
  assign m_axi_wvalid_o = w_valid_q;

  // response channel
  logic                  b_match;
  logic                  b_valid_q;
  logic                  b_hit_q;
  logic [  AXI_ID_W-1:0] b_id_q;
  logic [           1:0] b_resp_q;
  logic [AXI_ADDR_W-1:0] b_addr;

  // the block top gates this ready with the reset, so it is low in reset and high in the
  // first cycle after
  assign m_axi_bready_o = 1'b1;

  // a response is matched against the ids whose AW handshake is done, so a stray response
  // in the cycle of an AW handshake is not taken for that burst
  assign b_match = m_axi_bvalid_i && id_issued_q[m_axi_bid_i];

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_hit_q   <= 1'b0;
    end else if (flush_i) begin
      b_valid_q <= m_axi_bvalid_i;
      b_hit_q   <= 1'b0;
    end else if (m_axi_bvalid_i || b_valid_q) begin
      b_valid_q <= m_axi_bvalid_i;
      b_hit_q   <= b_match;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (m_axi_bvalid_i) begin
      b_id_q   <= m_axi_bid_i;
      b_resp_q <= m_axi_bresp_i;
    end
  end

  // only a response for an issued id reads the table, so a stray one for the id being
  // allocated cannot read the word written in the same cycle
  tcn_sram_1r1w #(
      .DEPTH    (AXI_IDS),
      .WIDTH    (AXI_ADDR_W),
      .READ_HOLD(1'b0)
  ) u_addr_table (
      .clk_i  (clk_gated),
      .we_i   (issue),
      .wlane_i(1'b1),
      .waddr_i(free_id),
      .wdata_i(head[aw_client].addr),
      .re_i   (b_match),
      .raddr_i(m_axi_bid_i),
      .rdata_o(b_addr)
  );

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      id_reserved_q <= '0;
      id_issued_q   <= '0;
    end else if (flush_i) begin
      id_reserved_q <= '0;
      id_issued_q   <= '0;
    end else begin
      for (int id = 0; id < AXI_IDS; id++) begin
        if (issue && (free_id == AXI_ID_W'(id))) begin
          id_reserved_q[id] <= 1'b1;
        end else if (b_match && (m_axi_bid_i == AXI_ID_W'(id))) begin
          id_reserved_q[id] <= 1'b0;
        end
        if (aw_handshake && (aw_id_q == AXI_ID_W'(id))) begin
          id_issued_q[id] <= 1'b1;
        end else if (b_match && (m_axi_bid_i == AXI_ID_W'(id))) begin
          id_issued_q[id] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (issue) begin
      id_client_q[free_id] <= aw_client;
    end
  end

  // errors
  logic             err_valid_q;
  tcn_ltm_axi_err_t err_q;
  logic             proto_err_q;
  logic             b_error;

  assign b_error = b_hit_q && b_resp_q[1];

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (flush_i) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= b_error;
    end
  end

  // nothing is outstanding in a flush, so a response taken in the flush cycle or the one
  // before is a stray and is still reported
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q <= 1'b0;
    end else begin
      proto_err_q <= b_valid_q && !b_hit_q;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (b_error) begin
      err_q <= '{write: 1'b1, resp: b_resp_q, addr: b_addr, source: id_client_q[b_id_q]};
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;
  assign proto_err_o = proto_err_q;

  // status
  logic outstanding;

  assign outstanding = (id_reserved_q != '0) || order_valid || read_pending_q || prefetch_valid
                       || w_valid_q || b_valid_q;

  // during a halt the beats of bursts that were never issued stay until the flush
  assign idle_o = !outstanding && (halt_q || !staged);

  assign unit_busy = outstanding || staged || (beat_valid_i != '0) || (burst_valid_i != '0)
                     || m_axi_bvalid_i || err_valid_q || proto_err_q;

endmodule
