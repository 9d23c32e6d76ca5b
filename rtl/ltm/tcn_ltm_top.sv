module tcn_ltm_top
  import tcn_pkg::APB_ADDR_W;
  import tcn_pkg::APB_DATA_W;
  import tcn_pkg::AXI_ID_W;
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_LEN_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_STRB_W;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register port
    input  logic                  s_apb_psel_i,
    input  logic                  s_apb_penable_i,
    input  logic                  s_apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input  logic [APB_DATA_W-1:0] s_apb_pwdata_i,
    input  logic [           3:0] s_apb_pstrb_i,
    input  logic [           2:0] s_apb_pprot_i,
    output logic [APB_DATA_W-1:0] s_apb_prdata_o,
    output logic                  s_apb_pready_o,
    output logic                  s_apb_pslverr_o,
    output logic                  irq_o,

    // read master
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
    output logic                  m_axi_rready_o,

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

  // job and pass broadcast
  tcn_ltm_job_t                                     ctrl_all_job;
  tcn_ltm_curves_t                                  ctrl_all_curves;
  logic                                             ctrl_all_pass_start;
  tcn_ltm_pass_t                                    ctrl_all_pass;
  logic                                             ctrl_all_halt;
  logic                                             ctrl_all_flush;

  // completion and errors
  logic                                             rd_ctrl_done;
  logic                                             rd_ctrl_idle;
  logic                                             luma_ctrl_done;
  logic                                             pyramid_ctrl_done;
  logic                                             recon_ctrl_done;
  logic                                             apply_ctrl_done;
  logic                                             wr_ctrl_idle;
  logic                                             rd_ctrl_err_valid;
  tcn_ltm_axi_err_t                                 rd_ctrl_err;
  logic                                             rd_ctrl_proto_err;
  logic                                             wr_ctrl_err_valid;
  tcn_ltm_axi_err_t                                 wr_ctrl_err;
  logic                                             wr_ctrl_proto_err;

  // read streams
  logic             [RD_STREAMS-1:0]                rd_all_valid;
  tcn_ltm_rd_beat_t [RD_STREAMS-1:0]                rd_all_beat;
  logic                                             luma_rd_ready;
  logic                                             recon_rd_fine_ready;
  logic                                             recon_rd_coarse_ready;
  logic                                             recon_rd_coarse_e_ready;
  logic                                             apply_rd_plane_ready;

  // datapath
  logic                                             luma_pyramid_valid;
  logic                                             pyramid_luma_ready;
  tcn_ltm_g0_t                                      luma_pyramid_g0;
  logic                                             luma_apply_valid;
  logic                                             apply_luma_ready;
  tcn_ltm_quad_t                                    luma_apply_quad;

  // write clients
  logic             [WR_CLIENTS-1:0]                all_wr_beat_valid;
  logic             [WR_CLIENTS-1:0]                wr_all_beat_ready;
  tcn_ltm_wbeat_t   [WR_CLIENTS-1:0]                all_wr_beat;
  logic             [WR_CLIENTS-1:0]                all_wr_burst_valid;
  logic             [WR_CLIENTS-1:0]                wr_all_burst_ready;
  tcn_ltm_wburst_t  [WR_CLIENTS-1:0]                all_wr_burst;

  // bus readies, held low in reset
  logic                                             rd_top_rready;
  logic                                             wr_top_bready;

  assign m_axi_rready_o = rst_ni && rd_top_rready;
  assign m_axi_bready_o = rst_ni && wr_top_bready;

  // the raw stream feeds the luma in full-resolution passes and the reconstruction's fine
  // rows in reconstruction passes; each consumer holds ready low outside its own passes

  tcn_ltm_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_apb_psel_i     (s_apb_psel_i),
      .s_apb_penable_i  (s_apb_penable_i),
      .s_apb_pwrite_i   (s_apb_pwrite_i),
      .s_apb_paddr_i    (s_apb_paddr_i),
      .s_apb_pwdata_i   (s_apb_pwdata_i),
      .s_apb_pstrb_i    (s_apb_pstrb_i),
      .s_apb_pprot_i    (s_apb_pprot_i),
      .s_apb_prdata_o   (s_apb_prdata_o),
      .s_apb_pready_o   (s_apb_pready_o),
      .s_apb_pslverr_o  (s_apb_pslverr_o),
      .irq_o            (irq_o),
      .job_o            (ctrl_all_job),
      .curves_o         (ctrl_all_curves),
      .pass_start_o     (ctrl_all_pass_start),
      .pass_o           (ctrl_all_pass),
      .halt_o           (ctrl_all_halt),
      .flush_o          (ctrl_all_flush),
      .rd_done_i        (rd_ctrl_done),
      .rd_idle_i        (rd_ctrl_idle),
      .luma_done_i      (luma_ctrl_done),
      .pyramid_done_i   (pyramid_ctrl_done),
      .recon_done_i     (recon_ctrl_done),
      .apply_done_i     (apply_ctrl_done),
      .wr_idle_i        (wr_ctrl_idle),
      .rd_err_valid_i   (rd_ctrl_err_valid),
      .rd_err_i         (rd_ctrl_err),
      .rd_proto_err_i   (rd_ctrl_proto_err),
      .wr_err_valid_i   (wr_ctrl_err_valid),
      .wr_err_i         (wr_ctrl_err),
      .wr_proto_err_i   (wr_ctrl_proto_err)
  );

  tcn_ltm_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .halt_i         (ctrl_all_halt),
      .flush_i        (ctrl_all_flush),
      .pass_start_i   (ctrl_all_pass_start),
      .pass_i         (ctrl_all_pass),
      .done_o         (rd_ctrl_done),
      .idle_o         (rd_ctrl_idle),
      .beat_valid_o   (rd_all_valid),
      // consumers of each stream, RD_COARSE_E down to RD_RAW
      .beat_ready_i   ({recon_rd_coarse_e_ready, apply_rd_plane_ready, luma_rd_ready}),
      .beat_ready_shared_i({1'b0, recon_rd_coarse_ready, recon_rd_fine_ready}),
      .beat_o         (rd_all_beat),
      .err_valid_o    (rd_ctrl_err_valid),
      .err_o          (rd_ctrl_err),
      .proto_err_o    (rd_ctrl_proto_err),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rd_top_rready)
  );

  tcn_ltm_luma u_luma (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (ctrl_all_flush),
      .job_i            (ctrl_all_job),
      .pass_start_i     (ctrl_all_pass_start),
      .pass_i           (ctrl_all_pass),
      .done_o           (luma_ctrl_done),
      .in_valid_i       (rd_all_valid[RD_RAW]),
      .in_ready_o       (luma_rd_ready),
      .in_beat_i        (rd_all_beat[RD_RAW]),
      .pyramid_valid_o  (luma_pyramid_valid),
      .pyramid_ready_i  (pyramid_luma_ready),
      .pyramid_g0_o     (luma_pyramid_g0),
      .apply_valid_o    (luma_apply_valid),
      .apply_ready_i    (apply_luma_ready),
      .apply_quad_o     (luma_apply_quad),
      .wr_beat_valid_o  (all_wr_beat_valid[WR_HIST]),
      .wr_beat_ready_i  (wr_all_beat_ready[WR_HIST]),
      .wr_beat_o        (all_wr_beat[WR_HIST]),
      .wr_burst_valid_o (all_wr_burst_valid[WR_HIST]),
      .wr_burst_ready_i (wr_all_burst_ready[WR_HIST]),
      .wr_burst_o       (all_wr_burst[WR_HIST])
  );

  tcn_ltm_pyramid u_pyramid (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (ctrl_all_flush),
      .job_i           (ctrl_all_job),
      .pass_start_i    (ctrl_all_pass_start),
      .pass_i          (ctrl_all_pass),
      .done_o          (pyramid_ctrl_done),
      .in_valid_i      (luma_pyramid_valid),
      .in_ready_o      (pyramid_luma_ready),
      .in_g0_i         (luma_pyramid_g0),
      .wr_beat_valid_o (all_wr_beat_valid[WR_LEVELS]),
      .wr_beat_ready_i (wr_all_beat_ready[WR_LEVELS]),
      .wr_beat_o       (all_wr_beat[WR_LEVELS]),
      .wr_burst_valid_o(all_wr_burst_valid[WR_LEVELS]),
      .wr_burst_ready_i(wr_all_burst_ready[WR_LEVELS]),
      .wr_burst_o      (all_wr_burst[WR_LEVELS])
  );

  tcn_ltm_recon u_recon (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (ctrl_all_flush),
      .job_i            (ctrl_all_job),
      .curves_i         (ctrl_all_curves),
      .pass_start_i     (ctrl_all_pass_start),
      .pass_i           (ctrl_all_pass),
      .done_o           (recon_ctrl_done),
      .fine_valid_i     (rd_all_valid[RD_RAW]),
      .fine_ready_o     (recon_rd_fine_ready),
      .fine_beat_i      (rd_all_beat[RD_RAW]),
      .coarse_valid_i   (rd_all_valid[RD_PLANE]),
      .coarse_ready_o   (recon_rd_coarse_ready),
      .coarse_beat_i    (rd_all_beat[RD_PLANE]),
      .coarse_e_valid_i (rd_all_valid[RD_COARSE_E]),
      .coarse_e_ready_o (recon_rd_coarse_e_ready),
      .coarse_e_beat_i  (rd_all_beat[RD_COARSE_E]),
      .wr_beat_valid_o  (all_wr_beat_valid[WR_RECON]),
      .wr_beat_ready_i  (wr_all_beat_ready[WR_RECON]),
      .wr_beat_o        (all_wr_beat[WR_RECON]),
      .wr_burst_valid_o (all_wr_burst_valid[WR_RECON]),
      .wr_burst_ready_i (wr_all_burst_ready[WR_RECON]),
      .wr_burst_o       (all_wr_burst[WR_RECON])
  );

  tcn_ltm_apply u_apply (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (ctrl_all_flush),
      .job_i           (ctrl_all_job),
      .curves_i        (ctrl_all_curves),
      .pass_start_i    (ctrl_all_pass_start),
      .pass_i          (ctrl_all_pass),
      .done_o          (apply_ctrl_done),
      .quad_valid_i    (luma_apply_valid),
      .quad_ready_o    (apply_luma_ready),
      .quad_i          (luma_apply_quad),
      .plane_valid_i   (rd_all_valid[RD_PLANE]),
      .plane_ready_o   (apply_rd_plane_ready),
      .plane_beat_i    (rd_all_beat[RD_PLANE]),
      .wr_beat_valid_o (all_wr_beat_valid[WR_OUTPUT]),
      .wr_beat_ready_i (wr_all_beat_ready[WR_OUTPUT]),
      .wr_beat_o       (all_wr_beat[WR_OUTPUT]),
      .wr_burst_valid_o(all_wr_burst_valid[WR_OUTPUT]),
      .wr_burst_ready_i(wr_all_burst_ready[WR_OUTPUT]),
      .wr_burst_o      (all_wr_burst[WR_OUTPUT])
  );

  tcn_ltm_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .halt_i         (ctrl_all_halt),
      .flush_i        (ctrl_all_flush),
      .beat_valid_i   (all_wr_beat_valid),
      .beat_ready_o   (wr_all_beat_ready),
      .beat_i         (all_wr_beat),
      .burst_valid_i  (all_wr_burst_valid),
      .burst_ready_o  (wr_all_burst_ready),
      .burst_i        (all_wr_burst),
      .idle_o         (wr_ctrl_idle),
      .err_valid_o    (wr_ctrl_err_valid),
      .err_o          (wr_ctrl_err),
      .proto_err_o    (wr_ctrl_proto_err),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (wr_top_bready)
  );

endmodule
