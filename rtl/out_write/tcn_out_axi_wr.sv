module tcn_out_axi_wr
  import tcn_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 64,
    parameter int unsigned QUEUE_BURSTS = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic halt_i,
    input logic flush_i,

    // burst assembly
    output logic                          ready_o,
    input  logic                          reserve_i,
    input  logic        [BURST_LEN_W-1:0] reserve_len_i,
    input  logic                          beat_valid_i,
    input  tcn_wdat_t                     beat_i,
    input  logic                          burst_valid_i,
    input  logic        [ AXI_ADDR_W-1:0] burst_addr_i,
    input  logic        [BURST_LEN_W-1:0] burst_len_i,
    input  tcn_client_e                   burst_client_i,
    input  logic        [      TAG_W-1:0] burst_tag_i,

    // responses
    output logic                     complete_valid_o,
    output tcn_client_e              complete_client_o,
    output logic         [TAG_W-1:0] complete_tag_o,
    output logic                     err_valid_o,
    output tcn_axi_err_t             err_o,
    output logic                     proto_err_o,
    output logic                     idle_o,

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

  localparam int unsigned BeatCountW = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned BurstCountW = $clog2(QUEUE_BURSTS + 1);
  localparam int unsigned CreditW = $clog2(AXI_IDS + 1);
  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
    tcn_client_e            client;
    logic [TAG_W-1:0]       tag;
  } burst_t;

  // buffer and queue reservations
  logic [ BeatCountW-1:0] beats_reserved_q;
  logic [BurstCountW-1:0] bursts_reserved_q;
  logic                   buffer_pop;
  logic                   queue_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_reserved_q  <= '0;
      bursts_reserved_q <= '0;
    end else if (flush_i) begin
      beats_reserved_q  <= '0;
      bursts_reserved_q <= '0;
    end else begin
      if (reserve_i || buffer_pop) begin
        beats_reserved_q <= beats_reserved_q
                          + (reserve_i ? BeatCountW'(reserve_len_i) + 1'b1 : '0)
                          - BeatCountW'(buffer_pop);
      end
      if (reserve_i != queue_pop) begin
        bursts_reserved_q <= reserve_i ? bursts_reserved_q + 1'b1 : bursts_reserved_q - 1'b1;
      end
    end
  end

  // room for a full burst is asked, so the grant does not depend on the client's length
  assign ready_o = (32'(beats_reserved_q) + AXI_MAX_BEATS <= BUFFER_BEATS) &&
                   (32'(bursts_reserved_q) < QUEUE_BURSTS);

  // data buffer and burst queue
  logic      buffer_valid;
  tcn_wdat_t buffer_beat;
  burst_t    queue_in;
  burst_t    queue_head;
  logic      queue_valid;
  // space is reserved at the grant, so these readies are only watched by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic      buffer_ready;
  logic      queue_ready;
  // verilator lint_on UNUSEDSIGNAL

  tcn_out_beat_fifo #(
      .WIDTH($bits(tcn_wdat_t)),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (beat_valid_i),
      .in_ready_o (buffer_ready),
      .in_data_i  (beat_i),
      .out_valid_o(buffer_valid),
      .out_ready_i(buffer_pop),
      .out_data_o (buffer_beat)
  );

  assign queue_in = '{
          addr: burst_addr_i,
          len: burst_len_i,
          client: burst_client_i,
          tag: burst_tag_i
      };

  tcn_fifo #(
      .T    (burst_t),
      .DEPTH(QUEUE_BURSTS)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (burst_valid_i),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // id pool
  logic        [ AXI_IDS-1:0] id_reserved_q;
  logic        [ AXI_IDS-1:0] id_issued_q;
  tcn_client_e                id_client_q   [AXI_IDS];
  logic        [   TAG_W-1:0] id_tag_q      [AXI_IDS];
  logic                       id_available;
  logic        [AXI_ID_W-1:0] free_id;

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

  // address channel
  logic                   aw_valid_q;
  logic [   AXI_ID_W-1:0] aw_id_q;
  logic [ AXI_ADDR_W-1:0] aw_addr_q;
  logic [BURST_LEN_W-1:0] aw_len_q;
  logic                   aw_handshake;

  assign aw_handshake = aw_valid_q && m_axi_awready_i;
  assign queue_pop    = queue_valid && id_available && !halt_i && (!aw_valid_q || m_axi_awready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (flush_i) begin
      aw_valid_q <= 1'b0;
    end else if (queue_pop || aw_handshake) begin
      aw_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      aw_id_q   <= free_id;
      aw_addr_q <= queue_head.addr;
      aw_len_q  <= queue_head.len;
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

  // data channel
  logic [   CreditW-1:0] w_credit_q;
  logic                  w_valid_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic                  w_last_q;
  logic                  w_done;

  assign buffer_pop = buffer_valid && (w_credit_q != '0) && (!w_valid_q || m_axi_wready_i);
  assign w_done     = buffer_pop && buffer_beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_credit_q <= '0;
      w_valid_q  <= 1'b0;
    end else if (flush_i) begin
      w_credit_q <= '0;
      w_valid_q  <= 1'b0;
    end else begin
      if (aw_handshake != w_done) begin
        w_credit_q <= aw_handshake ? w_credit_q + 1'b1 : w_credit_q - 1'b1;
      end
      if (buffer_pop || m_axi_wready_i) begin
        w_valid_q <= buffer_pop;
      end
    end
  end

  // strobes are dropped when the beat is loaded, so a beat already on the bus keeps its payload
  always_ff @(posedge clk_i) begin
    if (buffer_pop) begin
      w_data_q <= buffer_beat.data;
      w_strb_q <= halt_i ? '0 : buffer_beat.strb;
      w_last_q <= buffer_beat.last;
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

  // every response is taken at once, and the block top holds the ready low in reset
  assign m_axi_bready_o = 1'b1;

  // a response is matched against the ids whose AW handshake is already done, so a
  // stray response in the cycle of an AW handshake is not taken for that burst
  assign b_match = m_axi_bvalid_i && id_issued_q[m_axi_bid_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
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

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i) begin
      b_id_q   <= m_axi_bid_i;
      b_resp_q <= m_axi_bresp_i;
    end
  end

  // only a response for an issued id reads the table, so a stray one for the id being
  // allocated cannot read the word written in the same cycle
  tcn_sram_1r1w #(
      .DEPTH(AXI_IDS),
      .WIDTH(AXI_ADDR_W),
      .READ_HOLD(1'b0)
  ) u_addr_table (
      .clk_i  (clk_i),
      .we_i   (queue_pop),
      .wlane_i(1'b1),
      .waddr_i(free_id),
      .wdata_i(queue_head.addr),
      .re_i   (b_match),
      .raddr_i(m_axi_bid_i),
      .rdata_o(b_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_reserved_q <= '0;
      id_issued_q   <= '0;
    end else if (flush_i) begin
      id_reserved_q <= '0;
      id_issued_q   <= '0;
    end else begin
      for (int id = 0; id < AXI_IDS; id++) begin
        if (queue_pop && (free_id == AXI_ID_W'(id))) begin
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

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      id_client_q[free_id] <= queue_head.client;
      id_tag_q[free_id]    <= queue_head.tag;
    end
  end

  assign complete_valid_o  = b_hit_q;
  assign complete_client_o = id_client_q[b_id_q];
  assign complete_tag_o    = id_tag_q[b_id_q];

  // error reports
  logic         err_valid_q;
  tcn_axi_err_t err_q;
  logic         proto_err_q;
  logic         b_error;

  assign b_error = b_hit_q && b_resp_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (flush_i) begin
      err_valid_q <= 1'b0;
    end else if (b_error || err_valid_q) begin
      err_valid_q <= b_error;
    end
  end

  // nothing is outstanding in a flush, so a response taken in the flush cycle or the one
  // before is a stray and is still reported
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q <= 1'b0;
    end else if (b_valid_q || proto_err_q) begin
      proto_err_q <= b_valid_q && !b_hit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_error) begin
      err_q <= '{
          write: 1'b1,
          resp: b_resp_q,
          addr: b_addr,
          tag: id_tag_q[b_id_q],
          client: id_client_q[b_id_q]
      };
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;
  assign proto_err_o = proto_err_q;

  assign idle_o      = (id_reserved_q == '0) && (w_credit_q == '0) && !w_valid_q && !b_valid_q;

endmodule
