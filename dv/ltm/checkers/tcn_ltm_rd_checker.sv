module tcn_ltm_rd_checker
  import tcn_pkg::AXI_ID_W;
  import tcn_pkg::AXI_IDS;
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_LEN_W;
  import tcn_pkg::AXI_MAX_BEATS;
  import tcn_pkg::BURST_LEN_W;
  import tcn_pkg::PAGE_BYTES;
  import tcn_pkg::BEAT_BYTES;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic halt_i,
    input logic flush_i,
    input logic pass_start_i,
    input logic done_o,
    input logic idle_o,
    input logic gate_enable,

    input logic             [RD_STREAMS-1:0] beat_valid_o,
    input logic             [RD_STREAMS-1:0] beat_ready_i,
    input tcn_ltm_rd_beat_t [RD_STREAMS-1:0] beat_o,
    input logic                              proto_err_o,

    input logic [  AXI_ID_W-1:0] m_axi_arid_o,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    input logic [           2:0] m_axi_arsize_o,
    input logic [           1:0] m_axi_arburst_o,
    input logic [           3:0] m_axi_arcache_o,
    input logic [           2:0] m_axi_arprot_o,
    input logic                  m_axi_arvalid_o,
    input logic                  m_axi_arready_i,
    input logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input logic                  m_axi_rlast_i,
    input logic                  m_axi_rvalid_i,
    input logic                  m_axi_rready_o,

    input logic [             AXI_IDS-1:0]                  allocated_q,
    input logic [             AXI_IDS-1:0]                  open_q,
    input logic [             AXI_IDS-1:0][  BURST_LEN_W:0] received_q,
    input logic                                             pass_active_q,
    input logic [          RD_STREAMS-1:0]                  ar_grant,
    input logic [          RD_STREAMS-1:0][BURST_LEN_W-1:0] gen_len,
    input logic [          RD_STREAMS-1:0]                  gen_bottom,
    input logic [          RD_STREAMS-1:0]                  gen_chunk_end,
    input logic [          RD_STREAMS-1:0]                  gen_row_end,
    input logic [          RD_STREAMS-1:0]                  gen_frame_end,
    input logic [          RD_STREAMS-1:0]                  out_push,
    input logic [          RD_STREAMS-1:0]                  out_ready,
    input logic                                             r_store,
    input logic                                             drain,
    input logic [AXI_ID_W+BURST_LEN_W-1:0]                  reorder_raddr
);

  localparam int unsigned PageBeats = PAGE_BYTES / BEAT_BYTES;

  logic ar_handshake;
  logic r_handshake;

  assign ar_handshake = m_axi_arvalid_o && m_axi_arready_i;
  assign r_handshake  = m_axi_rvalid_i && m_axi_rready_o;

  // bursts on the bus
  logic [AXI_IDS-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (flush_i) begin
      outstanding_q <= '0;
    end else begin
      if (r_handshake && m_axi_rlast_i && outstanding_q[m_axi_rid_i]) begin
        outstanding_q[m_axi_rid_i] <= 1'b0;
      end
      if (ar_handshake) begin
        outstanding_q[m_axi_arid_o] <= 1'b1;
      end
    end
  end

  // beats on the bus for each id since its AR
  logic [AXI_IDS-1:0][BURST_LEN_W:0] beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (flush_i) begin
      beats_q <= '0;
    end else begin
      if (r_handshake && outstanding_q[m_axi_rid_i]) begin
        beats_q[m_axi_rid_i] <= beats_q[m_axi_rid_i] + 1'b1;
      end
      if (ar_handshake) begin
        beats_q[m_axi_arid_o] <= '0;
      end
    end
  end

  // stray beats, reported in the next cycle, whether or not in a flush
  logic stray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= 1'b0;
    end else begin
      stray_q <= r_handshake && !outstanding_q[m_axi_rid_i];
    end
  end

  // requests of each stream in grant order, with the flags their last beat carries
  localparam int unsigned RequestSlots = 16;
  localparam int unsigned RequestW = $clog2(RequestSlots);

  typedef struct packed {
    logic [BURST_LEN_W-1:0] len;
    logic                   bottom;
    logic                   chunk_end;
    logic                   row_end;
    logic                   frame_end;
  } request_t;

  request_t [RD_STREAMS-1:0][RequestSlots-1:0] request_q;
  logic     [RD_STREAMS-1:0][    RequestW-1:0] request_head_q;
  logic     [RD_STREAMS-1:0][    RequestW-1:0] request_tail_q;
  logic     [RD_STREAMS-1:0][      RequestW:0] request_count_q;
  logic     [RD_STREAMS-1:0][ BURST_LEN_W-1:0] request_beat_q;
  request_t [RD_STREAMS-1:0]                   request_head;
  logic     [RD_STREAMS-1:0]                   request_last;
  logic     [RD_STREAMS-1:0]                   beat_taken;

  always_comb begin
    for (int s = 0; s < RD_STREAMS; s++) begin
      request_head[s] = request_q[s][request_head_q[s]];
      request_last[s] = request_beat_q[s] == request_head[s].len;
      beat_taken[s]   = beat_valid_o[s] && beat_ready_i[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_head_q  <= '0;
      request_tail_q  <= '0;
      request_count_q <= '0;
      request_beat_q  <= '0;
    end else if (flush_i) begin
      request_head_q  <= '0;
      request_tail_q  <= '0;
      request_count_q <= '0;
      request_beat_q  <= '0;
    end else begin
      for (int s = 0; s < RD_STREAMS; s++) begin
        if (ar_grant[s]) begin
          request_q[s][request_tail_q[s]] <= '{
              len: gen_len[s],
              bottom: gen_bottom[s],
              chunk_end: gen_chunk_end[s],
              row_end: gen_row_end[s],
              frame_end: gen_frame_end[s]
          };
          request_tail_q[s] <= request_tail_q[s] + 1'b1;
        end
        if (beat_taken[s] && request_count_q[s] != '0) begin
          request_beat_q[s] <= request_last[s] ? '0 : request_beat_q[s] + 1'b1;
          if (request_last[s]) begin
            request_head_q[s] <= request_head_q[s] + 1'b1;
          end
        end
        request_count_q[s] <= request_count_q[s] + (RequestW + 1)'(ar_grant[s])
            - (RequestW + 1)'(beat_taken[s] && request_count_q[s] != '0 && request_last[s]);
      end
    end
  end

  // reset; the block top holds rready low in reset, see the top checker
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      assert (!m_axi_arvalid_o && (beat_valid_o == '0))
      else $error("valid high during reset");
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rready_o)
  else $error("rready low out of reset");

  // read address channel
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
      {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}
  ))
  else $error("AR payload changed before the handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> m_axi_arlen_o < AXI_LEN_W'(AXI_MAX_BEATS) && m_axi_arsize_o == 3'd4
      && m_axi_arburst_o == 2'b01 && m_axi_arcache_o == 4'b0011 && m_axi_arprot_o == 3'b000
      && m_axi_araddr_o[3:0] == '0)
  else
    $error(
        "AR attributes out of range: addr %010h len %0d size %0d burst %0d cache %0h prot %0h",
        m_axi_araddr_o,
        m_axi_arlen_o,
        m_axi_arsize_o,
        m_axi_arburst_o,
        m_axi_arcache_o,
        m_axi_arprot_o
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> 32'(m_axi_araddr_o[11:4]) + 32'(m_axi_arlen_o) < PageBeats)
  else $error("read burst at %010h crosses 4 KB", m_axi_araddr_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_handshake |-> !outstanding_q[m_axi_arid_o])
  else $error("read ID %0d reused while outstanding", m_axi_arid_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_i && !m_axi_arvalid_o |=> !m_axi_arvalid_o)
  else $error("new AR during a halt");

  // id table
  assert property (@(posedge clk_i) disable iff (!rst_ni) (open_q & ~allocated_q) == '0)
  else $error("open burst without an allocated id");

  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q == open_q)
  else $error("bursts on the bus %04h, open in the table %04h", outstanding_q, open_q);

  for (genvar id = 0; id < AXI_IDS; id++) begin : g_id
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      received_q[id] <= (BURST_LEN_W + 1)'(AXI_MAX_BEATS))
    else $error("id %0d holds more than a burst", id);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q[id] |-> received_q[id] == beats_q[id])
    else $error("id %0d stored %0d beats of %0d on the bus", id, received_q[id], beats_q[id]);
  end

  // stray beats
  assert property (@(posedge clk_i) disable iff (!rst_ni) proto_err_o == stray_q)
  else $error("stray read beat not reported, or a known one reported");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_store |-> outstanding_q[m_axi_rid_i])
  else $error("stray read beat on id %0d stored", m_axi_rid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain && r_store |-> reorder_raddr != {m_axi_rid_i, received_q[m_axi_rid_i][BURST_LEN_W-1:0]})
  else $error("reorder word read in the cycle it is written");

  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !m_axi_arvalid_o && outstanding_q == '0)
  else $error("idle with reads outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !m_axi_arvalid_o && outstanding_q == '0 |-> idle_o)
  else $error("not idle with nothing outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_i |-> out_push == '0)
  else $error("beat queued for a stream during a halt");

  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_i && idle_o |=> idle_o)
  else $error("idle dropped during a halt");

  // streams
  for (genvar s = 0; s < RD_STREAMS; s++) begin : g_stream
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      beat_valid_o[s] && !beat_ready_i[s] |=> beat_valid_o[s] && $stable(
        beat_o[s]
    ))
    else $error("stream %0d beat changed before the handshake", s);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o[s] |-> (!beat_o[s].frame_last || beat_o[s].row_last)
        && (!beat_o[s].row_last || beat_o[s].chunk_last))
    else $error("stream %0d flags out of order", s);

    assert property (@(posedge clk_i) disable iff (!rst_ni) out_push[s] |-> out_ready[s])
    else $error("stream %0d output queue overflow", s);

    assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o[s] |-> request_count_q[s] != '0)
    else $error("stream %0d beat without a request", s);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o[s] && request_count_q[s] != '0 |-> beat_o[s].bottom == request_head[s].bottom
        && beat_o[s].chunk_last == (request_last[s] && request_head[s].chunk_end)
        && beat_o[s].row_last == (request_last[s] && request_head[s].row_end)
        && beat_o[s].frame_last == (request_last[s] && request_head[s].frame_end))
    else
      $error(
          "stream %0d beat %0d of its request has flags %b%b%b%b",
          s,
          request_beat_q[s],
          beat_o[s].bottom,
          beat_o[s].chunk_last,
          beat_o[s].row_last,
          beat_o[s].frame_last
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o[s] && beat_ready_i[s] |-> gate_enable)
    else $error("stream %0d beat taken while the clock gate is closed", s);
  end

  // pass completion
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o)
  else $error("done longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_start_i |-> !pass_active_q)
  else $error("pass started while the previous one runs");

  // clock gate open for every transfer
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> gate_enable)
  else $error("read data offered while the clock gate is closed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_handshake |-> gate_enable)
  else $error("read address taken while the clock gate is closed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_start_i || flush_i |-> gate_enable)
  else $error("pass start or flush while the clock gate is closed");

endmodule

bind tcn_ltm_rd tcn_ltm_rd_checker u_checker (
    .*,
    .beat_ready_i(beat_ready)
);
