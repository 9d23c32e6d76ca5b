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

  localparam int unsigned OutDepth = 32;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned RectDepth = 2;
  localparam int unsigned CarryFirstRow = TILE - TOP_ROWS;
  localparam int unsigned CarryFirstPair = TILE_PAIRS - LEFT_PAIRS;

  // enable and clock gate
  logic enable_q;
  logic job_start;
  logic gate_enable;
  logic clk_gated;

  assign job_start   = jc_mg_start_i && jc_mg_job_i.desc.en.denoise;
  assign gate_enable = enable_q || job_start || jc_all_flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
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
  logic [          7:0]              threshold_q;
  logic [STRENGTHS-1:0][        7:0] strength_q;
  logic [ CHANNELS-1:0][NOISE_W-1:0] noise_a_q;
  logic [ CHANNELS-1:0][NOISE_W-1:0] noise_b_q;

  always_ff @(posedge clk_gated) begin
    if (job_start) begin
      frame_width_q  <= jc_mg_job_i.desc.width;
      frame_height_q <= jc_mg_job_i.desc.height;
      threshold_q    <= jc_mg_job_i.desc.denoise_h;
      strength_q     <= jc_mg_job_i.desc.denoise_strength;
      noise_a_q      <= jc_mg_job_i.desc.frame[jc_mg_job_i.desc.ref_index].noise_a;
      noise_b_q      <= jc_mg_job_i.desc.frame[jc_mg_job_i.desc.ref_index].noise_b;
    end
  end

  // buffer occupancy
  logic       fill_active_q;
  logic       body_pending_q;
  logic [1:0] filled_q;
  logic       scan_active;
  logic       header_ready;
  logic       header_take;
  logic       fill_done;
  logic       scan_start;
  logic       scan_done;
  logic       carry_busy;
  logic       rect_fifo_ready;

  assign header_ready = enable_q && !fill_active_q && ((filled_q + 2'(scan_active)) < 2'd2);
  assign header_take  = header_ready && mg_dn_rect_valid_i;
  assign fill_done    = fill_active_q && !body_pending_q && !carry_busy;
  assign scan_start   = (filled_q != '0) && !scan_active && rect_fifo_ready;

  // buffer indices, two for the tile body and three for the left columns
  logic       fill_buffer_q;
  logic [1:0] fill_carry_q;
  logic [1:0] next_carry;
  logic       scan_buffer_q;
  logic [1:0] scan_carry_q;

  function automatic logic [1:0] carry_next(logic [1:0] index);
    return (index == 2'd2) ? 2'd0 : index + 1'b1;
  endfunction

  assign next_carry = carry_next(fill_carry_q);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      filled_q      <= '0;
      fill_buffer_q <= 1'b0;
      fill_carry_q  <= '0;
      scan_buffer_q <= 1'b0;
      scan_carry_q  <= '0;
    end else if (jc_all_flush_i || job_start) begin
      fill_active_q <= 1'b0;
      filled_q      <= '0;
      fill_buffer_q <= 1'b0;
      fill_carry_q  <= '0;
      scan_buffer_q <= 1'b0;
      scan_carry_q  <= '0;
    end else begin
      if (header_take) begin
        fill_active_q <= 1'b1;
      end else if (fill_done) begin
        fill_active_q <= 1'b0;
      end
      if (fill_done != scan_start) begin
        filled_q <= fill_done ? filled_q + 1'b1 : filled_q - 1'b1;
      end
      if (fill_done) begin
        fill_buffer_q <= !fill_buffer_q;
        fill_carry_q  <= next_carry;
      end
      if (scan_done) begin
        scan_buffer_q <= !scan_buffer_q;
        scan_carry_q  <= carry_next(scan_carry_q);
      end
    end
  end

  // tile body intake
  logic                           px_take;
  logic         [TILE_PAIR_W-1:0] pair_q;
  logic         [TILE_LINE_W-1:0] row_q;
  logic         [TILE_PAIR_W-1:0] pair_last_q;
  logic         [TILE_LINE_W-1:0] row_last_q;
  logic         [ TILE_COL_W-1:0] column_q;
  logic                           body_end;
  logic                           carry_rows;
  tcn_dn_pair_t                   px_pair;

  // rows that refill the row carry wait for its replay to pass them
  assign carry_rows = (row_q >= TILE_LINE_W'(CarryFirstRow));
  assign dn_mg_px_ready_o = enable_q ? (body_pending_q && !(carry_rows && carry_busy))
                                     : ow_dn_px_ready_i;
  assign px_take = enable_q && body_pending_q && !(carry_rows && carry_busy) && mg_dn_px_valid_i;
  assign body_end = (pair_q == pair_last_q) && (row_q == row_last_q);

  for (genvar l = 0; l < LANES; l++) begin : g_px_lanes
    assign px_pair[l].value = mg_dn_px_i.px[l];
    assign px_pair[l].wsum  = mg_dn_px_i.wsum[l];
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      body_pending_q <= 1'b0;
    end else if (jc_all_flush_i) begin
      body_pending_q <= 1'b0;
    end else if (header_take) begin
      body_pending_q <= 1'b1;
    end else if (px_take && body_end) begin
      body_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (header_take) begin
      pair_q      <= '0;
      row_q       <= '0;
      pair_last_q <= TILE_PAIR_W'((mg_dn_rect_i.width >> 1) - 1'b1);
      row_last_q  <= TILE_LINE_W'(mg_dn_rect_i.height - 1'b1);
      column_q    <= TILE_COL_W'(mg_dn_rect_i.x >> $clog2(TILE));
    end else if (px_take) begin
      if (pair_q == pair_last_q) begin
        pair_q <= '0;
        row_q  <= row_q + 1'b1;
      end else begin
        pair_q <= pair_q + 1'b1;
      end
    end
  end

  // row carry
  logic                            carry_valid;
  logic         [CARRY_SLOT_W-1:0] carry_slot;
  logic         [ TILE_PAIR_W-1:0] carry_pair;
  tcn_dn_pair_t                    carry_data;

  tcn_dn_carry u_carry (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (jc_all_flush_i),
      .write_i       (px_take && carry_rows),
      .write_slot_i  (CARRY_SLOT_W'(row_q - TILE_LINE_W'(CarryFirstRow))),
      .write_pair_i  ({column_q, pair_q}),
      .write_data_i  (px_pair),
      .start_i       (header_take && (mg_dn_rect_i.y != '0)),
      .start_column_i(TILE_COL_W'(mg_dn_rect_i.x >> $clog2(TILE))),
      .start_pairs_i ((TILE_PAIR_W + 1)'(mg_dn_rect_i.width >> 1)),
      .busy_o        (carry_busy),
      .out_valid_o   (carry_valid),
      .out_slot_o    (carry_slot),
      .out_pair_o    (carry_pair),
      .out_data_o    (carry_data)
  );

  // rectangle scan
  tcn_rect_t    scan_rect;
  logic         issue;
  tcn_dn_read_t read_request;

  tcn_dn_rect u_rect (
      .clk_i           (clk_gated),
      .rst_ni          (rst_ni),
      .flush_i         (jc_all_flush_i),
      .frame_width_i   (frame_width_q),
      .frame_height_i  (frame_height_q),
      .capture_i       (header_take),
      .capture_buffer_i(fill_buffer_q),
      .tile_i          (mg_dn_rect_i),
      .start_i         (scan_start),
      .buffer_i        (scan_buffer_q),
      .carry_buffer_i  (scan_carry_q),
      .rect_o          (scan_rect),
      .issue_i         (issue),
      .active_o        (scan_active),
      .done_o          (scan_done),
      .read_o          (read_request)
  );

  // window assembly
  logic                                    taps_valid;
  logic [LANES-1:0][ OUT_W-1:0]            centre;
  logic [LANES-1:0][WSUM_W-1:0]            wsum;
  logic [LANES-1:0][       7:0][OUT_W-1:0] neighbour;
  logic                                    odd_row;
  logic                                    last;

  tcn_dn_window u_window (
      .clk_i          (clk_gated),
      .rst_ni         (rst_ni),
      .flush_i        (jc_all_flush_i),
      .body_write_i   (px_take),
      .body_buffer_i  (fill_buffer_q),
      .body_row_i     (row_q),
      .body_pair_i    (pair_q),
      .body_data_i    (px_pair),
      .top_write_i    (carry_valid),
      .top_buffer_i   (fill_buffer_q),
      .top_row_i      (carry_slot),
      .top_pair_i     (carry_pair),
      .top_data_i     (carry_data),
      .left_write_i   (px_take && (pair_q >= TILE_PAIR_W'(CarryFirstPair))),
      .left_buffer_i  (next_carry),
      .left_row_i     (row_q),
      .left_pair_i    (3'(pair_q - TILE_PAIR_W'(CarryFirstPair))),
      .left_data_i    (px_pair),
      .corner_write_i (carry_valid && (carry_pair >= TILE_PAIR_W'(CarryFirstPair))),
      .corner_buffer_i(next_carry),
      .corner_row_i   (carry_slot),
      .corner_pair_i  (3'(carry_pair - TILE_PAIR_W'(CarryFirstPair))),
      .corner_data_i  (carry_data),
      .read_i         (issue),
      .read_request_i (read_request),
      .taps_valid_o   (taps_valid),
      .centre_o       (centre),
      .wsum_o         (wsum),
      .neighbour_o    (neighbour),
      .odd_row_o      (odd_row),
      .last_o         (last)
  );

  // filter lanes, channel 2 * (y mod 2) + (x mod 2)
  logic [LANES-1:0]             lane_valid;
  logic [LANES-1:0][ OUT_W-1:0] lane_value;
  logic [LANES-1:0][WSUM_W-1:0] lane_wsum;
  logic [LANES-1:0]             lane_last;

  for (genvar l = 0; l < LANES; l++) begin : g_lanes
    logic [1:0] channel;

    assign channel = {odd_row, 1'(l)};

    tcn_dn_filter u_filter (
        .clk_i      (clk_gated),
        .rst_ni     (rst_ni),
        .flush_i    (jc_all_flush_i),
        .threshold_i(threshold_q),
        .strength_i (strength_q),
        .noise_a_i  (noise_a_q[channel]),
        .noise_b_i  (noise_b_q[channel]),
        .valid_i    (taps_valid),
        .centre_i   (centre[l]),
        .wsum_i     (wsum[l]),
        .neighbour_i(neighbour[l]),
        .last_i     (last),
        .valid_o    (lane_valid[l]),
        .value_o    (lane_value[l]),
        .wsum_o     (lane_wsum[l]),
        .last_o     (lane_last[l])
    );
  end

  // output buffering, reads issue only against free space
  logic         [OutCountW-1:0] in_flight_q;
  logic         [OutCountW-1:0] out_count;
  logic                         out_push;
  logic                         out_valid;
  logic                         out_ready;
  tcn_px_beat_t                 out_beat;
  tcn_px_beat_t                 out_head;
  logic                         rect_valid;
  logic                         rect_ready;
  tcn_rect_t                    rect_head;

  assign issue    = scan_active && (({1'b0, out_count} + {1'b0, in_flight_q}) < (OutCountW + 1)'(OutDepth));
  assign out_push = &lane_valid;

  always_comb begin
    out_beat      = '0;
    out_beat.px   = lane_value;
    out_beat.wsum = lane_wsum;
    out_beat.last = &lane_last;
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (jc_all_flush_i) begin
      in_flight_q <= '0;
    end else if (issue != out_push) begin
      in_flight_q <= issue ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  tcn_fifo #(
      .T    (tcn_px_beat_t),
      .DEPTH(OutDepth)
  ) u_px_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_flush_i),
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
      .flush_i    (jc_all_flush_i),
      .in_valid_i (scan_start),
      .in_ready_o (rect_fifo_ready),
      .in_data_i  (scan_rect),
      .out_valid_o(rect_valid),
      .out_ready_i(rect_ready),
      .out_data_o (rect_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // bypass without the denoiser
  assign dn_mg_rect_ready_o = enable_q ? header_ready : ow_dn_rect_ready_i;
  assign dn_ow_rect_valid_o = enable_q ? rect_valid : mg_dn_rect_valid_i;
  assign dn_ow_rect_o = enable_q ? rect_head : mg_dn_rect_i;
  assign rect_ready = enable_q && ow_dn_rect_ready_i;
  assign dn_ow_px_valid_o = enable_q ? out_valid : mg_dn_px_valid_i;
  assign dn_ow_px_o = enable_q ? out_head : mg_dn_px_i;
  assign out_ready = enable_q && ow_dn_px_ready_i;

  assign dn_jc_idle_o = !fill_active_q && (filled_q == '0) && !scan_active && (in_flight_q == '0)
                      && !out_valid && !rect_valid;

endmodule
