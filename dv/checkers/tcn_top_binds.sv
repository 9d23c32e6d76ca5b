bind tcn_hdr_top tcn_axi_checker u_axi_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .m_axi_arid_i   (m_axi_arid_o),
    .m_axi_araddr_i (m_axi_araddr_o),
    .m_axi_arlen_i  (m_axi_arlen_o),
    .m_axi_arsize_i (m_axi_arsize_o),
    .m_axi_arburst_i(m_axi_arburst_o),
    .m_axi_arcache_i(m_axi_arcache_o),
    .m_axi_arprot_i (m_axi_arprot_o),
    .m_axi_arvalid_i(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_i (m_axi_rready_o),
    .m_axi_awid_i   (m_axi_awid_o),
    .m_axi_awaddr_i (m_axi_awaddr_o),
    .m_axi_awlen_i  (m_axi_awlen_o),
    .m_axi_awsize_i (m_axi_awsize_o),
    .m_axi_awburst_i(m_axi_awburst_o),
    .m_axi_awcache_i(m_axi_awcache_o),
    .m_axi_awprot_i (m_axi_awprot_o),
    .m_axi_awvalid_i(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_i  (m_axi_wdata_o),
    .m_axi_wstrb_i  (m_axi_wstrb_o),
    .m_axi_wlast_i  (m_axi_wlast_o),
    .m_axi_wvalid_i (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_i (m_axi_bready_o),
    // The memory model marks the responses it injects for an ID that is not outstanding.
    .r_stray_i      (tb_top.axi_r_stray),
    .b_stray_i      (tb_top.axi_b_stray)
);

bind tcn_hdr_top tcn_axis_checker u_axis_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_i(s_axis_tready_o),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .s_axis_tlast_i (s_axis_tlast_i)
);

bind tcn_hdr_top tcn_apb_checker u_apb_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_apb_psel_i   (s_apb_psel_i),
    .s_apb_penable_i(s_apb_penable_i),
    .s_apb_pwrite_i (s_apb_pwrite_i),
    .s_apb_paddr_i  (s_apb_paddr_i),
    .s_apb_pwdata_i (s_apb_pwdata_i),
    .s_apb_pstrb_i  (s_apb_pstrb_i),
    .s_apb_pprot_i  (s_apb_pprot_i),
    .s_apb_prdata_i (s_apb_prdata_o),
    .s_apb_pready_i (s_apb_pready_o),
    .s_apb_pslverr_i(s_apb_pslverr_o)
);

bind tcn_hdr_top tcn_top_order_checker u_order_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_apb_psel_i   (s_apb_psel_i),
    .s_apb_penable_i(s_apb_penable_i),
    .s_apb_pwrite_i (s_apb_pwrite_i),
    .s_apb_paddr_i  (s_apb_paddr_i),
    .s_apb_pwdata_i (s_apb_pwdata_i),
    .s_apb_pready_i (s_apb_pready_o),
    .s_apb_pslverr_i(s_apb_pslverr_o),
    .jc_mg_start_i  (jc_mg_start),
    .jc_mg_job_i    (jc_mg_job),
    .jc_all_halt_i  (jc_all_halt),
    .ow_jc_done_i   (ow_jc_done),
    .m_axi_awaddr_i (m_axi_awaddr_o),
    .m_axi_awlen_i  (m_axi_awlen_o),
    .m_axi_awvalid_i(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wstrb_i  (m_axi_wstrb_o),
    .m_axi_wlast_i  (m_axi_wlast_o),
    .m_axi_wvalid_i (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i)
);

// the job controller's bank gates are checked once TCN_JOB_CTRL_GATE_ENABLES is defined as the
// concatenation of their enables, for example {u_job_ctrl.u_queue_gate.en_i, ...}.
`ifdef TCN_JOB_CTRL_GATE_ENABLES
`define TCN_CHECK_JOB_CTRL_GATES 1'b1
`else
`define TCN_CHECK_JOB_CTRL_GATES 1'b0
`define TCN_JOB_CTRL_GATE_ENABLES '0
`endif

bind tcn_hdr_top tcn_idle_gate_checker #(
    .CHECK_JOB_CTRL_GATES(`TCN_CHECK_JOB_CTRL_GATES)
) u_idle_gate_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .s_apb_psel_i       (s_apb_psel_i),
    .s_apb_penable_i    (s_apb_penable_i),
    .s_apb_pwrite_i     (s_apb_pwrite_i),
    .s_apb_paddr_i      (s_apb_paddr_i),
    .s_apb_pwdata_i     (s_apb_pwdata_i),
    .s_apb_pready_i     (s_apb_pready_o),
    .s_apb_pslverr_i    (s_apb_pslverr_o),
    .jc_all_halt_i      (jc_all_halt),
    .ow_jc_done_i       (ow_jc_done),
    .m_axi_arvalid_i    (m_axi_arvalid_o),
    .m_axi_arready_i    (m_axi_arready_i),
    .m_axi_rvalid_i     (m_axi_rvalid_i),
    .m_axi_rready_i     (m_axi_rready_o),
    .m_axi_rlast_i      (m_axi_rlast_i),
    .m_axi_awvalid_i    (m_axi_awvalid_o),
    .m_axi_awready_i    (m_axi_awready_i),
    .m_axi_awlen_i      (m_axi_awlen_o),
    .m_axi_wvalid_i     (m_axi_wvalid_o),
    .m_axi_wready_i     (m_axi_wready_i),
    .m_axi_bvalid_i     (m_axi_bvalid_i),
    .m_axi_bready_i     (m_axi_bready_o),
    .r_stray_i          (tb_top.axi_r_stray),
    .b_stray_i          (tb_top.axi_b_stray),
    .ingress_gate_en_i  (u_ingress.u_datapath_gate.en_i),
    .fetch_gate_en_i    (u_tile_fetch.u_gate.en_i),
    .estimator_gate_en_i(u_motion_est.u_gate.en_i),
    .merge_gate_en_i    (u_merge.u_gate.en_i),
    .denoise_gate_en_i  (u_denoise.u_gate.en_i),
    .writer_gate_en_i   (u_out_write.u_gate.en_i),
    .job_ctrl_gate_en_i (32'(`TCN_JOB_CTRL_GATE_ENABLES))
);
