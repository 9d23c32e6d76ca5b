module tcn_out_write
  import tcn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job control
    input  logic                           jc_mg_start_i,
    // only the output settings of the job are used
    // verilator lint_off UNUSEDSIGNAL
    input  tcn_job_t                       jc_mg_job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           jc_all_halt_i,
    input  logic                           jc_all_flush_i,
    output logic         [QUEUE_DEPTH-1:0] ow_jc_pending_o,
    output logic                           ow_jc_done_o,
    output logic                           ow_jc_idle_o,
    output logic                           ow_jc_err_valid_o,
    output tcn_axi_err_t                   ow_jc_err_o,
    output logic                           ow_jc_proto_err_o,

    // curve banks
    input  logic                        jc_ow_curve_write_i,
    input  logic                        jc_ow_curve_accept_i,
    input  logic                        jc_ow_curve_read_i,
    input  logic                        jc_ow_curve_bank_i,
    input  logic [7:0]                  jc_ow_curve_word_i,
    input  logic [1:0][CURVE_OUT_W-1:0] jc_ow_curve_data_i,
    output logic [1:0][CURVE_OUT_W-1:0] ow_jc_curve_data_o,

    // ingress bursts
    input  logic      in_ow_req_valid_i,
    output logic      ow_in_req_ready_o,
    input  tcn_wreq_t in_ow_req_i,
    input  logic      in_ow_dat_valid_i,
    output logic      ow_in_dat_ready_o,
    // the writer counts beats against the request length and ignores the client's last
    // verilator lint_off UNUSEDSIGNAL
    input  tcn_wdat_t in_ow_dat_i,
    // verilator lint_on UNUSEDSIGNAL

    // output rectangles
    input  logic         dn_ow_rect_valid_i,
    output logic         ow_dn_rect_ready_o,
    input  tcn_rect_t    dn_ow_rect_i,
    input  logic         dn_ow_px_valid_i,
    output logic         ow_dn_px_ready_o,
    // weight sums are not written and the row counters find the last beat
    // verilator lint_off UNUSEDSIGNAL
    input  tcn_px_beat_t dn_ow_px_i,
    // verilator lint_on UNUSEDSIGNAL

    // statistics
    input  logic       mg_ow_stats_valid_i,
    output logic       ow_mg_stats_ready_o,
    input  tcn_stats_t mg_ow_stats_i,

    // write master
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

  localparam int unsigned PendingW = 8;
  localparam int unsigned BufferBeats = 64;
  localparam int unsigned QueueBursts = 8;

  // clock gate
  localparam int unsigned HoldCycles = 16;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  logic             unit_busy;
  logic             gate_enable;
  logic             clk_gated;
  logic [HoldW-1:0] hold_count_q;

  assign gate_enable = unit_busy || (hold_count_q != '0);

  // keep the clock running for a few cycles after the last activity, so that registered pulses
  // and short pipelines settle before it stops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q <= '0;
    end else if (unit_busy) begin
      hold_count_q <= HoldW'(HoldCycles);
    end else if (hold_count_q != '0) begin
      hold_count_q <= hold_count_q - 1'b1;
    end
  end

  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  // merge job settings
  logic [AXI_ADDR_W-1:0] out_base_q;
  logic [          23:0] out_stride_q;
  logic [AXI_ADDR_W-1:0] stats_base_q;
  logic [   COUNT_W-1:0] alternates_q;
  logic [     TAG_W-1:0] job_tag_q;
  logic                  stats_enable_q;
  logic                  curve_enable_q;
  logic                  curve_bank_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_enable_q <= 1'b0;
      curve_enable_q <= 1'b0;
      curve_bank_q   <= 1'b0;
    end else if (jc_all_flush_i) begin
      stats_enable_q <= 1'b0;
      curve_enable_q <= 1'b0;
      curve_bank_q   <= 1'b0;
    end else if (jc_mg_start_i) begin
      stats_enable_q <= jc_mg_job_i.desc.en.stats;
      curve_enable_q <= jc_mg_job_i.desc.en.curve;
      curve_bank_q   <= jc_mg_job_i.desc.en.curve_bank;
    end
  end

  // output curve, bypassed without loading a flop when the job has none
  logic                         curve_in_valid;
  logic                         curve_in_ready;
  logic                         curve_out_valid;
  logic [ 1:0][CURVE_OUT_W-1:0] curve_out_px;
  logic                         rect_px_valid;
  logic                         rect_px_ready;
  logic [63:0]                  rect_pair;

  assign curve_in_valid = dn_ow_px_valid_i && curve_enable_q;
  assign ow_dn_px_ready_o = curve_enable_q ? curve_in_ready : rect_px_ready;
  assign rect_px_valid = curve_enable_q ? curve_out_valid : dn_ow_px_valid_i;
  assign rect_pair = curve_enable_q
      ? {32'd0, 2'd0, curve_out_px[1], 2'd0, curve_out_px[0]}
      : {12'd0, dn_ow_px_i.px[1], 12'd0, dn_ow_px_i.px[0]};

  // a bank write applies once the job controller answers the access without an error
  logic curve_write;
  assign curve_write = jc_ow_curve_write_i && jc_ow_curve_accept_i;

  tcn_out_curve u_curve (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_flush_i),
      .write_i    (curve_write),
      .read_i     (jc_ow_curve_read_i),
      .bank_i     (jc_ow_curve_bank_i),
      .word_i     (jc_ow_curve_word_i),
      .data_i     (jc_ow_curve_data_i),
      .data_o     (ow_jc_curve_data_o),
      .job_bank_i (curve_bank_q),
      .in_valid_i (curve_in_valid),
      .in_ready_o (curve_in_ready),
      .in_px_i    (dn_ow_px_i.px),
      .out_valid_o(curve_out_valid),
      .out_ready_i(rect_px_ready),
      .out_px_o   (curve_out_px)
  );

  always_ff @(posedge clk_gated) begin
    if (jc_mg_start_i) begin
      out_base_q   <= jc_mg_job_i.desc.out_base;
      out_stride_q <= jc_mg_job_i.desc.out_stride;
      stats_base_q <= jc_mg_job_i.desc.stats_base;
      alternates_q <= jc_mg_job_i.desc.frames - 1'b1;
      job_tag_q    <= jc_mg_job_i.tag;
    end
  end

  // output and statistics clients
  logic                   rect_req_valid;
  logic                   rect_req_ready;
  logic [ AXI_ADDR_W-1:0] rect_req_addr;
  logic [BURST_LEN_W-1:0] rect_req_len;
  logic                   rect_req_rect_end;
  logic                   rect_req_job_last;
  logic                   rect_beat_valid;
  logic                   rect_beat_ready;
  logic [ AXI_DATA_W-1:0] rect_beat_data;
  logic [ AXI_STRB_W-1:0] rect_beat_strb;

  logic                   stats_req_valid;
  logic                   stats_req_ready;
  logic [ AXI_ADDR_W-1:0] stats_req_addr;
  logic [BURST_LEN_W-1:0] stats_req_len;
  logic                   stats_req_job_last;
  logic                   stats_beat_valid;
  logic                   stats_beat_ready;
  logic [ AXI_DATA_W-1:0] stats_beat_data;
  logic [ AXI_STRB_W-1:0] stats_beat_strb;
  logic                   stats_rect_done;
  logic                   stats_credit_high;

  tcn_out_rect u_rect (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (jc_all_flush_i),
      .out_base_i    (out_base_q),
      .out_stride_i  (out_stride_q),
      .narrow_i      (curve_enable_q),
      .hold_i        (stats_enable_q && stats_credit_high),
      .rect_valid_i  (dn_ow_rect_valid_i),
      .rect_ready_o  (ow_dn_rect_ready_o),
      .rect_i        (dn_ow_rect_i),
      .px_valid_i    (rect_px_valid),
      .px_ready_o    (rect_px_ready),
      .pair_i        (rect_pair),
      .req_valid_o   (rect_req_valid),
      .req_ready_i   (rect_req_ready),
      .req_addr_o    (rect_req_addr),
      .req_len_o     (rect_req_len),
      .req_rect_end_o(rect_req_rect_end),
      .req_job_last_o(rect_req_job_last),
      .beat_valid_o  (rect_beat_valid),
      .beat_ready_i  (rect_beat_ready),
      .beat_data_o   (rect_beat_data),
      .beat_strb_o   (rect_beat_strb)
  );

  tcn_out_stats u_stats (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (jc_all_flush_i),
      .stats_base_i  (stats_base_q),
      .alternates_i  (alternates_q),
      .rect_done_i   (stats_rect_done),
      .credit_high_o (stats_credit_high),
      .stats_valid_i (mg_ow_stats_valid_i),
      .stats_ready_o (ow_mg_stats_ready_o),
      .stats_i       (mg_ow_stats_i),
      .req_valid_o   (stats_req_valid),
      .req_ready_i   (stats_req_ready),
      .req_addr_o    (stats_req_addr),
      .req_len_o     (stats_req_len),
      .req_job_last_o(stats_req_job_last),
      .beat_valid_o  (stats_beat_valid),
      .beat_ready_i  (stats_beat_ready),
      .beat_data_o   (stats_beat_data),
      .beat_strb_o   (stats_beat_strb)
  );

  // burst arbitration, ingress first, then output, then statistics
  logic                          writer_ready;
  logic                          grant_open;
  logic                          grant_ingress;
  logic                          grant_output;
  logic                          grant_stats;
  logic                          grant;
  logic                          busy_q;
  tcn_client_e                   client_q;
  logic                          drop_q;
  logic        [ AXI_ADDR_W-1:0] burst_addr_q;
  logic        [BURST_LEN_W-1:0] burst_len_q;
  logic        [BURST_LEN_W-1:0] beat_count_q;
  logic        [      TAG_W-1:0] burst_tag_q;
  logic        [ AXI_ADDR_W-1:0] grant_addr;
  logic        [BURST_LEN_W-1:0] grant_len;
  logic        [      TAG_W-1:0] grant_tag;
  tcn_client_e                   grant_client;

  // In a halt no buffer space is needed, because granted bursts are dropped. The halt is
  // taken from a flop here, so that the ready to the ingress depends on no input.
  logic                          halt_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
    end else begin
      halt_q <= jc_all_halt_i;
    end
  end

  assign grant_open        = !busy_q && (writer_ready || halt_q);
  assign grant_ingress     = grant_open && in_ow_req_valid_i;
  assign grant_output      = grant_open && !in_ow_req_valid_i && rect_req_valid;
  assign grant_stats       = grant_open && !in_ow_req_valid_i && !rect_req_valid && stats_req_valid;
  assign grant             = grant_ingress || grant_output || grant_stats;

  assign ow_in_req_ready_o = grant_open;
  assign rect_req_ready    = grant_open && !in_ow_req_valid_i;
  assign stats_req_ready   = grant_open && !in_ow_req_valid_i && !rect_req_valid;

  always_comb begin
    grant_client = CLIENT_STATS;
    grant_addr   = stats_req_addr;
    grant_len    = stats_req_len;
    grant_tag    = job_tag_q;
    if (grant_ingress) begin
      grant_client = CLIENT_INGRESS;
      grant_addr   = in_ow_req_i.addr;
      grant_len    = in_ow_req_i.len;
      grant_tag    = in_ow_req_i.tag;
    end else if (grant_output) begin
      grant_client = CLIENT_OUTPUT;
      grant_addr   = rect_req_addr;
      grant_len    = rect_req_len;
    end
  end

  // beat transfer into the write buffer
  logic                       beat_valid;
  logic      [AXI_DATA_W-1:0] beat_data;
  logic      [AXI_STRB_W-1:0] beat_strb;
  logic                       beat_take;
  logic                       beat_last;
  logic                       dropping;
  tcn_wdat_t                  buffer_beat;

  always_comb begin
    beat_valid = stats_beat_valid;
    beat_data  = stats_beat_data;
    beat_strb  = stats_beat_strb;
    case (client_q)
      CLIENT_INGRESS: begin
        beat_valid = in_ow_dat_valid_i;
        beat_data  = in_ow_dat_i.data;
        beat_strb  = in_ow_dat_i.strb;
      end
      CLIENT_OUTPUT: begin
        beat_valid = rect_beat_valid;
        beat_data  = rect_beat_data;
        beat_strb  = rect_beat_strb;
      end
      default: ;
    endcase
  end

  assign ow_in_dat_ready_o = busy_q && (client_q == CLIENT_INGRESS);
  assign rect_beat_ready = busy_q && (client_q == CLIENT_OUTPUT);
  assign stats_beat_ready = busy_q && (client_q == CLIENT_STATS);

  assign beat_take = busy_q && beat_valid;
  assign beat_last = (beat_count_q == burst_len_q);
  assign dropping = drop_q || jc_all_halt_i;

  assign buffer_beat = '{data: beat_data, strb: beat_strb, last: beat_last};

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      drop_q <= 1'b0;
    end else if (jc_all_flush_i) begin
      busy_q <= 1'b0;
      drop_q <= 1'b0;
    end else if (grant) begin
      busy_q <= 1'b1;
      drop_q <= jc_all_halt_i;
    end else if (beat_take) begin
      busy_q <= !beat_last;
      drop_q <= dropping && !beat_last;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (grant) begin
      client_q     <= grant_client;
      burst_addr_q <= grant_addr;
      burst_len_q  <= grant_len;
      burst_tag_q  <= grant_tag;
      beat_count_q <= '0;
    end else if (beat_take) begin
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  // write master
  logic                    complete_valid;
  tcn_client_e             complete_client;
  logic        [TAG_W-1:0] complete_tag;

  tcn_out_axi_wr #(
      .BUFFER_BEATS(BufferBeats),
      .QUEUE_BURSTS(QueueBursts)
  ) u_axi_wr (
      .clk_i            (clk_gated),
      .rst_ni           (rst_ni),
      .halt_i           (jc_all_halt_i),
      .flush_i          (jc_all_flush_i),
      .ready_o          (writer_ready),
      .reserve_i        (grant && !jc_all_halt_i),
      .reserve_len_i    (grant_len),
      .beat_valid_i     (beat_take && !dropping),
      .beat_i           (buffer_beat),
      .burst_valid_i    (beat_take && beat_last && !dropping),
      .burst_addr_i     (burst_addr_q),
      .burst_len_i      (burst_len_q),
      .burst_client_i   (client_q),
      .burst_tag_i      (burst_tag_q),
      .complete_valid_o (complete_valid),
      .complete_client_o(complete_client),
      .complete_tag_o   (complete_tag),
      .err_valid_o      (ow_jc_err_valid_o),
      .err_o            (ow_jc_err_o),
      .proto_err_o      (ow_jc_proto_err_o),
      .idle_o           (ow_jc_idle_o),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awcache_o  (m_axi_awcache_o),
      .m_axi_awprot_o   (m_axi_awprot_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o)
  );

  // ingress writes in flight per tag
  logic [PendingW-1:0] pending_q[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] pending_add;
  logic [QUEUE_DEPTH-1:0] pending_remove;

  always_comb begin
    for (int tag = 0; tag < QUEUE_DEPTH; tag++) begin
      pending_add[tag] = grant_ingress && (in_ow_req_i.tag == TAG_W'(tag));
      pending_remove[tag] = complete_valid && (complete_client == CLIENT_INGRESS) &&
                            (complete_tag == TAG_W'(tag));
      ow_jc_pending_o[tag] = (pending_q[tag] != '0);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tag = 0; tag < QUEUE_DEPTH; tag++) begin
        pending_q[tag] <= '0;
      end
    end else if (jc_all_flush_i) begin
      for (int tag = 0; tag < QUEUE_DEPTH; tag++) begin
        pending_q[tag] <= '0;
      end
    end else begin
      for (int tag = 0; tag < QUEUE_DEPTH; tag++) begin
        if (pending_add[tag] != pending_remove[tag]) begin
          pending_q[tag] <= pending_add[tag] ? pending_q[tag] + 1'b1 : pending_q[tag] - 1'b1;
        end
      end
    end
  end

  // merge job completion
  logic [PendingW-1:0] merge_pending_q;
  logic                merge_add;
  logic                merge_remove;
  logic                rect_final_q;
  logic                stats_final_q;
  logic                done_q;
  logic                job_complete;

  assign merge_add = (grant_output || grant_stats) && !jc_all_halt_i;
  assign merge_remove = complete_valid && (complete_client != CLIENT_INGRESS);
  assign job_complete = rect_final_q && (stats_final_q || !stats_enable_q) &&
                        (merge_pending_q == '0) && !jc_all_halt_i;

  assign stats_rect_done = grant_output && rect_req_rect_end && stats_enable_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_pending_q <= '0;
      rect_final_q    <= 1'b0;
      stats_final_q   <= 1'b0;
      done_q          <= 1'b0;
    end else if (jc_all_flush_i) begin
      merge_pending_q <= '0;
      rect_final_q    <= 1'b0;
      stats_final_q   <= 1'b0;
      done_q          <= 1'b0;
    end else begin
      if (merge_add != merge_remove) begin
        merge_pending_q <= merge_add ? merge_pending_q + 1'b1 : merge_pending_q - 1'b1;
      end
      if (jc_mg_start_i || job_complete) begin
        rect_final_q  <= 1'b0;
        stats_final_q <= 1'b0;
      end else begin
        if (merge_add && grant_output && rect_req_job_last) begin
          rect_final_q <= 1'b1;
        end
        if (merge_add && grant_stats && stats_req_job_last) begin
          stats_final_q <= 1'b1;
        end
      end
      if (job_complete || done_q) begin
        done_q <= job_complete;
      end
    end
  end

  assign ow_jc_done_o = done_q;

  // work in the unit, or a transfer that can arrive on its ports
  assign unit_busy = jc_mg_start_i || jc_all_flush_i || jc_all_halt_i || jc_ow_curve_write_i ||
                     jc_ow_curve_read_i || in_ow_req_valid_i || in_ow_dat_valid_i ||
                     dn_ow_rect_valid_i || dn_ow_px_valid_i || mg_ow_stats_valid_i ||
                     m_axi_bvalid_i || m_axi_awvalid_o || m_axi_wvalid_o || !ow_jc_idle_o || busy_q || rect_req_valid ||
                     rect_beat_valid || stats_req_valid || stats_beat_valid || curve_out_valid ||
                     (ow_jc_pending_o != '0) || (merge_pending_q != '0) || rect_final_q ||
                     stats_final_q || done_q || ow_jc_err_valid_o || ow_jc_proto_err_o;

endmodule
