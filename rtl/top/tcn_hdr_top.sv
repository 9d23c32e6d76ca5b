module tcn_hdr_top
  import tcn_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // pixel stream
  input  logic                  s_axis_tvalid_i,
  output logic                  s_axis_tready_o,
  input  logic [31:0]           s_axis_tdata_i,
  input  logic [3:0]            s_axis_tuser_i,
  input  logic                  s_axis_tlast_i,

  // register port
  input  logic                  s_apb_psel_i,
  input  logic                  s_apb_penable_i,
  input  logic                  s_apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0] s_apb_paddr_i,
  input  logic [APB_DATA_W-1:0] s_apb_pwdata_i,
  input  logic [3:0]            s_apb_pstrb_i,
  input  logic [2:0]            s_apb_pprot_i,
  output logic [APB_DATA_W-1:0] s_apb_prdata_o,
  output logic                  s_apb_pready_o,
  output logic                  s_apb_pslverr_o,
  output logic                  irq_o,

  // read master
  output logic [AXI_ID_W-1:0]   m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
  output logic [AXI_LEN_W-1:0]  m_axi_arlen_o,
  output logic [2:0]            m_axi_arsize_o,
  output logic [1:0]            m_axi_arburst_o,
  output logic [3:0]            m_axi_arcache_o,
  output logic [2:0]            m_axi_arprot_o,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]   m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
  input  logic [1:0]            m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,

  // write master
  output logic [AXI_ID_W-1:0]   m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
  output logic [AXI_LEN_W-1:0]  m_axi_awlen_o,
  output logic [2:0]            m_axi_awsize_o,
  output logic [1:0]            m_axi_awburst_o,
  output logic [3:0]            m_axi_awcache_o,
  output logic [2:0]            m_axi_awprot_o,
  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  input  logic [AXI_ID_W-1:0]   m_axi_bid_i,
  input  logic [1:0]            m_axi_bresp_i,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o
);

  localparam int unsigned CurveRegionBit = 11;
  localparam int unsigned CurveBankBit = 10;
  localparam int unsigned CurveWordBit = 2;
  localparam int unsigned CurveWordW = 8;
  localparam logic [CurveWordW-1:0] CurveWords = CurveWordW'(129);
  localparam int unsigned CurveOddBit = 16;

  // job control
  logic [APB_DATA_W-1:0]   jc_apb_prdata;
  logic                    jc_apb_curve_read;
  logic                    jc_in_start;
  tcn_job_t                jc_in_job;
  logic                    in_jc_ready;
  logic                    in_jc_last;
  logic                    in_jc_written;
  logic [TAG_W-1:0]        in_jc_written_tag;
  tcn_in_events_t          in_jc_events;
  logic                    in_jc_idle;
  logic                    jc_mg_start;
  tcn_job_t                jc_mg_job;
  logic                    jc_all_halt;
  logic                    jc_all_flush;
  logic [QUEUE_DEPTH-1:0]  ow_jc_pending;
  logic                    ow_jc_done;
  logic                    ow_jc_idle;
  logic                    tf_jc_idle;
  logic                    mg_jc_idle;
  logic                    tf_jc_err_valid;
  tcn_axi_err_t            tf_jc_err;
  logic                    tf_jc_proto_err;
  logic                    ow_jc_err_valid;
  tcn_axi_err_t            ow_jc_err;
  logic                    ow_jc_proto_err;
  logic                    jc_ow_curve_write;
  logic                    jc_ow_curve_accept;
  logic                    jc_ow_curve_read;
  logic                    jc_ow_curve_bank;
  logic [7:0]              jc_ow_curve_word;
  logic [1:0][CURVE_OUT_W-1:0] jc_ow_curve_data;
  logic [1:0][CURVE_OUT_W-1:0] ow_jc_curve_data;

  // ready ports before the reset gate
  logic                    in_axis_tready;
  logic                    tf_axi_rready;
  logic                    ow_axi_bready;

  // ingress writes
  logic                    in_ow_req_valid;
  logic                    ow_in_req_ready;
  tcn_wreq_t               in_ow_req;
  logic                    in_ow_dat_valid;
  logic                    ow_in_dat_ready;
  tcn_wdat_t               in_ow_dat;

  // estimator to fetcher
  logic                    me_tf_vec_valid;
  logic                    tf_me_vec_ready;
  tcn_vec_t [MAX_FRAMES-1:0] me_tf_vec;
  logic                    me_tf_rd_req_valid;
  logic                    tf_me_rd_req_ready;
  tcn_rreq_t               me_tf_rd_req;
  logic                    tf_me_rd_dat_valid;
  logic                    me_tf_rd_dat_ready;
  tcn_rdat_t               tf_me_rd_dat;
  logic                    me_jc_idle;

  // fetch to merge
  logic                    tf_mg_tile_valid;
  logic                    mg_tf_tile_ready;
  tcn_tile_t               tf_mg_tile;
  logic                    tf_mg_win_valid;
  logic                    mg_tf_win_ready;
  tcn_win_beat_t           tf_mg_win;

  // merge to denoiser
  logic                    mg_dn_rect_valid;
  logic                    dn_mg_rect_ready;
  tcn_rect_t               mg_dn_rect;
  logic                    mg_dn_px_valid;
  logic                    dn_mg_px_ready;
  tcn_px_beat_t            mg_dn_px;
  logic                    dn_jc_idle;

  // denoiser to writer
  logic                    dn_ow_rect_valid;
  logic                    ow_dn_rect_ready;
  tcn_rect_t               dn_ow_rect;
  logic                    dn_ow_px_valid;
  logic                    ow_dn_px_ready;
  tcn_px_beat_t            dn_ow_px;

  // merge to writer
  logic                    mg_ow_stats_valid;
  logic                    ow_mg_stats_ready;
  tcn_stats_t              mg_ow_stats;

  tcn_job_ctrl u_job_ctrl (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .s_apb_psel_i         (s_apb_psel_i),
    .s_apb_penable_i      (s_apb_penable_i),
    .s_apb_pwrite_i       (s_apb_pwrite_i),
    .s_apb_paddr_i        (s_apb_paddr_i),
    .s_apb_pwdata_i       (s_apb_pwdata_i),
    .s_apb_pstrb_i        (s_apb_pstrb_i),
    .s_apb_pprot_i        (s_apb_pprot_i),
    .jc_apb_prdata_o      (jc_apb_prdata),
    .jc_apb_curve_read_o  (jc_apb_curve_read),
    .s_apb_pready_o       (s_apb_pready_o),
    .s_apb_pslverr_o      (s_apb_pslverr_o),
    .jc_ow_curve_accept_o (jc_ow_curve_accept),
    .irq_o                (irq_o),
    .jc_in_start_o        (jc_in_start),
    .jc_in_job_o          (jc_in_job),
    .in_jc_ready_i        (in_jc_ready),
    .in_jc_last_i         (in_jc_last),
    .in_jc_written_i      (in_jc_written),
    .in_jc_written_tag_i  (in_jc_written_tag),
    .in_jc_events_i       (in_jc_events),
    .in_jc_idle_i         (in_jc_idle),
    .jc_mg_start_o        (jc_mg_start),
    .jc_mg_job_o          (jc_mg_job),
    .jc_all_halt_o        (jc_all_halt),
    .jc_all_flush_o       (jc_all_flush),
    .ow_jc_pending_i      (ow_jc_pending),
    .ow_jc_done_i         (ow_jc_done),
    .ow_jc_idle_i         (ow_jc_idle),
    .tf_jc_idle_i         (tf_jc_idle),
    .mg_jc_idle_i         (mg_jc_idle),
    .dn_jc_idle_i         (dn_jc_idle),
    .me_jc_idle_i         (me_jc_idle),
    .tf_jc_err_valid_i    (tf_jc_err_valid),
    .tf_jc_err_i          (tf_jc_err),
    .tf_jc_proto_err_i    (tf_jc_proto_err),
    .ow_jc_err_valid_i    (ow_jc_err_valid),
    .ow_jc_err_i          (ow_jc_err),
    .ow_jc_proto_err_i    (ow_jc_proto_err)
  );

  // A curve bank is read in the setup phase and its word is returned in the first access
  // cycle, so the decode and the read data mux sit here between the block ports and the
  // units. A write is applied in the access cycle that the job controller answers without
  // an error, which the output writer checks itself, so that no path runs from one unit
  // through this logic to another.
  assign jc_ow_curve_read  = s_apb_psel_i && !s_apb_penable_i && !s_apb_pwrite_i
                             && s_apb_paddr_i[CurveRegionBit]
                             && (jc_ow_curve_word < CurveWords);
  assign jc_ow_curve_write = s_apb_psel_i && s_apb_penable_i && s_apb_pwrite_i
                             && s_apb_paddr_i[CurveRegionBit];
  assign jc_ow_curve_bank  = s_apb_paddr_i[CurveBankBit];
  assign jc_ow_curve_word  = s_apb_paddr_i[CurveWordBit+:CurveWordW];
  assign jc_ow_curve_data[0] = s_apb_pwdata_i[CURVE_OUT_W-1:0];
  assign jc_ow_curve_data[1] = s_apb_pwdata_i[CurveOddBit+:CURVE_OUT_W];

  assign s_apb_prdata_o = jc_apb_curve_read
      ? {2'd0, ow_jc_curve_data[1], 2'd0, ow_jc_curve_data[0]}
      : jc_apb_prdata;

  // ready ports, low in reset and high from the first cycle after it. the ingress loads its
  // ready flop from the halt a cycle late, so the halt itself raises the stream ready.
  assign s_axis_tready_o = rst_ni && (in_axis_tready || jc_all_halt);
  assign m_axi_rready_o  = rst_ni && tf_axi_rready;
  assign m_axi_bready_o  = rst_ni && ow_axi_bready;

  tcn_ingress u_ingress (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .s_axis_tvalid_i    (s_axis_tvalid_i),
    .s_axis_tready_o    (in_axis_tready),
    .s_axis_tdata_i     (s_axis_tdata_i),
    .s_axis_tuser_i     (s_axis_tuser_i),
    .s_axis_tlast_i     (s_axis_tlast_i),
    .jc_in_start_i      (jc_in_start),
    .jc_in_job_i        (jc_in_job),
    .in_jc_ready_o      (in_jc_ready),
    .in_jc_last_o       (in_jc_last),
    .in_jc_written_o    (in_jc_written),
    .in_jc_written_tag_o(in_jc_written_tag),
    .in_jc_events_o     (in_jc_events),
    .in_jc_idle_o       (in_jc_idle),
    .jc_all_halt_i      (jc_all_halt),
    .jc_all_flush_i     (jc_all_flush),
    .in_ow_req_valid_o  (in_ow_req_valid),
    .ow_in_req_ready_i  (ow_in_req_ready),
    .in_ow_req_o        (in_ow_req),
    .in_ow_dat_valid_o  (in_ow_dat_valid),
    .ow_in_dat_ready_i  (ow_in_dat_ready),
    .in_ow_dat_o        (in_ow_dat)
  );

  tcn_motion_est u_motion_est (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .jc_mg_start_i        (jc_mg_start),
    .jc_mg_job_i          (jc_mg_job),
    .jc_all_halt_i        (jc_all_halt),
    .jc_all_flush_i       (jc_all_flush),
    .me_jc_idle_o         (me_jc_idle),
    .me_tf_vec_valid_o    (me_tf_vec_valid),
    .tf_me_vec_ready_i    (tf_me_vec_ready),
    .me_tf_vec_o          (me_tf_vec),
    .me_tf_rd_req_valid_o (me_tf_rd_req_valid),
    .tf_me_rd_req_ready_i (tf_me_rd_req_ready),
    .me_tf_rd_req_o       (me_tf_rd_req),
    .tf_me_rd_dat_valid_i (tf_me_rd_dat_valid),
    .me_tf_rd_dat_ready_o (me_tf_rd_dat_ready),
    .tf_me_rd_dat_i       (tf_me_rd_dat)
  );

  tcn_tile_fetch u_tile_fetch (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .jc_mg_start_i        (jc_mg_start),
    .jc_mg_job_i          (jc_mg_job),
    .jc_all_halt_i        (jc_all_halt),
    .jc_all_flush_i       (jc_all_flush),
    .tf_jc_idle_o         (tf_jc_idle),
    .tf_jc_err_valid_o    (tf_jc_err_valid),
    .tf_jc_err_o          (tf_jc_err),
    .tf_jc_proto_err_o    (tf_jc_proto_err),
    .me_tf_vec_valid_i    (me_tf_vec_valid),
    .tf_me_vec_ready_o    (tf_me_vec_ready),
    .me_tf_vec_i          (me_tf_vec),
    .me_tf_rd_req_valid_i (me_tf_rd_req_valid),
    .tf_me_rd_req_ready_o (tf_me_rd_req_ready),
    .me_tf_rd_req_i       (me_tf_rd_req),
    .tf_me_rd_dat_valid_o (tf_me_rd_dat_valid),
    .me_tf_rd_dat_ready_i (me_tf_rd_dat_ready),
    .tf_me_rd_dat_o       (tf_me_rd_dat),
    .tf_mg_tile_valid_o   (tf_mg_tile_valid),
    .mg_tf_tile_ready_i   (mg_tf_tile_ready),
    .tf_mg_tile_o         (tf_mg_tile),
    .tf_mg_win_valid_o    (tf_mg_win_valid),
    .mg_tf_win_ready_i    (mg_tf_win_ready),
    .tf_mg_win_o          (tf_mg_win),
    .m_axi_arid_o         (m_axi_arid_o),
    .m_axi_araddr_o       (m_axi_araddr_o),
    .m_axi_arlen_o        (m_axi_arlen_o),
    .m_axi_arsize_o       (m_axi_arsize_o),
    .m_axi_arburst_o      (m_axi_arburst_o),
    .m_axi_arcache_o      (m_axi_arcache_o),
    .m_axi_arprot_o       (m_axi_arprot_o),
    .m_axi_arvalid_o      (m_axi_arvalid_o),
    .m_axi_arready_i      (m_axi_arready_i),
    .m_axi_rid_i          (m_axi_rid_i),
    .m_axi_rdata_i        (m_axi_rdata_i),
    .m_axi_rresp_i        (m_axi_rresp_i),
    .m_axi_rlast_i        (m_axi_rlast_i),
    .m_axi_rvalid_i       (m_axi_rvalid_i),
    .m_axi_rready_o       (tf_axi_rready)
  );

  tcn_merge u_merge (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .jc_mg_start_i       (jc_mg_start),
    .jc_mg_job_i         (jc_mg_job),
    .jc_all_flush_i      (jc_all_flush),
    .mg_jc_idle_o        (mg_jc_idle),
    .tf_mg_tile_valid_i  (tf_mg_tile_valid),
    .mg_tf_tile_ready_o  (mg_tf_tile_ready),
    .tf_mg_tile_i        (tf_mg_tile),
    .tf_mg_win_valid_i   (tf_mg_win_valid),
    .mg_tf_win_ready_o   (mg_tf_win_ready),
    .tf_mg_win_i         (tf_mg_win),
    .mg_dn_rect_valid_o  (mg_dn_rect_valid),
    .dn_mg_rect_ready_i  (dn_mg_rect_ready),
    .mg_dn_rect_o        (mg_dn_rect),
    .mg_dn_px_valid_o    (mg_dn_px_valid),
    .dn_mg_px_ready_i    (dn_mg_px_ready),
    .mg_dn_px_o          (mg_dn_px),
    .mg_ow_stats_valid_o (mg_ow_stats_valid),
    .ow_mg_stats_ready_i (ow_mg_stats_ready),
    .mg_ow_stats_o       (mg_ow_stats)
  );

  tcn_denoise u_denoise (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .jc_mg_start_i      (jc_mg_start),
    .jc_mg_job_i        (jc_mg_job),
    .jc_all_flush_i     (jc_all_flush),
    .dn_jc_idle_o       (dn_jc_idle),
    .mg_dn_rect_valid_i (mg_dn_rect_valid),
    .dn_mg_rect_ready_o (dn_mg_rect_ready),
    .mg_dn_rect_i       (mg_dn_rect),
    .mg_dn_px_valid_i   (mg_dn_px_valid),
    .dn_mg_px_ready_o   (dn_mg_px_ready),
    .mg_dn_px_i         (mg_dn_px),
    .dn_ow_rect_valid_o (dn_ow_rect_valid),
    .ow_dn_rect_ready_i (ow_dn_rect_ready),
    .dn_ow_rect_o       (dn_ow_rect),
    .dn_ow_px_valid_o   (dn_ow_px_valid),
    .ow_dn_px_ready_i   (ow_dn_px_ready),
    .dn_ow_px_o         (dn_ow_px)
  );

  tcn_out_write u_out_write (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .jc_mg_start_i       (jc_mg_start),
    .jc_mg_job_i         (jc_mg_job),
    .jc_all_halt_i       (jc_all_halt),
    .jc_all_flush_i      (jc_all_flush),
    .ow_jc_pending_o     (ow_jc_pending),
    .ow_jc_done_o        (ow_jc_done),
    .ow_jc_idle_o        (ow_jc_idle),
    .ow_jc_err_valid_o   (ow_jc_err_valid),
    .ow_jc_err_o         (ow_jc_err),
    .ow_jc_proto_err_o   (ow_jc_proto_err),
    .jc_ow_curve_write_i (jc_ow_curve_write),
    .jc_ow_curve_accept_i(jc_ow_curve_accept),
    .jc_ow_curve_read_i  (jc_ow_curve_read),
    .jc_ow_curve_bank_i  (jc_ow_curve_bank),
    .jc_ow_curve_word_i  (jc_ow_curve_word),
    .jc_ow_curve_data_i  (jc_ow_curve_data),
    .ow_jc_curve_data_o  (ow_jc_curve_data),
    .in_ow_req_valid_i   (in_ow_req_valid),
    .ow_in_req_ready_o   (ow_in_req_ready),
    .in_ow_req_i         (in_ow_req),
    .in_ow_dat_valid_i   (in_ow_dat_valid),
    .ow_in_dat_ready_o   (ow_in_dat_ready),
    .in_ow_dat_i         (in_ow_dat),
    .dn_ow_rect_valid_i  (dn_ow_rect_valid),
    .ow_dn_rect_ready_o  (ow_dn_rect_ready),
    .dn_ow_rect_i        (dn_ow_rect),
    .dn_ow_px_valid_i    (dn_ow_px_valid),
    .ow_dn_px_ready_o    (ow_dn_px_ready),
    .dn_ow_px_i          (dn_ow_px),
    .mg_ow_stats_valid_i (mg_ow_stats_valid),
    .ow_mg_stats_ready_o (ow_mg_stats_ready),
    .mg_ow_stats_i       (mg_ow_stats),
    .m_axi_awid_o        (m_axi_awid_o),
    .m_axi_awaddr_o      (m_axi_awaddr_o),
    .m_axi_awlen_o       (m_axi_awlen_o),
    .m_axi_awsize_o      (m_axi_awsize_o),
    .m_axi_awburst_o     (m_axi_awburst_o),
    .m_axi_awcache_o     (m_axi_awcache_o),
    .m_axi_awprot_o      (m_axi_awprot_o),
    .m_axi_awvalid_o     (m_axi_awvalid_o),
    .m_axi_awready_i     (m_axi_awready_i),
    .m_axi_wdata_o       (m_axi_wdata_o),
    .m_axi_wstrb_o       (m_axi_wstrb_o),
    .m_axi_wlast_o       (m_axi_wlast_o),
    .m_axi_wvalid_o      (m_axi_wvalid_o),
    .m_axi_wready_i      (m_axi_wready_i),
    .m_axi_bid_i         (m_axi_bid_i),
    .m_axi_bresp_i       (m_axi_bresp_i),
    .m_axi_bvalid_i      (m_axi_bvalid_i),
    .m_axi_bready_o      (ow_axi_bready)
  );

endmodule
