module tcn_denoise
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job control
    input  logic     jc_mg_start_i,
    // only the frame size, the denoiser fields and the reference noise model are used
    // verilator lint_off UNUSEDSIGNAL
    input  tcn_job_t jc_mg_job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     jc_all_flush_i,
    output logic     dn_jc_idle_o,

    // merged tiles
    input  logic         mg_dn_rect_valid_i,
    output logic         dn_mg_rect_ready_o,
    input  tcn_rect_t    mg_dn_rect_i,
    input  logic         mg_dn_px_valid_i,
    output logic         dn_mg_px_ready_o,
    input  tcn_px_beat_t mg_dn_px_i,

    // output rectangles
    output logic         dn_ow_rect_valid_o,
    input  logic         ow_dn_rect_ready_i,
    output tcn_rect_t    dn_ow_rect_o,
    output logic         dn_ow_px_valid_o,
    input  logic         ow_dn_px_ready_i,
    output tcn_px_beat_t dn_ow_px_o
);

  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned RectDepth = 2;

  // enable and clock gate
  logic enable_q;
  logic job_start;
  logic clear;
  logic busy;
  logic gate_enable;
  logic clk_gated;

  logic idle_q;

  // the submodules are layout parts of their own, so they take the three job control inputs
  // and form the same clear themselves
  assign job_start = jc_mg_start_i && jc_mg_job_i.desc.en.denoise;
  assign clear = jc_all_flush_i || job_start;
  assign gate_enable = job_start || jc_all_flush_i || !idle_q
                    || (enable_q && (jc_mg_start_i || busy || mg_dn_rect_valid_i
                                     || mg_dn_px_valid_i));

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else if (jc_all_flush_i) begin
      enable_q <= 1'b0;
    end else if (jc_mg_start_i) begin
      enable_q <= jc_mg_job_i.desc.en.denoise;
    end
  end

  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  // job settings
  logic [  WIDTH_W-1:0]              frame_width_q;
  logic [ HEIGHT_W-1:0]              frame_height_q;
  logic [          7:0]              h_q;
  logic [STRENGTHS-1:0][        7:0] strength_q;
  logic [ CHANNELS-1:0][NOISE_W-1:0] noise_a_q;
  logic [ CHANNELS-1:0][NOISE_W-1:0] noise_b_q;

  always_ff @(posedge clk_gated) begin
    if (job_start) begin
      frame_width_q  <= jc_mg_job_i.desc.width;
      frame_height_q <= jc_mg_job_i.desc.height;
      h_q            <= jc_mg_job_i.desc.denoise_h;
      strength_q     <= jc_mg_job_i.desc.denoise_strength;
      noise_a_q      <= jc_mg_job_i.desc.frame[jc_mg_job_i.desc.ref_index].noise_a;
      noise_b_q      <= jc_mg_job_i.desc.frame[jc_mg_job_i.desc.ref_index].noise_b;
    end
  end

  // slot sequencer
  logic                                   tile_ready;
  logic                                   rect_space;
  logic                                   rect_push;
  tcn_rect_t                              rect;
  logic                                   px_ready;
  logic                                   credit;
  logic                                   issue;
  tcn_dn_slot_t                           slot;
  logic                                   line_read;
  logic                                   threshold_read;
  logic                                   row_read;
  logic                                   column_read;
  logic         [COLUMN_CARRY_ADDR_W-1:0] column_read_address;
  logic                                   sequencer_busy;

  // merge pixels, buffered so that the merge sees a registered ready
  logic                                   in_valid;
  logic                                   in_ready;
  tcn_px_beat_t                           in_px;

  tcn_fifo #(
      .T    (tcn_px_beat_t),
      .DEPTH(2)
  ) u_in_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (enable_q && mg_dn_px_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (mg_dn_px_i),
      .out_valid_o(in_valid),
      .out_ready_i(px_ready),
      .out_data_o (in_px),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  tcn_dn_seq u_seq (
      .clk_i                (clk_gated),
      .rst_ni               (rst_ni),
      .clear_i              (clear),
      .frame_width_i        (frame_width_q),
      .frame_height_i       (frame_height_q),
      .tile_valid_i         (enable_q && mg_dn_rect_valid_i),
      .tile_ready_o         (tile_ready),
      .tile_i               (mg_dn_rect_i),
      .rect_space_i         (rect_space),
      .rect_push_o          (rect_push),
      .rect_o               (rect),
      .px_valid_i           (in_valid),
      .px_ready_o           (px_ready),
      .credit_i             (credit),
      .issue_o              (issue),
      .slot_o               (slot),
      .line_read_o          (line_read),
      .threshold_read_o     (threshold_read),
      .row_read_o           (row_read),
      .column_read_o        (column_read),
      .column_read_address_o(column_read_address),
      .busy_o               (sequencer_busy)
  );

  // line buffers, thresholds and carries
  tcn_dn_pair_t       [  TAPS-2:0] line_data;
  tcn_dn_thresholds_t              threshold_data;
  tcn_dn_pair_t                    row_carry_data;
  tcn_dn_pair_t                    column_carry_data;
  logic                            column_valid;
  tcn_dn_slot_t                    column_slot;
  tcn_dn_pair_t                    column_input;
  logic                            column_center;
  logic                            threshold_write;
  logic               [       1:0] threshold_row;
  logic               [PAIR_W-1:0] threshold_pair;
  tcn_dn_thresholds_t              thresholds;
  logic                            store_busy;

  tcn_dn_store u_store (
      .clk_i                (clk_gated),
      .rst_ni               (rst_ni),
      .flush_i              (jc_all_flush_i),
      .job_start_i          (jc_mg_start_i),
      .job_denoise_i        (jc_mg_job_i.desc.en.denoise),
      .line_read_i          (line_read),
      .threshold_read_i     (threshold_read),
      .row_read_i           (row_read),
      .column_read_i        (column_read),
      .read_row_i           (slot.row[$clog2(LINES)-1:0]),
      .read_pair_i          (slot.pair),
      .row_read_address_i   (slot.row_address),
      .column_read_address_i(column_read_address),
      .write_valid_i        (column_valid),
      .write_slot_i         (column_slot),
      .write_data_i         (column_input),
      .threshold_write_i    (threshold_write),
      .threshold_row_i      (threshold_row),
      .threshold_pair_i     (threshold_pair),
      .threshold_data_i     (thresholds),
      .line_data_o          (line_data),
      .threshold_data_o     (threshold_data),
      .row_carry_data_o     (row_carry_data),
      .column_carry_data_o  (column_carry_data),
      .busy_o               (store_busy)
  );

  // register window and neighbor tests
  logic                                                        taps_valid;
  logic           [LANES-1:0][       NEIGHBORS-1:0][OUT_W-1:0] taps;
  logic           [LANES-1:0][       NEIGHBORS-1:0]            included;
  tcn_dn_values_t                                              center;
  logic           [LANES-1:0][STRENGTH_INDEX_W-1:0]            strength_index;
  logic                                                        taps_last;
  logic                                                        window_busy;

  tcn_dn_window u_window (
      .clk_i              (clk_gated),
      .rst_ni             (rst_ni),
      .flush_i            (jc_all_flush_i),
      .job_start_i        (jc_mg_start_i),
      .job_denoise_i      (jc_mg_job_i.desc.en.denoise),
      .issue_i            (issue),
      .slot_i             (slot),
      .px_i               (in_px),
      .line_data_i        (line_data),
      .threshold_data_i   (threshold_data),
      .row_carry_data_i   (row_carry_data),
      .column_carry_data_i(column_carry_data),
      .column_valid_o     (column_valid),
      .column_slot_o      (column_slot),
      .column_input_o     (column_input),
      .column_center_o    (column_center),
      .taps_valid_o       (taps_valid),
      .taps_o             (taps),
      .included_o         (included),
      .center_o           (center),
      .strength_index_o   (strength_index),
      .last_o             (taps_last),
      .busy_o             (window_busy)
  );

  // thresholds of the pixels that will be centers
  tcn_dn_values_t column_values;
  logic           threshold_busy;

  for (genvar l = 0; l < LANES; l++) begin : g_column_values
    assign column_values[l] = column_input[l].value;
  end

  tcn_dn_threshold u_threshold (
      .clk_i        (clk_gated),
      .rst_ni       (rst_ni),
      .flush_i      (jc_all_flush_i),
      .job_start_i  (jc_mg_start_i),
      .job_denoise_i(jc_mg_job_i.desc.en.denoise),
      .h_i          (h_q),
      .noise_a_i    (noise_a_q),
      .noise_b_i    (noise_b_q),
      .valid_i      (column_center),
      .row_i        (column_slot.row[1:0]),
      .pair_i       (column_slot.pair),
      .values_i     (column_values),
      .valid_o      (threshold_write),
      .row_o        (threshold_row),
      .pair_o       (threshold_pair),
      .thresholds_o (thresholds),
      .busy_o       (threshold_busy)
  );

  // filter lanes
  logic           [LANES-1:0] lane_valid;
  tcn_dn_values_t             lane_value;
  logic           [LANES-1:0] lane_last;
  logic           [LANES-1:0] lane_busy;

  for (genvar l = 0; l < LANES; l++) begin : g_lanes
    tcn_dn_filter u_filter (
        .clk_i           (clk_gated),
        .rst_ni          (rst_ni),
        .flush_i         (jc_all_flush_i),
        .job_start_i     (jc_mg_start_i),
        .job_denoise_i   (jc_mg_job_i.desc.en.denoise),
        .strength_i      (strength_q),
        .valid_i         (taps_valid),
        .taps_i          (taps[l]),
        .included_i      (included[l]),
        .center_i        (center[l]),
        .strength_index_i(strength_index[l]),
        .last_i          (taps_last),
        .valid_o         (lane_valid[l]),
        .value_o         (lane_value[l]),
        .last_o          (lane_last[l]),
        .busy_o          (lane_busy[l])
    );
  end

  // output buffering, with emitting slots issued only against free space
  logic         [OutCountW-1:0] in_flight_q;
  logic         [OutCountW-1:0] out_count;
  logic                         out_push;
  logic                         out_valid;
  logic                         out_ready;
  tcn_dn_beat_t                 out_beat;
  tcn_dn_beat_t                 out_head;
  logic                         emit_issue;
  logic                         rect_valid;
  logic                         rect_ready;
  tcn_rect_t                    rect_head;

  assign emit_issue    = issue && slot.emit;
  assign credit        = ({1'b0, out_count} + {1'b0, in_flight_q}) < (OutCountW + 1)'(OutDepth);
  assign out_push      = &lane_valid;
  assign out_beat.px   = lane_value;
  assign out_beat.last = &lane_last;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (clear) begin
      in_flight_q <= '0;
    end else if (emit_issue != out_push) begin
      in_flight_q <= emit_issue ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  tcn_fifo #(
      .T    (tcn_dn_beat_t),
      .DEPTH(OutDepth)
  ) u_px_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (out_push),
      // verilator lint_off PINCONNECTEMPTY
      .in_ready_o (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data_i  (out_beat),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  tcn_fifo #(
      .T    (tcn_rect_t),
      .DEPTH(RectDepth)
  ) u_rect_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (rect_push),
      .in_ready_o (rect_space),
      .in_data_i  (rect),
      .out_valid_o(rect_valid),
      .out_ready_i(rect_ready),
      .out_data_o (rect_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // bypass without the denoiser, on the ungated clock. Its registers load only with a transfer,
  // so a bypassed job leaves the gated logic alone.
  logic         bypass_rect_valid;
  logic         bypass_rect_ready;
  tcn_rect_t    bypass_rect;
  logic         bypass_px_valid;
  logic         bypass_px_ready;
  tcn_px_beat_t bypass_px;

  tcn_fifo #(
      .T    (tcn_rect_t),
      .DEPTH(2)
  ) u_bypass_rect_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_flush_i),
      .in_valid_i (!enable_q && mg_dn_rect_valid_i),
      .in_ready_o (bypass_rect_ready),
      .in_data_i  (mg_dn_rect_i),
      .out_valid_o(bypass_rect_valid),
      .out_ready_i(!enable_q && ow_dn_rect_ready_i),
      .out_data_o (bypass_rect),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  tcn_fifo #(
      .T    (tcn_px_beat_t),
      .DEPTH(2)
  ) u_bypass_px_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_flush_i),
      .in_valid_i (!enable_q && mg_dn_px_valid_i),
      .in_ready_o (bypass_px_ready),
      .in_data_i  (mg_dn_px_i),
      .out_valid_o(bypass_px_valid),
      .out_ready_i(!enable_q && ow_dn_px_ready_i),
      .out_data_o (bypass_px),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // output select
  tcn_px_beat_t out_px;

  always_comb begin
    out_px      = '0;
    out_px.px   = out_head.px;
    out_px.last = out_head.last;
  end

  assign dn_mg_rect_ready_o = enable_q ? tile_ready : bypass_rect_ready;
  assign dn_mg_px_ready_o = enable_q ? in_ready : bypass_px_ready;
  assign dn_ow_rect_valid_o = enable_q ? rect_valid : bypass_rect_valid;
  assign dn_ow_rect_o = enable_q ? rect_head : bypass_rect;
  assign rect_ready = enable_q && ow_dn_rect_ready_i;
  assign dn_ow_px_valid_o = enable_q ? out_valid : bypass_px_valid;
  assign dn_ow_px_o = enable_q ? out_px : bypass_px;
  assign out_ready = enable_q && ow_dn_px_ready_i;

  // idle, registered because its terms come from the other layout parts. A clear empties
  // every stage, so the unit is idle in the cycle after it.
  assign busy = sequencer_busy || store_busy || window_busy || threshold_busy || (|lane_busy)
             || (in_flight_q != '0) || out_valid || rect_valid || in_valid;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else if (clear) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !busy;
    end
  end

  assign dn_jc_idle_o = idle_q && !bypass_rect_valid && !bypass_px_valid;

endmodule
