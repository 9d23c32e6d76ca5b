module tcn_merge
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          jc_mg_start_i,
    // verilator lint_off UNUSEDSIGNAL
    // the merge keeps only its own descriptor fields
    input  tcn_job_t      jc_mg_job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          jc_all_flush_i,
    output logic          mg_jc_idle_o,
    input  logic          tf_mg_tile_valid_i,
    output logic          mg_tf_tile_ready_o,
    input  tcn_tile_t     tf_mg_tile_i,
    input  logic          tf_mg_win_valid_i,
    output logic          mg_tf_win_ready_o,
    input  tcn_win_beat_t tf_mg_win_i,
    output logic          mg_dn_rect_valid_o,
    input  logic          dn_mg_rect_ready_i,
    output tcn_rect_t     mg_dn_rect_o,
    output logic          mg_dn_px_valid_o,
    input  logic          dn_mg_px_ready_i,
    output tcn_px_beat_t  mg_dn_px_o,
    output logic          mg_ow_stats_valid_o,
    input  logic          ow_mg_stats_ready_i,
    output tcn_stats_t    mg_ow_stats_o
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

  logic flush;

  assign flush = jc_all_flush_i;

  // job settings
  tcn_desc_t desc_q;
  logic configure_q;
  logic [FRAME_W-1:0] best_frame_q;
  logic burst;

  always_ff @(posedge clk_gated) begin
    if (jc_mg_start_i) begin
      desc_q <= jc_mg_job_i.desc;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      configure_q <= 1'b0;
    end else begin
      configure_q <= jc_mg_start_i;
    end
  end

  // fallback frame has the largest gain, ties go to the reference, then the lower index.
  // one frame is compared per cycle after the start, which ends long before the first pass.
  logic [FRAME_W-1:0] scan_frame_q;
  logic scan_active_q;
  logic scan_better;

  assign scan_better = ({1'b0, scan_frame_q} < desc_q.frames) &&
                       (desc_q.frame[scan_frame_q].gain > desc_q.frame[best_frame_q].gain);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_active_q <= 1'b0;
      scan_frame_q  <= '0;
    end else if (flush) begin
      scan_active_q <= 1'b0;
      scan_frame_q  <= '0;
    end else if (configure_q) begin
      scan_active_q <= 1'b1;
      scan_frame_q  <= '0;
    end else if (scan_active_q) begin
      scan_frame_q <= scan_frame_q + 1'b1;
      if (scan_frame_q == FRAME_W'(MAX_FRAMES - 1)) begin
        scan_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (configure_q) begin
      best_frame_q <= desc_q.ref_index;
    end else if (scan_active_q && scan_better) begin
      best_frame_q <= scan_frame_q;
    end
  end

  assign burst = (desc_q.mode == MODE_BURST);

  // tile headers, taken by the window fetch and then handed to the pass
  logic tile_valid;
  logic tile_take;
  tcn_tile_t tile;
  logic [1:0] tile_count;
  logic handoff_ready;
  logic handoff_valid;
  logic handoff_take;
  tcn_tile_t handoff_tile;
  logic [1:0] handoff_count;

  tcn_fifo #(
      .T    (tcn_tile_t),
      .DEPTH(2)
  ) u_tile_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (tf_mg_tile_valid_i),
      .in_ready_o (mg_tf_tile_ready_o),
      .in_data_i  (tf_mg_tile_i),
      .out_valid_o(tile_valid),
      .out_ready_i(tile_take),
      .out_data_o (tile),
      .count_o    (tile_count)
  );

  tcn_fifo #(
      .T    (tcn_tile_t),
      .DEPTH(2)
  ) u_handoff_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (tile_take),
      .in_ready_o (handoff_ready),
      .in_data_i  (tile),
      .out_valid_o(handoff_valid),
      .out_ready_i(handoff_take),
      .out_data_o (handoff_tile),
      .count_o    (handoff_count)
  );

  // window buffers
  logic [SLOTS-1:0] ref_full;
  logic [SLOTS-1:0] alt_full;
  logic loading;
  logic fetch_idle;
  logic window_tile_ready;
  logic [WINDOW_COUNT_W-1:0] window_count;
  logic window_fill;
  logic read;
  logic [PAIR_OFFSET_W-1:0] read_offset;
  logic read_row_end;
  tcn_tap_window_t ref_taps;
  tcn_tap_window_t alt_taps;

  tcn_merge_window u_window (
      .clk_i          (clk_gated),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .frames_i       (desc_q.frames),
      .win_valid_i    (tf_mg_win_valid_i),
      .win_ready_o    (mg_tf_win_ready_o),
      .win_i          (tf_mg_win_i),
      .ref_full_o     (ref_full),
      .alt_full_o     (alt_full),
      .loading_o      (loading),
      .tile_valid_i   (tile_valid),
      .tile_width_i   (tile.width),
      .tile_height_i  (tile.height),
      .handoff_ready_i(handoff_ready),
      .tile_ready_o   (window_tile_ready),
      .fetch_idle_o   (fetch_idle),
      .count_o        (window_count),
      .fill_o         (window_fill),
      .read_i         (read),
      .read_offset_i  (read_offset),
      .read_row_end_i (read_row_end),
      .ref_taps_o     (ref_taps),
      .alt_taps_o     (alt_taps)
  );

  // the window forms the same take from its own ready and these FIFO flags
  assign tile_take = tile_valid && handoff_ready && window_tile_ready;

  // pass sequencing
  logic tile_done;
  logic tile_done_half;
  logic [HALVES-1:0] drain_pending;
  logic drain_reading;
  logic drain_half;
  logic [ACC_ADDR_W-1:0] drain_next_addr;
  tcn_tile_t [HALVES-1:0] half_tile;
  tcn_merge_item_t issue_item;
  logic pass_idle;

  tcn_merge_pass u_pass (
      .clk_i            (clk_gated),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .frames_i         (desc_q.frames),
      .ref_index_i      (desc_q.ref_index),
      .best_frame_i     (best_frame_q),
      .tile_valid_i     (handoff_valid),
      .tile_ready_o     (handoff_take),
      .tile_i           (handoff_tile),
      .window_count_i   (window_count),
      .window_fill_i    (window_fill),
      .read_o           (read),
      .read_offset_o    (read_offset),
      .read_row_end_o   (read_row_end),
      .tile_done_i      (tile_done),
      .tile_done_half_i (tile_done_half),
      .drain_pending_i  (drain_pending),
      .drain_reading_i  (drain_reading),
      .drain_half_i     (drain_half),
      .drain_next_addr_i(drain_next_addr),
      .half_tile_o      (half_tile),
      .item_o           (issue_item),
      .idle_o           (pass_idle)
  );

  // item fields beside the window read and the weight pipeline
  tcn_merge_item_t item_q[1:ISSUE_LATENCY];
  logic [ISSUE_LATENCY:1] item_valid_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= '0;
    end else if (flush) begin
      item_valid_q <= '0;
    end else begin
      item_valid_q <= {item_valid_q[ISSUE_LATENCY-1:1], issue_item.valid};
    end
  end

  always_ff @(posedge clk_gated) begin
    if (issue_item.valid) begin
      item_q[1] <= issue_item;
    end
  end

  for (genvar s = 2; s <= ISSUE_LATENCY; s++) begin : gen_item_delay
    always_ff @(posedge clk_gated) begin
      if (item_valid_q[s-1]) begin
        item_q[s] <= item_q[s-1];
      end
    end
  end

  // weights, one lane per pixel of the pair
  // verilator lint_off UNUSEDSIGNAL
  // lane valids are compared with the item valid by the checker
  logic [LANES-1:0] lane_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic [LANES-1:0][WEIGHT_W-1:0] alt_weight;
  logic [LANES-1:0] ref_clipped;
  tcn_contrib_t [LANES-1:0] contrib;

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    tcn_taps_t lane_ref_taps;
    tcn_taps_t lane_alt_taps;

    always_comb begin
      for (int j = 0; j < TAP_ROWS; j++) begin
        for (int k = 0; k < TAP_PAIRS; k++) begin
          lane_ref_taps[j*TAP_PAIRS+k] = ref_taps[j][k][l*PIX_W+:PIX_W];
          lane_alt_taps[j*TAP_PAIRS+k] = alt_taps[j][k][l*PIX_W+:PIX_W];
        end
      end
    end

    tcn_merge_weight u_weight (
        .clk_i        (clk_gated),
        .rst_ni       (rst_ni),
        .flush_i      (flush),
        .desc_i       (desc_q),
        .burst_i      (burst),
        .valid_i      (item_valid_q[WINDOW_LATENCY]),
        .frame_i      (item_q[WINDOW_LATENCY].frame),
        .channel_i    ({item_q[WINDOW_LATENCY].row_odd, l[0]}),
        .first_pass_i (item_q[WINDOW_LATENCY].first_pass),
        .ref_best_i   (item_q[WINDOW_LATENCY].ref_best),
        .alt_best_i   (item_q[WINDOW_LATENCY].alt_best),
        .ref_taps_i   (lane_ref_taps),
        .alt_taps_i   (lane_alt_taps),
        .valid_o      (lane_valid[l]),
        .alt_weight_o (alt_weight[l]),
        .ref_clipped_o(ref_clipped[l]),
        .contrib_o    (contrib[l])
    );
  end

  // accumulation
  logic accum_busy;
  logic drain_read;
  logic [ACC_ADDR_W-1:0] drain_read_addr;
  tcn_acc_word_t drain_data;
  // verilator lint_off UNUSEDSIGNAL
  // the item arrives whole, a few of its fields serve the weights only
  tcn_merge_item_t done_item;
  // verilator lint_on UNUSEDSIGNAL
  logic done_valid;

  assign done_item  = item_q[ISSUE_LATENCY];
  assign done_valid = item_valid_q[ISSUE_LATENCY];

  tcn_merge_accum u_accum (
      .clk_i           (clk_gated),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .valid_i         (done_valid),
      .half_i          (done_item.half),
      .addr_i          (done_item.addr),
      .first_pass_i    (done_item.first_pass),
      .tile_last_i     (done_item.tile_last_item),
      .contrib_i       (contrib),
      .tile_done_o     (tile_done),
      .tile_done_half_o(tile_done_half),
      .busy_o          (accum_busy),
      .drain_read_i    (drain_read),
      .drain_half_i    (drain_half),
      .drain_addr_i    (drain_read_addr),
      .drain_data_o    (drain_data)
  );

  // tile statistics
  logic stats_free;
  logic stats_capture;
  tcn_tile_t drain_tile;

  tcn_merge_stats u_stats (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .frames_i      (desc_q.frames),
      .ref_index_i   (desc_q.ref_index),
      .valid_i       (done_valid),
      .half_i        (done_item.half),
      .pass_i        (done_item.pass),
      .first_pass_i  (done_item.first_pass),
      .first_item_i  (done_item.first_item),
      .alt_weight_i  (alt_weight),
      .ref_clipped_i (ref_clipped),
      .free_o        (stats_free),
      .capture_i     (stats_capture),
      .capture_half_i(drain_half),
      .capture_tile_i(drain_tile),
      .stats_valid_o (mg_ow_stats_valid_o),
      .stats_ready_i (ow_mg_stats_ready_i),
      .stats_o       (mg_ow_stats_o)
  );

  // normalization and output
  logic drain_idle;

  tcn_merge_drain u_drain (
      .clk_i           (clk_gated),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .stats_en_i      (desc_q.en.stats),
      .tile_done_i     (tile_done),
      .tile_done_half_i(tile_done_half),
      .half_tile_i     (half_tile),
      .pending_o       (drain_pending),
      .reading_o       (drain_reading),
      .half_o          (drain_half),
      .next_addr_o     (drain_next_addr),
      .read_o          (drain_read),
      .read_addr_o     (drain_read_addr),
      .read_data_i     (drain_data),
      .stats_free_i    (stats_free),
      .stats_capture_o (stats_capture),
      .tile_o          (drain_tile),
      .rect_valid_o    (mg_dn_rect_valid_o),
      .rect_ready_i    (dn_mg_rect_ready_i),
      .rect_o          (mg_dn_rect_o),
      .px_valid_o      (mg_dn_px_valid_o),
      .px_ready_i      (dn_mg_px_ready_i),
      .px_o            (mg_dn_px_o),
      .idle_o          (drain_idle)
  );

  // idle, registered because its terms come from the other layout parts. A flush empties every
  // stage, so the unit is idle in the cycle after it.
  logic idle;
  logic idle_q;

  assign idle = (tile_count == '0) && (handoff_count == '0) && !loading && (ref_full == '0) &&
                (alt_full == '0) && fetch_idle && pass_idle && (item_valid_q == '0) &&
                !accum_busy && drain_idle && stats_free;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else if (flush) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= idle;
    end
  end

  assign mg_jc_idle_o = idle_q;

  // work in the unit, or a transfer that can arrive on its ports
  assign unit_busy = jc_mg_start_i || flush || configure_q || scan_active_q ||
                     tf_mg_tile_valid_i || tf_mg_win_valid_i || mg_dn_rect_valid_o ||
                     mg_dn_px_valid_o || mg_ow_stats_valid_o || !mg_jc_idle_o;

endmodule
