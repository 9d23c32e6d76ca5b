module tcn_ltm_wr_checker
  import tcn_pkg::AXI_ID_W;
  import tcn_pkg::AXI_IDS;
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_LEN_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_STRB_W;
  import tcn_pkg::AXI_MAX_BEATS;
  import tcn_pkg::PAGE_BYTES;
  import tcn_pkg::BEAT_BYTES;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic halt_i,
    input logic flush_i,
    input logic idle_o,
    input logic proto_err_o,
    input logic gate_enable,

    input logic            [WR_CLIENTS-1:0] beat_valid_i,
    input logic            [WR_CLIENTS-1:0] beat_ready_o,
    input tcn_ltm_wbeat_t  [WR_CLIENTS-1:0] beat_i,
    input logic            [WR_CLIENTS-1:0] burst_valid_i,
    input logic            [WR_CLIENTS-1:0] burst_ready_o,
    input tcn_ltm_wburst_t [WR_CLIENTS-1:0] burst_i,

    input logic [  AXI_ID_W-1:0] m_axi_awid_o,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    input logic [           2:0] m_axi_awsize_o,
    input logic [           1:0] m_axi_awburst_o,
    input logic [           3:0] m_axi_awcache_o,
    input logic [           2:0] m_axi_awprot_o,
    input logic                  m_axi_awvalid_o,
    input logic                  m_axi_awready_i,
    input logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    input logic                  m_axi_wlast_o,
    input logic                  m_axi_wvalid_o,
    input logic                  m_axi_wready_i,
    input logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input logic                  m_axi_bvalid_i,
    input logic                  m_axi_bready_o,

    input logic [AXI_IDS-1:0] id_reserved_q,
    input logic [AXI_IDS-1:0] id_issued_q,
    input logic               prefetch_pop,
    input logic               read_pending_q,
    input logic               prefetch_ready
);

  localparam int unsigned PageBeats = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned OrderDepth = 2 * AXI_IDS;
  localparam int unsigned OrderW = $clog2(OrderDepth);

  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;

  assign aw_handshake = m_axi_awvalid_o && m_axi_awready_i;
  assign w_handshake  = m_axi_wvalid_o && m_axi_wready_i;
  assign b_handshake  = m_axi_bvalid_i && m_axi_bready_o;

  // bursts between the AW handshake and the B response
  logic [AXI_IDS-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (flush_i) begin
      outstanding_q <= '0;
    end else begin
      if (b_handshake && outstanding_q[m_axi_bid_i]) begin
        outstanding_q[m_axi_bid_i] <= 1'b0;
      end
      if (aw_handshake) begin
        outstanding_q[m_axi_awid_o] <= 1'b1;
      end
    end
  end

  // stray b responses, reported two cycles after they are taken, whether or not in a flush
  logic stray_taken_q;
  logic stray_report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_taken_q  <= 1'b0;
      stray_report_q <= 1'b0;
    end else begin
      stray_taken_q  <= b_handshake && !outstanding_q[m_axi_bid_i];
      stray_report_q <= stray_taken_q;
    end
  end

  // burst lengths in AW order
  logic [AXI_LEN_W-1:0] order_len_q   [OrderDepth];
  logic [   OrderW-1:0] order_write_q;
  logic [   OrderW-1:0] order_read_q;
  logic [     OrderW:0] order_count_q;
  logic [AXI_LEN_W-1:0] beat_q;
  logic                 w_has_aw;
  logic [AXI_LEN_W-1:0] w_len;
  logic                 w_burst_done;

  assign w_has_aw     = (order_count_q != '0) || aw_handshake;
  assign w_len        = (order_count_q != '0) ? order_len_q[order_read_q] : m_axi_awlen_o;
  assign w_burst_done = w_handshake && m_axi_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_write_q <= '0;
      order_read_q  <= '0;
      order_count_q <= '0;
      beat_q        <= '0;
    end else if (flush_i) begin
      order_write_q <= '0;
      order_read_q  <= '0;
      order_count_q <= '0;
      beat_q        <= '0;
    end else begin
      if (aw_handshake) begin
        order_len_q[order_write_q] <= m_axi_awlen_o;
        order_write_q              <= order_write_q + 1'b1;
      end
      if (w_burst_done) begin
        order_read_q <= order_read_q + 1'b1;
      end
      if (aw_handshake != w_burst_done) begin
        order_count_q <= aw_handshake ? order_count_q + 1'b1 : order_count_q - 1'b1;
      end
      if (w_handshake) begin
        beat_q <= m_axi_wlast_o ? '0 : beat_q + 1'b1;
      end
    end
  end

  // reset; the block top holds bready low in reset, see the top checker
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      assert (!m_axi_awvalid_o && !m_axi_wvalid_o)
      else $error("valid high during reset");
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bready_o)
  else $error("bready low out of reset");

  // write address channel
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}
  ))
  else $error("AW payload changed before the handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> m_axi_awlen_o < AXI_LEN_W'(AXI_MAX_BEATS) && m_axi_awsize_o == 3'd4
      && m_axi_awburst_o == 2'b01 && m_axi_awcache_o == 4'b0011 && m_axi_awprot_o == 3'b000
      && m_axi_awaddr_o[3:0] == '0)
  else
    $error(
        "AW attributes out of range: addr %010h len %0d size %0d burst %0d cache %0h prot %0h",
        m_axi_awaddr_o,
        m_axi_awlen_o,
        m_axi_awsize_o,
        m_axi_awburst_o,
        m_axi_awcache_o,
        m_axi_awprot_o
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> 32'(m_axi_awaddr_o[11:4]) + 32'(m_axi_awlen_o) < PageBeats)
  else $error("write burst at %010h crosses 4 KB", m_axi_awaddr_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_handshake |-> !outstanding_q[m_axi_awid_o])
  else $error("write ID %0d reused while outstanding", m_axi_awid_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_i && !m_axi_awvalid_o |=> !m_axi_awvalid_o)
  else $error("new AW during a halt");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_handshake |-> 32'(order_count_q) < OrderDepth)
  else $error("more bursts waiting for data than the checker tracks");

  // write data channel
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ))
  else $error("W payload changed before the handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    m_axi_wvalid_o && !(m_axi_wready_i && m_axi_wlast_o) |=> m_axi_wvalid_o)
  else $error("wvalid dropped inside a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o |-> w_has_aw)
  else $error("W beat before the AW handshake of its burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_handshake |-> m_axi_wlast_o == (beat_q == w_len))
  else $error("wlast %0b on beat %0d of a %0d-beat burst", m_axi_wlast_o, beat_q, w_len + 1);

  assert property (@(posedge clk_i) disable iff (!rst_ni) prefetch_pop && halt_i |=> m_axi_wstrb_o == '0)
  else $error("W beat loaded during a halt with strobes set");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> prefetch_ready)
  else $error("W prefetch overflow");

  // id pool
  assert property (@(posedge clk_i) disable iff (!rst_ni) (id_issued_q & ~id_reserved_q) == '0)
  else $error("issued id not reserved");

  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q == id_issued_q)
  else $error("bursts on the bus %04h, issued in the pool %04h", outstanding_q, id_issued_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !m_axi_awvalid_o && !m_axi_wvalid_o && outstanding_q == '0 && order_count_q == '0)
  else $error("idle with writes outstanding");

  // stray responses
  assert property (@(posedge clk_i) disable iff (!rst_ni) proto_err_o == stray_report_q)
  else $error("stray B response not reported, or a known one reported");

  // client channels hold their payload while waiting
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_client
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      beat_valid_i[c] && !beat_ready_o[c] |=> beat_valid_i[c] && $stable(
        beat_i[c]
    ))
    else $error("client %0d beat changed before the handshake", c);

    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      burst_valid_i[c] && !burst_ready_o[c] |=> burst_valid_i[c] && $stable(
        burst_i[c]
    ))
    else $error("client %0d burst changed before the handshake", c);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_i[c] |-> 32'(burst_i[c].addr[11:4]) + 32'(burst_i[c].len) < 256
        && burst_i[c].addr[3:0] == '0)
    else $error("client %0d burst crosses 4 KB or is not beat aligned", c);
  end

  // clients never wait on a halted engine, which the staging sees from the second halt cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    halt_i && $past(halt_i) |-> beat_ready_o == '1 && burst_ready_o == '1)
  else $error("client push refused during a halt");

  // clock gate open for every transfer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (beat_valid_i != '0) || (burst_valid_i != '0) || m_axi_bvalid_i || flush_i |-> gate_enable)
  else $error("client push, response or flush while the clock gate is closed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_handshake || w_handshake |-> gate_enable)
  else $error("write burst taken while the clock gate is closed");

endmodule

module tcn_ltm_wr_stage_checker
  import tcn_ltm_pkg::*;
#(
    parameter int unsigned STAGE_BEATS = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ WR_CLIENTS-1:0] head_valid_o,
    input logic [ WR_CLIENTS-1:0] head_take_i,
    input logic                   read_i,
    input logic [WR_CLIENT_W-1:0] read_client_i,

    input logic [ WR_CLIENTS-1:0][$clog2(STAGE_BEATS+1)-1:0] stored_q,
    input logic [ WR_CLIENTS-1:0][$clog2(STAGE_BEATS+1)-1:0] unclaimed_q,
    input logic [ WR_CLIENTS-1:0][  $clog2(STAGE_BEATS)-1:0] write_pointer_q,
    input logic [ WR_CLIENTS-1:0][  $clog2(STAGE_BEATS)-1:0] read_pointer_q,
    input logic                                              push,
    input logic [WR_CLIENT_W-1:0]                            push_client
);

  // the stage runs on the gated clock, so only its own state is checked here
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_client
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(stored_q[c]) <= STAGE_BEATS && unclaimed_q[c] <= stored_q[c])
    else $error("client %0d staging count out of range", c);

    assert property (@(posedge clk_i) disable iff (!rst_ni) head_take_i[c] |-> head_valid_o[c])
    else $error("client %0d burst taken before all its beats are staged", c);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i && read_client_i == WR_CLIENT_W'(c) |-> stored_q[c] > unclaimed_q[c])
    else $error("client %0d beat read before its burst was issued", c);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && read_i && push_client == read_client_i
      |-> write_pointer_q[push_client] != read_pointer_q[read_client_i])
  else $error("staged beat read in the cycle it is written");

endmodule

bind tcn_ltm_wr tcn_ltm_wr_checker u_checker (.*);

bind tcn_ltm_wr_stage tcn_ltm_wr_stage_checker #(.STAGE_BEATS(STAGE_BEATS)) u_checker (.*);
