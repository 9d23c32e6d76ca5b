module tcn_tile_fetch
  import tcn_pkg::*;
  import tcn_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         jc_mg_start_i,
    // the fetcher reads only the geometry, frame and address fields of the job.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_job_t     jc_mg_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         jc_all_halt_i,
    input  logic         jc_all_flush_i,
    output logic         tf_jc_idle_o,
    output logic         tf_jc_err_valid_o,
    output tcn_axi_err_t tf_jc_err_o,
    output logic         tf_jc_proto_err_o,

    input  logic                       me_tf_vec_valid_i,
    output logic                       tf_me_vec_ready_o,
    input  tcn_vec_t  [MAX_FRAMES-1:0] me_tf_vec_i,
    input  logic                       me_tf_rd_req_valid_i,
    output logic                       tf_me_rd_req_ready_o,
    input  tcn_rreq_t                  me_tf_rd_req_i,
    output logic                       tf_me_rd_dat_valid_o,
    input  logic                       me_tf_rd_dat_ready_i,
    output tcn_rdat_t                  tf_me_rd_dat_o,

    output logic          tf_mg_tile_valid_o,
    input  logic          mg_tf_tile_ready_i,
    output tcn_tile_t     tf_mg_tile_o,
    output logic          tf_mg_win_valid_o,
    input  logic          mg_tf_win_ready_i,
    output tcn_win_beat_t tf_mg_win_o,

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
    output logic                  m_axi_rready_o
);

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

  logic                              start_q;
  logic                              idle_q;
  logic           [       TAG_W-1:0] tag_q;
  tcn_fetch_job_t                    job;

  logic                              req_valid;
  logic                              req_ready;
  tcn_fetch_req_t                    req;
  logic                              cmd_valid;
  logic                              cmd_ready;
  tcn_fetch_win_t                    cmd;
  logic                              queued_cmd_valid;
  logic                              queued_cmd_ready;
  tcn_fetch_win_t                    queued_cmd;
  logic                              window_done;
  logic           [      SLOT_W-1:0] free_slots;

  logic                              store_we;
  logic           [STORE_ADDR_W-1:0] store_waddr;
  logic           [  AXI_DATA_W-1:0] store_wdata;
  logic           [       SEQ_W-1:0] drained;

  logic                              sched_busy;
  logic                              window_busy;
  logic                              outstanding;
  logic                              allocated;

  // a new job is taken only when the previous one has left the unit. the job stays on
  // jc_mg_job_i until the next start, so the registered start still finds it there.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= jc_mg_start_i && !sched_busy && !jc_all_flush_i;
    end
  end

  assign job = '{
          width: jc_mg_job_i.desc.width,
          height: jc_mg_job_i.desc.height,
          frames: jc_mg_job_i.desc.frames,
          ref_index: jc_mg_job_i.desc.ref_index,
          align: jc_mg_job_i.desc.en.align,
          in_base: jc_mg_job_i.desc.in_base,
          frame_pitch: jc_mg_job_i.desc.frame_pitch,
          raw_stride: jc_mg_job_i.layout.raw_stride,
          tile_cols: jc_mg_job_i.layout.tile_cols,
          tile_rows: jc_mg_job_i.layout.tile_rows
      };

  always_ff @(posedge clk_gated) begin
    if (start_q) begin
      tag_q <= jc_mg_job_i.tag;
    end
  end

  tcn_fetch_sched u_sched (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .flush_i     (jc_all_flush_i),
      .start_i     (start_q),
      .job_i       (job),
      .vec_valid_i (me_tf_vec_valid_i),
      .vec_ready_o (tf_me_vec_ready_o),
      .vec_i       (me_tf_vec_i),
      .tile_valid_o(tf_mg_tile_valid_o),
      .tile_ready_i(mg_tf_tile_ready_i),
      .tile_o      (tf_mg_tile_o),
      .req_valid_o (req_valid),
      .req_ready_i (req_ready),
      .req_o       (req),
      .win_valid_o (cmd_valid),
      .win_ready_i (cmd_ready),
      .win_o       (cmd),
      .win_done_i  (window_done),
      .free_slots_i(free_slots),
      .busy_o      (sched_busy)
  );

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (tcn_fetch_win_t),
      .DEPTH(4)
  ) u_cmd_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_flush_i),
      .in_valid_i (cmd_valid),
      .in_ready_o (cmd_ready),
      .in_data_i  (cmd),
      .out_valid_o(queued_cmd_valid),
      .out_ready_i(queued_cmd_ready),
      .out_data_o (queued_cmd),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  tcn_fetch_axi_rd u_axi_rd (
      .clk_i          (clk_gated),
      .rst_ni         (rst_ni),
      .flush_i        (jc_all_flush_i),
      .halt_i         (jc_all_halt_i),
      .tag_i          (tag_q),
      .win_req_valid_i(req_valid),
      .win_req_ready_o(req_ready),
      .win_req_i      (req),
      .est_req_valid_i(me_tf_rd_req_valid_i),
      .est_req_ready_o(tf_me_rd_req_ready_o),
      .est_req_i      (me_tf_rd_req_i),
      .est_dat_valid_o(tf_me_rd_dat_valid_o),
      .est_dat_ready_i(me_tf_rd_dat_ready_i),
      .est_dat_o      (tf_me_rd_dat_o),
      .store_we_o     (store_we),
      .store_waddr_o  (store_waddr),
      .store_wdata_o  (store_wdata),
      .win_drained_o  (drained),
      .outstanding_o  (outstanding),
      .allocated_o    (allocated),
      .err_valid_o    (tf_jc_err_valid_o),
      .err_o          (tf_jc_err_o),
      .proto_err_o    (tf_jc_proto_err_o),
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
      .m_axi_rready_o (m_axi_rready_o)
  );

  tcn_fetch_window u_window (
      .clk_i        (clk_gated),
      .rst_ni       (rst_ni),
      .flush_i      (jc_all_flush_i),
      .start_i      (start_q),
      .width_i      (jc_mg_job_i.desc.width),
      .height_i     (jc_mg_job_i.desc.height),
      .cmd_valid_i  (queued_cmd_valid),
      .cmd_ready_o  (queued_cmd_ready),
      .cmd_i        (queued_cmd),
      .drained_i    (drained),
      .done_o       (window_done),
      .free_slots_o (free_slots),
      .store_we_i   (store_we),
      .store_waddr_i(store_waddr),
      .store_wdata_i(store_wdata),
      .win_valid_o  (tf_mg_win_valid_o),
      .win_ready_i  (mg_tf_win_ready_i),
      .win_o        (tf_mg_win_o),
      .busy_o       (window_busy)
  );

  // during a halt the pending windows are abandoned, so only the bus counts. the flag is
  // registered, and the unit is idle after a flush.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= jc_all_flush_i
                || (!outstanding
                    && (jc_all_halt_i
                        || (!sched_busy && !window_busy && !queued_cmd_valid && !allocated
                            && !tf_mg_tile_valid_o)));
    end
  end

  assign tf_jc_idle_o = idle_q;

  // work in the unit, or a transfer that can arrive on its ports
  assign unit_busy = jc_mg_start_i || start_q || jc_all_flush_i || jc_all_halt_i || me_tf_vec_valid_i ||
                     me_tf_rd_req_valid_i || m_axi_rvalid_i || m_axi_arvalid_o ||
                     tf_me_rd_dat_valid_o || tf_mg_win_valid_o || outstanding || sched_busy ||
                     window_busy || queued_cmd_valid || allocated || tf_mg_tile_valid_o;

endmodule
