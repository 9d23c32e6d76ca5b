module tcn_axi_checker
  import tcn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [  AXI_ID_W-1:0] m_axi_arid_i,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr_i,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen_i,
    input logic [           2:0] m_axi_arsize_i,
    input logic [           1:0] m_axi_arburst_i,
    input logic [           3:0] m_axi_arcache_i,
    input logic [           2:0] m_axi_arprot_i,
    input logic                  m_axi_arvalid_i,
    input logic                  m_axi_arready_i,
    input logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input logic [           1:0] m_axi_rresp_i,
    input logic                  m_axi_rlast_i,
    input logic                  m_axi_rvalid_i,
    input logic                  m_axi_rready_i,

    input logic [  AXI_ID_W-1:0] m_axi_awid_i,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr_i,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen_i,
    input logic [           2:0] m_axi_awsize_i,
    input logic [           1:0] m_axi_awburst_i,
    input logic [           3:0] m_axi_awcache_i,
    input logic [           2:0] m_axi_awprot_i,
    input logic                  m_axi_awvalid_i,
    input logic                  m_axi_awready_i,
    input logic [AXI_DATA_W-1:0] m_axi_wdata_i,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb_i,
    input logic                  m_axi_wlast_i,
    input logic                  m_axi_wvalid_i,
    input logic                  m_axi_wready_i,
    input logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input logic [           1:0] m_axi_bresp_i,
    input logic                  m_axi_bvalid_i,
    input logic                  m_axi_bready_i,

    // responses the memory model sends on purpose for an ID that is not outstanding
    input logic r_stray_i,
    input logic b_stray_i
);

  localparam logic [2:0] BeatSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] BurstCache = 4'b0011;
  localparam int unsigned PageBeats = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned OrderDepth = 2 * AXI_IDS;
  localparam int unsigned OrderPtrW = $clog2(OrderDepth);

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = m_axi_arvalid_i && m_axi_arready_i;
  assign r_fire  = m_axi_rvalid_i && m_axi_rready_i;
  assign aw_fire = m_axi_awvalid_i && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_i && m_axi_wready_i;
  assign b_fire  = m_axi_bvalid_i && m_axi_bready_i;

  // read bookkeeping
  logic [AXI_IDS-1:0] read_busy_q;
  logic [BURST_LEN_W:0] read_left_q[AXI_IDS];

  // write bookkeeping
  logic [AXI_IDS-1:0] write_busy_q;
  logic [AXI_IDS-1:0] write_done_q;
  logic [AXI_ID_W-1:0] order_id_q[OrderDepth];
  logic [AXI_LEN_W-1:0] order_len_q[OrderDepth];
  logic [OrderPtrW-1:0] order_head_q;
  logic [OrderPtrW-1:0] order_tail_q;
  logic [OrderPtrW:0] order_count_q;
  logic [AXI_LEN_W-1:0] w_beat_q;

  // burst owning the current W beat
  logic w_has_burst;
  logic [AXI_LEN_W-1:0] w_head_len;
  logic [AXI_ID_W-1:0] w_head_id;
  logic w_burst_ends;

  always_comb begin
    w_has_burst = order_count_q != 0 || aw_fire;
    w_head_len = (order_count_q != 0) ? order_len_q[order_head_q] : m_axi_awlen_i;
    w_head_id = (order_count_q != 0) ? order_id_q[order_head_q] : m_axi_awid_i;
    w_burst_ends = w_fire && w_has_burst && w_beat_q == w_head_len;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= '0;
      write_busy_q <= '0;
      write_done_q <= '0;
      order_head_q <= '0;
      order_tail_q <= '0;
      order_count_q <= '0;
      w_beat_q <= '0;
      for (int i = 0; i < AXI_IDS; i++) read_left_q[i] <= '0;
    end else begin
      // reads
      if (r_fire && !r_stray_i && read_busy_q[m_axi_rid_i]) begin
        read_left_q[m_axi_rid_i] <= read_left_q[m_axi_rid_i] - 1'b1;
        if (read_left_q[m_axi_rid_i] == 1) read_busy_q[m_axi_rid_i] <= 1'b0;
      end
      if (ar_fire) begin
        read_busy_q[m_axi_arid_i] <= 1'b1;
        read_left_q[m_axi_arid_i] <= (BURST_LEN_W + 1)'(m_axi_arlen_i) + 1'b1;
      end

      // writes
      if (b_fire && !b_stray_i) begin
        write_busy_q[m_axi_bid_i] <= 1'b0;
        write_done_q[m_axi_bid_i] <= 1'b0;
      end
      if (aw_fire) begin
        order_id_q[order_tail_q] <= m_axi_awid_i;
        order_len_q[order_tail_q] <= m_axi_awlen_i;
        order_tail_q <= order_tail_q + 1'b1;
        write_busy_q[m_axi_awid_i] <= 1'b1;
        write_done_q[m_axi_awid_i] <= 1'b0;
      end
      if (w_fire && w_has_burst) begin
        if (w_burst_ends) begin
          w_beat_q <= '0;
          order_head_q <= order_head_q + 1'b1;
          write_done_q[w_head_id] <= 1'b1;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
      order_count_q <= order_count_q + (OrderPtrW + 1)'(aw_fire) - (OrderPtrW + 1)'(w_burst_ends);
    end
  end

  // read address
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_i && !m_axi_arready_i |=> m_axi_arvalid_i && $stable(
      {m_axi_arid_i, m_axi_araddr_i, m_axi_arlen_i, m_axi_arsize_i, m_axi_arburst_i,
       m_axi_arcache_i, m_axi_arprot_i}
  ))
  else $error("AR payload changed or arvalid dropped before arready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_i |-> m_axi_arsize_i == BeatSize && m_axi_arburst_i == BurstIncr &&
      32'(m_axi_arlen_i) < AXI_MAX_BEATS && m_axi_arcache_i == BurstCache && m_axi_arprot_i == '0)
  else
    $error(
        "AR attributes: size %0d burst %0d len %0d cache %0h prot %0h",
        m_axi_arsize_i,
        m_axi_arburst_i,
        m_axi_arlen_i,
        m_axi_arcache_i,
        m_axi_arprot_i
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_i |-> 32'(m_axi_araddr_i[11:4]) + 32'(m_axi_arlen_i) < PageBeats)
  else $error("AR burst at %010h, len %0d crosses 4 KB", m_axi_araddr_i, m_axi_arlen_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire |-> !read_busy_q[m_axi_arid_i] ||
      (r_fire && !r_stray_i && m_axi_rid_i == m_axi_arid_i && read_left_q[m_axi_rid_i] == 1))
  else $error("AR reuses ID %0d while its read is outstanding", m_axi_arid_i);

  // read data
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_rvalid_i && !m_axi_rready_i |=> m_axi_rvalid_i && $stable(
      {m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}
  ))
  else $error("R payload changed or rvalid dropped before rready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire && !r_stray_i |-> read_busy_q[m_axi_rid_i])
  else $error("R beat for ID %0d, which has no read outstanding", m_axi_rid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire && !r_stray_i && read_busy_q[m_axi_rid_i] |->
      m_axi_rlast_i == (read_left_q[m_axi_rid_i] == 1))
  else
    $error(
        "R ID %0d: rlast %0b with %0d beats left",
        m_axi_rid_i,
        m_axi_rlast_i,
        read_left_q[m_axi_rid_i]
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire && r_stray_i |-> !read_busy_q[m_axi_rid_i] && m_axi_rlast_i)
  else $error("injected stray R uses ID %0d, which is outstanding", m_axi_rid_i);

  // write address
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_i && !m_axi_awready_i |=> m_axi_awvalid_i && $stable(
      {m_axi_awid_i, m_axi_awaddr_i, m_axi_awlen_i, m_axi_awsize_i, m_axi_awburst_i,
       m_axi_awcache_i, m_axi_awprot_i}
  ))
  else $error("AW payload changed or awvalid dropped before awready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_i |-> m_axi_awsize_i == BeatSize && m_axi_awburst_i == BurstIncr &&
      32'(m_axi_awlen_i) < AXI_MAX_BEATS && m_axi_awcache_i == BurstCache && m_axi_awprot_i == '0)
  else
    $error(
        "AW attributes: size %0d burst %0d len %0d cache %0h prot %0h",
        m_axi_awsize_i,
        m_axi_awburst_i,
        m_axi_awlen_i,
        m_axi_awcache_i,
        m_axi_awprot_i
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_i |-> 32'(m_axi_awaddr_i[11:4]) + 32'(m_axi_awlen_i) < PageBeats)
  else $error("AW burst at %010h, len %0d crosses 4 KB", m_axi_awaddr_i, m_axi_awlen_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire |-> !write_busy_q[m_axi_awid_i] || (b_fire && !b_stray_i && m_axi_bid_i == m_axi_awid_i))
  else $error("AW reuses ID %0d while its write is outstanding", m_axi_awid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire |-> 32'(order_count_q) < OrderDepth)
  else $error("more AW bursts waiting for data than the checker tracks");

  // write data
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_i && !m_axi_wready_i |=> m_axi_wvalid_i && $stable(
      {m_axi_wdata_i, m_axi_wstrb_i, m_axi_wlast_i}
  ))
  else $error("W payload changed or wvalid dropped before wready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire && !m_axi_wlast_i |=> m_axi_wvalid_i)
  else $error("wvalid dropped inside a write burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> w_has_burst)
  else $error("W beat accepted before the AW handshake of its burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire && w_has_burst |-> m_axi_wlast_i == (w_beat_q == w_head_len))
  else
    $error(
        "W ID %0d: wlast %0b on beat %0d of a %0d-beat burst",
        w_head_id,
        m_axi_wlast_i,
        w_beat_q,
        w_head_len + 1
    );

  // write response
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_bvalid_i && !m_axi_bready_i |=> m_axi_bvalid_i && $stable(
      {m_axi_bid_i, m_axi_bresp_i}
  ))
  else $error("B payload changed or bvalid dropped before bready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire && !b_stray_i |-> write_busy_q[m_axi_bid_i] && write_done_q[m_axi_bid_i])
  else $error("B for ID %0d, which has no write with all its data accepted", m_axi_bid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire && b_stray_i |-> !write_busy_q[m_axi_bid_i])
  else $error("injected stray B uses ID %0d, which is outstanding", m_axi_bid_i);

  // reset
  assert property (@(posedge clk_i)
    !rst_ni |-> !m_axi_arvalid_i && !m_axi_awvalid_i && !m_axi_wvalid_i && !m_axi_rready_i &&
      !m_axi_bready_i && !m_axi_rvalid_i && !m_axi_bvalid_i)
  else $error("AXI valid or ready high during reset");

  assert property (@(posedge clk_i) rst_ni |-> m_axi_rready_i && m_axi_bready_i)
  else $error("rready or bready low out of reset");

endmodule
