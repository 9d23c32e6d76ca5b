module tcn_ltm_recon
  import tcn_pkg::AXI_ADDR_W;
  import tcn_ltm_pkg::*;
  import tcn_ltm_recon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // the level count, the plane layout, the curves of the level and the pass kind are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_ltm_job_t    job_i,
    input  tcn_ltm_curves_t curves_i,
    input  logic            pass_start_i,
    input  tcn_ltm_pass_t   pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            done_o,

    input  logic             fine_valid_i,
    output logic             fine_ready_o,
    input  tcn_ltm_rd_beat_t fine_beat_i,
    input  logic             coarse_valid_i,
    output logic             coarse_ready_o,
    input  tcn_ltm_rd_beat_t coarse_beat_i,
    input  logic             coarse_e_valid_i,
    output logic             coarse_e_ready_o,
    input  tcn_ltm_rd_beat_t coarse_e_beat_i,

    output logic            wr_beat_valid_o,
    input  logic            wr_beat_ready_i,
    output tcn_ltm_wbeat_t  wr_beat_o,
    output logic            wr_burst_valid_o,
    input  logic            wr_burst_ready_i,
    output tcn_ltm_wburst_t wr_burst_o
);

  localparam int unsigned CorrDepth = 32;
  localparam int unsigned CurveIndexW = $clog2(DETAIL_CURVES);

  // clock gate
  logic active_q;
  logic gate_enable;
  logic clk_gated;

  assign gate_enable = active_q || pass_start_i || flush_i;

  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  // pass and level geometry
  logic start;
  logic start_q;
  logic run;
  logic finish;
  logic [LEVEL_W-1:0] level_q;
  logic base_mode_q;
  logic [FINE_COUNT_W-1:0] fine_width_q;
  logic [ROW_COUNT_W-1:0] fine_height_q;
  logic [COARSE_COUNT_W-1:0] coarse_width_q;
  logic [ROW_COUNT_W-1:0] coarse_height_q;
  logic [AXI_ADDR_W-1:0] out_base_q;
  logic [PLANE_STRIDE_W-1:0] out_stride_q;

  assign start = pass_start_i && (pass_i.kind == PASS_RECON);
  assign run   = active_q && !start_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      start_q  <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      start_q  <= 1'b0;
    end else begin
      start_q <= start;
      if (start) begin
        active_q <= 1'b1;
      end else if (finish) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (start) begin
      level_q <= pass_i.level;
      base_mode_q <= (pass_i.level + 1'b1 == job_i.desc.ctrl.levels);
      fine_width_q <= FINE_COUNT_W'(job_i.layout.width[pass_i.level]);
      fine_height_q <= ROW_COUNT_W'(job_i.layout.height[pass_i.level]);
      coarse_width_q <= COARSE_COUNT_W'(job_i.layout.width[pass_i.level+1'b1]);
      coarse_height_q <= ROW_COUNT_W'(job_i.layout.height[pass_i.level+1'b1]);
      out_base_q      <= (pass_i.level == LEVEL_W'(1)) ? job_i.desc.gain_out_base :
          job_i.layout.e_base[pass_i.level];
      out_stride_q <= job_i.layout.e_stride[pass_i.level];
    end
  end

  assign done_o = finish;

  // two-entry skid buffers on the read streams, so that each ready comes from a flop
  logic             fine_skid_ready;
  logic             fine_skid_valid;
  logic             fine_skid_pop;
  tcn_ltm_rd_beat_t fine_skid_beat;
  logic             coarse_skid_ready;
  logic             coarse_skid_valid;
  logic             coarse_skid_pop;
  tcn_ltm_rd_beat_t coarse_skid_beat;
  logic             coarse_e_skid_ready;
  logic             coarse_e_skid_valid;
  logic             coarse_e_skid_pop;
  tcn_ltm_rd_beat_t coarse_e_skid_beat;

  assign fine_ready_o     = run && fine_skid_ready;
  assign coarse_ready_o   = run && coarse_skid_ready;
  assign coarse_e_ready_o = run && !base_mode_q && coarse_e_skid_ready;

  // verilator lint_off PINCONNECTEMPTY
  tcn_fifo #(
      .T    (tcn_ltm_rd_beat_t),
      .DEPTH(2)
  ) u_fine_skid (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (fine_valid_i && fine_ready_o),
      .in_ready_o (fine_skid_ready),
      .in_data_i  (fine_beat_i),
      .out_valid_o(fine_skid_valid),
      .out_ready_i(fine_skid_pop),
      .out_data_o (fine_skid_beat),
      .count_o    ()
  );

  tcn_fifo #(
      .T    (tcn_ltm_rd_beat_t),
      .DEPTH(2)
  ) u_coarse_skid (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (coarse_valid_i && coarse_ready_o),
      .in_ready_o (coarse_skid_ready),
      .in_data_i  (coarse_beat_i),
      .out_valid_o(coarse_skid_valid),
      .out_ready_i(coarse_skid_pop),
      .out_data_o (coarse_skid_beat),
      .count_o    ()
  );

  tcn_fifo #(
      .T    (tcn_ltm_rd_beat_t),
      .DEPTH(2)
  ) u_coarse_e_skid (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (coarse_e_valid_i && coarse_e_ready_o),
      .in_ready_o (coarse_e_skid_ready),
      .in_data_i  (coarse_e_beat_i),
      .out_valid_o(coarse_e_skid_valid),
      .out_ready_i(coarse_e_skid_pop),
      .out_data_o (coarse_e_skid_beat),
      .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // coarse rows into the ring
  logic                                                      ring_write;
  logic                  [ RING_SLOT_W-1:0]                  ring_write_slot;
  logic                  [COARSE_COL_W-1:0]                  ring_write_col;
  tcn_ltm_recon_coarse_t                                     ring_write_data;
  logic                  [ ROW_COUNT_W-1:0]                  rows_written;
  logic                  [ ROW_COUNT_W-1:0]                  feed_rows;
  logic                                                      ring_read;
  logic                  [COARSE_COL_W-1:0]                  ring_read_col;
  logic                  [  ENTRY_ROWS-1:0][RING_SLOT_W-1:0] ring_read_slot;
  logic                                                      entry_valid;
  tcn_ltm_recon_entry_t                                      entry;

  tcn_ltm_recon_ingest u_ingest (
      .clk_i           (clk_gated),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .start_i         (start_q),
      .run_i           (run),
      .base_mode_i     (base_mode_q),
      .coarse_width_i  (coarse_width_q),
      .coarse_height_i (coarse_height_q),
      .base_i          (curves_i.base),
      .coarse_valid_i  (coarse_skid_valid),
      .coarse_ready_o  (coarse_skid_pop),
      .coarse_beat_i   (coarse_skid_beat),
      .coarse_e_valid_i(coarse_e_skid_valid),
      .coarse_e_ready_o(coarse_e_skid_pop),
      .coarse_e_beat_i (coarse_e_skid_beat),
      .feed_rows_i     (feed_rows),
      .ring_write_o    (ring_write),
      .ring_slot_o     (ring_write_slot),
      .ring_col_o      (ring_write_col),
      .ring_data_o     (ring_write_data),
      .rows_written_o  (rows_written)
  );

  tcn_ltm_recon_ring u_ring (
      .clk_i        (clk_gated),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .write_i      (ring_write),
      .write_slot_i (ring_write_slot),
      .write_col_i  (ring_write_col),
      .write_data_i (ring_write_data),
      .read_i       (ring_read),
      .read_col_i   (ring_read_col),
      .read_slot_i  (ring_read_slot),
      .entry_valid_o(entry_valid),
      .entry_o      (entry)
  );

  // fine samples with their taps
  logic                  credit;
  logic                  sample_valid;
  tcn_ltm_recon_sample_t sample;

  tcn_ltm_recon_feed u_feed (
      .clk_i          (clk_gated),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (start_q),
      .run_i          (run),
      .fine_width_i   (fine_width_q),
      .fine_height_i  (fine_height_q),
      .coarse_width_i (coarse_width_q),
      .coarse_height_i(coarse_height_q),
      .rows_written_i (rows_written),
      .feed_rows_o    (feed_rows),
      .read_o         (ring_read),
      .read_col_o     (ring_read_col),
      .read_slot_o    (ring_read_slot),
      .entry_valid_i  (entry_valid),
      .entry_i        (entry),
      .fine_valid_i   (fine_skid_valid),
      .fine_ready_o   (fine_skid_pop),
      .fine_beat_i    (fine_skid_beat),
      .credit_i       (credit),
      .out_valid_o    (sample_valid),
      .out_sample_o   (sample)
  );

  // edge-aware upsample of E(k+1) beside the detail correction
  logic                                    up_valid;
  logic signed         [ E_W-1:0]          up_value;
  logic signed         [TAPS-1:0][E_W-1:0] tap_e;
  logic                                    corr_valid;
  tcn_ltm_recon_corr_t                     corr;
  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    corr_space;
  logic                                    corr_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  tcn_ltm_recon_corr_t                     corr_head;

  assign tap_e = sample.tap_e;

  tcn_ltm_upsample u_upsample (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (sample_valid),
      .fine_g_i   (sample.side.fine_g),
      .tap_valid_i(sample.tap_valid),
      .tap_g_i    (sample.tap_g),
      .tap_e_i    (tap_e),
      .range_i    (curves_i.range),
      .out_valid_o(up_valid),
      .value_o    (up_value)
  );

  tcn_ltm_recon_detail u_detail (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .curve_i     (curves_i.detail[CurveIndexW'(level_q-1'b1)]),
      .in_valid_i  (sample_valid),
      .in_side_i   (sample.side),
      .in_plain_g_i(sample.plain_g),
      .out_valid_o (corr_valid),
      .out_corr_o  (corr)
  );

  // the correction is ready before the upsample, so it waits here
  tcn_fifo #(
      .T    (tcn_ltm_recon_corr_t),
      .DEPTH(CorrDepth)
  ) u_corr (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (corr_valid),
      .in_ready_o (corr_space),
      .in_data_i  (corr),
      .out_valid_o(corr_head_valid),
      .out_ready_i(up_valid),
      .out_data_o (corr_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // plane rows to the write master
  tcn_ltm_recon_write u_write (
      .clk_i           (clk_gated),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .start_i         (start_q),
      .run_i           (run),
      .level_one_i     (level_q == LEVEL_W'(1)),
      .fine_width_i    (fine_width_q),
      .fine_height_i   (fine_height_q),
      .base_i          (out_base_q),
      .stride_i        (out_stride_q),
      .enter_i         (sample_valid),
      .credit_o        (credit),
      .in_valid_i      (up_valid),
      .in_value_i      (up_value),
      .in_corr_i       (corr_head),
      .wr_beat_valid_o (wr_beat_valid_o),
      .wr_beat_ready_i (wr_beat_ready_i),
      .wr_beat_o       (wr_beat_o),
      .wr_burst_valid_o(wr_burst_valid_o),
      .wr_burst_ready_i(wr_burst_ready_i),
      .wr_burst_o      (wr_burst_o),
      .done_o          (finish)
  );

endmodule
