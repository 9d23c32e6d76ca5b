module tcn_out_write_checker
  import tcn_pkg::*;
#(
    parameter int unsigned PENDING_W = 8,
    parameter int unsigned CREDIT_W  = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic gate_open_i,
    input logic jc_mg_start_i,
    input logic jc_ow_curve_write_i,
    input logic jc_ow_curve_read_i,
    input logic jc_all_halt_i,
    input logic jc_all_flush_i,
    input logic ow_jc_done_o,
    input logic ow_jc_err_valid_o,
    // the tag is not visible on the bus, so it is left to the testbench
    // verilator lint_off UNUSEDSIGNAL
    input tcn_axi_err_t ow_jc_err_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic ow_jc_proto_err_o,

    input logic         in_ow_req_valid_i,
    input logic         ow_in_req_ready_o,
    input tcn_wreq_t    in_ow_req_i,
    input logic         in_ow_dat_valid_i,
    input logic         ow_in_dat_ready_o,
    input tcn_wdat_t    in_ow_dat_i,
    input logic         dn_ow_rect_valid_i,
    input logic         ow_dn_rect_ready_o,
    input tcn_rect_t    dn_ow_rect_i,
    input logic         dn_ow_px_valid_i,
    input logic         ow_dn_px_ready_o,
    input tcn_px_beat_t dn_ow_px_i,
    input logic         mg_ow_stats_valid_i,
    input logic         ow_mg_stats_ready_o,
    input tcn_stats_t   mg_ow_stats_i,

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
    input logic [           1:0] m_axi_bresp_i,
    input logic                  m_axi_bvalid_i,
    input logic                  m_axi_bready_o,

    // internals
    input logic [ AXI_ADDR_W-1:0] out_base_q,
    input logic [           23:0] out_stride_q,
    input logic                   narrow_q,
    input logic [ AXI_ADDR_W-1:0] rect_req_addr,
    input logic [BURST_LEN_W-1:0] rect_req_len,
    input logic                   complete_valid,
    input logic                   grant_ingress,
    input logic                   grant_output,
    input logic                   grant_stats,
    input logic                   rect_req_valid,
    input logic                   rect_req_rect_end,
    input logic [QUEUE_DEPTH-1:0] pending_add,
    input logic [QUEUE_DEPTH-1:0] pending_remove,
    input logic [  PENDING_W-1:0] pending_q            [QUEUE_DEPTH],
    input logic                   merge_add,
    input logic                   merge_remove,
    input logic [  PENDING_W-1:0] merge_pending_q,
    input logic                   stats_rect_done,
    input logic                   stats_req_take,
    input logic [   CREDIT_W-1:0] stats_credit_q,
    input logic                   buffer_push,
    input logic                   buffer_ready,
    input logic                   queue_push,
    input logic                   queue_ready,
    input logic                   buffer_prefetch_push,
    input logic                   buffer_prefetch_ready,
    input logic                   stage_prefetch_push,
    input logic                   stage_prefetch_ready
);

  localparam int unsigned OrderDepth = 32;
  localparam int unsigned OrderW = $clog2(OrderDepth);

  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;

  assign aw_handshake = m_axi_awvalid_o && m_axi_awready_i;
  assign w_handshake  = m_axi_wvalid_o && m_axi_wready_i;
  assign b_handshake  = m_axi_bvalid_i && m_axi_bready_o;

  // outstanding ids
  logic [   AXI_IDS-1:0] outstanding_q;
  logic [AXI_ADDR_W-1:0] outstanding_addr_q[AXI_IDS];
  logic                  b_known;
  logic [AXI_ADDR_W-1:0] b_addr;

  assign b_known = outstanding_q[m_axi_bid_i];
  assign b_addr  = outstanding_addr_q[m_axi_bid_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (jc_all_flush_i) begin
      outstanding_q <= '0;
    end else begin
      if (b_handshake && b_known) begin
        outstanding_q[m_axi_bid_i] <= 1'b0;
      end
      if (aw_handshake) begin
        outstanding_q[m_axi_awid_o]      <= 1'b1;
        outstanding_addr_q[m_axi_awid_o] <= m_axi_awaddr_o;
      end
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
    end else if (jc_all_flush_i) begin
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

  // address channel
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o &&
      $stable(
      {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
               m_axi_awburst_o, m_axi_awcache_o, m_axi_awprot_o}
  ))
  else $error("AW payload changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> m_axi_awsize_o == 3'd4 && m_axi_awburst_o == 2'b01 &&
      m_axi_awcache_o == 4'b0011 && m_axi_awprot_o == 3'b000 &&
      m_axi_awlen_o < AXI_LEN_W'(AXI_MAX_BEATS) && m_axi_awaddr_o[3:0] == 4'h0)
  else $error("AW attributes out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> 32'(m_axi_awaddr_o[11:4]) + 32'(m_axi_awlen_o) < PAGE_BYTES / BEAT_BYTES)
  else $error("burst crosses a 4 KB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_handshake |-> !outstanding_q[m_axi_awid_o])
  else $error("AWID %0d issued while outstanding", m_axi_awid_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jc_all_halt_i && !m_axi_awvalid_o |=> !m_axi_awvalid_o)
  else $error("new AW during a halt");

  // data channel
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o &&
      $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ))
  else $error("W payload changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    w_handshake && !m_axi_wlast_o |=> m_axi_wvalid_o)
  else $error("wvalid dropped inside a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) w_handshake |-> w_has_aw)
  else $error("W beat before its AW handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_handshake && w_has_aw |-> m_axi_wlast_o == (beat_q == w_len))
  else $error("W beat count differs from AWLEN + 1");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jc_all_halt_i && (!m_axi_wvalid_o || m_axi_wready_i) |=>
      !m_axi_wvalid_o || m_axi_wstrb_o == '0 || jc_all_flush_i)
  else $error("W beat with strobes loaded during a halt");

  // response channel
  assert property (@(posedge clk_i) rst_ni |-> m_axi_bready_o)
  else $error("bready low out of reset");

  // each burst on the bus is retired once, by its own response
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_handshake && b_known |=> complete_valid)
  else $error("response for an outstanding id not retired");

  assert property (@(posedge clk_i) disable iff (!rst_ni) complete_valid |-> $past(
      b_handshake && b_known
  ))
  else $error("burst retired without a response");

  // stray responses, in the flush as well
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_handshake && !b_known |-> ##2 ow_jc_proto_err_o)
  else $error("stray response not reported");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_handshake && b_known |-> ##2 !ow_jc_proto_err_o)
  else $error("protocol error for an outstanding id");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ow_jc_proto_err_o |-> $past(
      b_handshake && !b_known, 2
  ))
  else $error("protocol error without a stray response");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_handshake && b_known && m_axi_bresp_i[1] |-> ##2 ow_jc_err_valid_o &&
      ow_jc_err_o.write && ow_jc_err_o.resp == $past(
      m_axi_bresp_i, 2
  ) && ow_jc_err_o.addr == $past(
      b_addr, 2
  ))
  else $error("error response not reported as received");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_handshake && !(b_known && m_axi_bresp_i[1]) |-> ##2 !ow_jc_err_valid_o)
  else $error("error reported for a good or stray response");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ow_jc_err_valid_o |-> ow_jc_err_o.client inside {CLIENT_INGRESS, CLIENT_OUTPUT, CLIENT_STATS})
  else $error("error report names a client the writer does not serve");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ow_jc_done_o |=> !ow_jc_done_o)
  else $error("done longer than one cycle");

  // client channels
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    in_ow_req_valid_i && !ow_in_req_ready_o |=> in_ow_req_valid_i && $stable(
      in_ow_req_i
  ))
  else $error("ingress request changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    in_ow_dat_valid_i && !ow_in_dat_ready_o |=> in_ow_dat_valid_i && $stable(
      in_ow_dat_i
  ))
  else $error("ingress beat changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    dn_ow_rect_valid_i && !ow_dn_rect_ready_o |=> dn_ow_rect_valid_i && $stable(
      dn_ow_rect_i
  ))
  else $error("rectangle changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    dn_ow_px_valid_i && !ow_dn_px_ready_o |=> dn_ow_px_valid_i && $stable(
      dn_ow_px_i
  ))
  else $error("pixel beat changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    mg_ow_stats_valid_i && !ow_mg_stats_ready_o |=> mg_ow_stats_valid_i && $stable(
      mg_ow_stats_i
  ))
  else $error("statistics changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ow_req_valid_i |-> in_ow_req_i.addr[3:0] == 4'h0 &&
      32'(in_ow_req_i.addr[11:4]) + 32'(in_ow_req_i.len) < PAGE_BYTES / BEAT_BYTES)
  else $error("ingress request misaligned or crossing 4 KB");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dn_ow_rect_valid_i |-> dn_ow_rect_i.width != '0 && !dn_ow_rect_i.width[0] &&
      dn_ow_rect_i.height != '0 && !dn_ow_rect_i.x[0])
  else $error("rectangle with an odd or empty size");

  // arbitration
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {grant_ingress, grant_output, grant_stats}
  ))
  else $error("more than one grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_output |-> !in_ow_req_valid_i)
  else $error("output granted over ingress");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_stats |-> !in_ow_req_valid_i && !rect_req_valid)
  else $error("statistics granted over ingress or output");

  // a record goes only after the last row burst of as many rectangles
  logic [15:0] rects_granted_q;
  logic [15:0] records_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rects_granted_q   <= '0;
      records_granted_q <= '0;
    end else if (jc_all_flush_i) begin
      rects_granted_q   <= '0;
      records_granted_q <= '0;
    end else begin
      if (grant_output && rect_req_rect_end) begin
        rects_granted_q <= rects_granted_q + 1'b1;
      end
      if (grant_stats) begin
        records_granted_q <= records_granted_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_stats |-> rects_granted_q != records_granted_q)
  else $error("statistics record issued ahead of its rows");

  // output bursts walk each rectangle row by row
  localparam int unsigned RectDepth = 8;
  localparam int unsigned RectW = $clog2(RectDepth);

  typedef struct packed {
    logic [WIDTH_W-1:0]    x;
    logic [HEIGHT_W-1:0]   y;
    logic [RECT_DIM_W-1:0] width;
    logic [RECT_DIM_W-1:0] height;
  } rect_place_t;

  rect_place_t                  rects_q         [RectDepth];
  logic        [     RectW-1:0] rect_head_q;
  logic        [     RectW-1:0] rect_tail_q;
  logic        [       RectW:0] rect_count_q;
  logic        [RECT_DIM_W-1:0] rect_row_q;
  logic        [AXI_ADDR_W-1:0] rect_covered_q;
  rect_place_t                  rect_head;
  logic        [AXI_ADDR_W-1:0] rect_row_start;
  logic        [AXI_ADDR_W-1:0] rect_row_stop;
  logic        [AXI_ADDR_W-1:0] rect_next_byte;
  logic        [AXI_ADDR_W-1:0] rect_burst_stop;
  logic                         rect_row_done;
  logic                         rect_final_row;
  logic                         rect_handshake;

  assign rect_handshake = dn_ow_rect_valid_i && ow_dn_rect_ready_o;
  assign rect_head = rects_q[rect_head_q];
  assign rect_row_start = out_base_q
                        + (AXI_ADDR_W'(rect_head.y) + AXI_ADDR_W'(rect_row_q)) * AXI_ADDR_W'(out_stride_q)
                        + (narrow_q ? AXI_ADDR_W'({rect_head.x, 1'b0})
                                    : AXI_ADDR_W'({rect_head.x, 2'b00}));
  assign rect_row_stop = rect_row_start + (narrow_q ? AXI_ADDR_W'({rect_head.width, 1'b0})
                                                    : AXI_ADDR_W'({rect_head.width, 2'b00}));
  assign rect_next_byte = rect_row_start + rect_covered_q;
  assign rect_burst_stop = {rect_req_addr[AXI_ADDR_W-1:4], 4'h0}
                         + AXI_ADDR_W'({rect_req_len, 4'h0}) + AXI_ADDR_W'(BEAT_BYTES);
  assign rect_row_done = (rect_burst_stop >= rect_row_stop);
  assign rect_final_row = (rect_row_q == rect_head.height - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rect_head_q    <= '0;
      rect_tail_q    <= '0;
      rect_count_q   <= '0;
      rect_row_q     <= '0;
      rect_covered_q <= '0;
    end else if (jc_all_flush_i) begin
      rect_head_q    <= '0;
      rect_tail_q    <= '0;
      rect_count_q   <= '0;
      rect_row_q     <= '0;
      rect_covered_q <= '0;
    end else begin
      if (rect_handshake) begin
        rects_q[rect_tail_q] <= '{
            x: dn_ow_rect_i.x,
            y: dn_ow_rect_i.y,
            width: dn_ow_rect_i.width,
            height: dn_ow_rect_i.height
        };
        rect_tail_q <= rect_tail_q + 1'b1;
      end
      if (grant_output) begin
        if (!rect_row_done) begin
          rect_covered_q <= rect_burst_stop - rect_row_start;
        end else if (!rect_final_row) begin
          rect_covered_q <= '0;
          rect_row_q     <= rect_row_q + 1'b1;
        end else begin
          rect_covered_q <= '0;
          rect_row_q     <= '0;
          rect_head_q    <= rect_head_q + 1'b1;
        end
      end
      rect_count_q <= rect_count_q + (RectW + 1)'(rect_handshake)
                    - (RectW + 1)'(grant_output && rect_row_done && rect_final_row);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    rect_handshake |-> 32'(rect_count_q) < RectDepth)
  else $error("more rectangles in flight than the checker tracks");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    grant_output |-> rect_count_q != '0 &&
      rect_req_addr == rect_next_byte)
  else $error("output burst at %010h does not continue row %0d", rect_req_addr, rect_row_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    grant_output |-> rect_burst_stop - AXI_ADDR_W'(BEAT_BYTES) < rect_row_stop)
  else $error("output burst at %010h runs past its row", rect_req_addr);

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    grant_output |-> rect_req_rect_end == (rect_row_done && rect_final_row))
  else $error("rectangle end flag wrong on row %0d", rect_row_q);

  // counters
  for (genvar tag = 0; tag < QUEUE_DEPTH; tag++) begin : gen_pending
    assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
      pending_remove[tag] && !pending_add[tag] |-> pending_q[tag] != '0)
    else $error("pending counter %0d underflow", tag);

    assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
      pending_add[tag] && !pending_remove[tag] |-> pending_q[tag] != '1)
    else $error("pending counter %0d overflow", tag);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    merge_remove && !merge_add |-> merge_pending_q != '0)
  else $error("merge write counter underflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    merge_add && !merge_remove |-> merge_pending_q != '1)
  else $error("merge write counter overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    stats_rect_done && !stats_req_take |-> stats_credit_q != '1)
  else $error("statistics credit overflow");

  // buffers
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_push |-> buffer_ready)
  else $error("write buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> queue_ready)
  else $error("burst queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buffer_prefetch_push |-> buffer_prefetch_ready)
  else $error("write buffer prefetch overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_prefetch_push |-> stage_prefetch_ready)
  else $error("row staging prefetch overflow");

  // clock gate open for every transfer
  assert property (@(posedge clk_i) disable iff (!rst_ni) jc_mg_start_i |-> gate_open_i)
  else $error("job start while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) jc_ow_curve_write_i || jc_ow_curve_read_i |-> gate_open_i)
  else $error("curve access while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ow_req_valid_i || in_ow_dat_valid_i |-> gate_open_i)
  else $error("ingress write offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dn_ow_rect_valid_i || dn_ow_px_valid_i |-> gate_open_i)
  else $error("output rectangle offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mg_ow_stats_valid_i |-> gate_open_i)
  else $error("statistics offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid_i |-> gate_open_i)
  else $error("write response offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (m_axi_awvalid_o && m_axi_awready_i) || (m_axi_wvalid_o && m_axi_wready_i) |-> gate_open_i)
  else $error("write burst taken while the clock gate is closed");

endmodule

bind tcn_out_write tcn_out_write_checker u_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .gate_open_i          (u_gate.en_latched),
    .jc_mg_start_i        (jc_mg_start_i),
    .jc_ow_curve_write_i  (jc_ow_curve_write_i),
    .jc_ow_curve_read_i   (jc_ow_curve_read_i),
    .jc_all_halt_i        (jc_all_halt_i),
    .jc_all_flush_i       (jc_all_flush_i),
    .ow_jc_done_o         (ow_jc_done_o),
    .ow_jc_err_valid_o    (ow_jc_err_valid_o),
    .ow_jc_err_o          (ow_jc_err_o),
    .ow_jc_proto_err_o    (ow_jc_proto_err_o),
    .in_ow_req_valid_i    (in_ow_req_valid_i),
    .ow_in_req_ready_o    (ow_in_req_ready_o),
    .in_ow_req_i          (in_ow_req_i),
    .in_ow_dat_valid_i    (in_ow_dat_valid_i),
    .ow_in_dat_ready_o    (ow_in_dat_ready_o),
    .in_ow_dat_i          (in_ow_dat_i),
    .dn_ow_rect_valid_i   (dn_ow_rect_valid_i),
    .ow_dn_rect_ready_o   (ow_dn_rect_ready_o),
    .dn_ow_rect_i         (dn_ow_rect_i),
    .dn_ow_px_valid_i     (dn_ow_px_valid_i),
    .ow_dn_px_ready_o     (ow_dn_px_ready_o),
    .dn_ow_px_i           (dn_ow_px_i),
    .mg_ow_stats_valid_i  (mg_ow_stats_valid_i),
    .ow_mg_stats_ready_o  (ow_mg_stats_ready_o),
    .mg_ow_stats_i        (mg_ow_stats_i),
    .m_axi_awid_o         (m_axi_awid_o),
    .m_axi_awaddr_o       (m_axi_awaddr_o),
    .m_axi_awlen_o        (m_axi_awlen_o),
    .m_axi_awsize_o       (m_axi_awsize_o),
    .m_axi_awburst_o      (m_axi_awburst_o),
    .m_axi_awcache_o      (m_axi_awcache_o),
    .m_axi_awprot_o       (m_axi_awprot_o),
    .m_axi_awvalid_o      (m_axi_awvalid_o),
    .m_axi_awready_i      (m_axi_awready_i),
    .m_axi_wdata_o        (m_axi_wdata_o),
    .m_axi_wstrb_o        (m_axi_wstrb_o),
    .m_axi_wlast_o        (m_axi_wlast_o),
    .m_axi_wvalid_o       (m_axi_wvalid_o),
    .m_axi_wready_i       (m_axi_wready_i),
    .m_axi_bid_i          (m_axi_bid_i),
    .m_axi_bresp_i        (m_axi_bresp_i),
    .m_axi_bvalid_i       (m_axi_bvalid_i),
    .m_axi_bready_o       (m_axi_bready_o),
    .out_base_q           (out_base_q),
    .out_stride_q         (out_stride_q),
    .narrow_q             (curve_enable_q),
    .rect_req_addr        (rect_req_addr),
    .rect_req_len         (rect_req_len),
    .complete_valid       (complete_valid),
    .grant_ingress        (grant_ingress),
    .grant_output         (grant_output),
    .grant_stats          (grant_stats),
    .rect_req_valid       (rect_req_valid),
    .rect_req_rect_end    (rect_req_rect_end),
    .pending_add          (pending_add),
    .pending_remove       (pending_remove),
    .pending_q            (pending_q),
    .merge_add            (merge_add),
    .merge_remove         (merge_remove),
    .merge_pending_q      (merge_pending_q),
    .stats_rect_done      (stats_rect_done),
    .stats_req_take       (u_stats.req_take),
    .stats_credit_q       (u_stats.credit_q),
    .buffer_push          (u_axi_wr.beat_valid_i),
    .buffer_ready         (u_axi_wr.buffer_ready),
    .queue_push           (u_axi_wr.burst_valid_i),
    .queue_ready          (u_axi_wr.queue_ready),
    .buffer_prefetch_push (u_axi_wr.u_buffer.read_pending_q),
    .buffer_prefetch_ready(u_axi_wr.u_buffer.prefetch_ready),
    .stage_prefetch_push  (u_rect.u_beats.read_pending_q),
    .stage_prefetch_ready (u_rect.u_beats.prefetch_ready)
);

module tcn_out_curve_checker
  import tcn_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        flush_i,
    input logic                        curve_enable,
    input logic                        in_valid_i,
    input logic                        out_valid_o,
    input logic                        out_ready_i,
    input logic [4:0]                  valid_q,
    input logic [1:0][CURVE_OUT_W-1:0] out_px_o
);

  // a job without the curve leaves the pipeline untouched
  assert property (@(posedge clk_i) disable iff (!rst_ni) !curve_enable |-> !in_valid_i)
  else $error("pixels enter the curve while the job has none");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !curve_enable |-> valid_q == '0)
  else $error("curve pipeline loaded while the job has none");

  // output channel
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_px_o
  ))
  else $error("curve output changed while stalled");

endmodule

bind tcn_out_write tcn_out_curve_checker u_curve_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (jc_all_flush_i),
    .curve_enable(curve_enable_q),
    .in_valid_i  (u_curve.in_valid_i),
    .out_valid_o (u_curve.out_valid_o),
    .out_ready_i (u_curve.out_ready_i),
    .valid_q     (u_curve.valid_q),
    .out_px_o    (u_curve.out_px_o)
);
