module tcn_ltm_apply
  import tcn_ltm_pkg::*;
  import tcn_ltm_apply_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // the shadow set and pass are broadcast whole; the apply reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_ltm_job_t    job_i,
    input  tcn_ltm_curves_t curves_i,
    input  logic            pass_start_i,
    input  tcn_ltm_pass_t   pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            done_o,

    input  logic          quad_valid_i,
    output logic          quad_ready_o,
    input  tcn_ltm_quad_t quad_i,

    input  logic             plane_valid_i,
    output logic             plane_ready_o,
    input  tcn_ltm_rd_beat_t plane_beat_i,

    output logic            wr_beat_valid_o,
    input  logic            wr_beat_ready_i,
    output tcn_ltm_wbeat_t  wr_beat_o,
    output logic            wr_burst_valid_o,
    input  logic            wr_burst_ready_i,
    output tcn_ltm_wburst_t wr_burst_o
);

  // quads between the tap window and the gain pipeline: upsample latency at one quad every
  // two cycles, with room for the pipeline to start
  localparam int unsigned ResultDepth = 16;
  localparam int unsigned ResultCountW = $clog2(ResultDepth + 1);

  // clock gate
  logic active_q;
  logic start;
  logic gate_enable;
  logic clk_gated;

  assign start       = pass_start_i && ((pass_i.kind == PASS_APPLY) || (pass_i.kind == PASS_FUSED));
  assign gate_enable = active_q || start || flush_i;

  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  // pass state
  logic                     plane_q;
  logic [ QUAD_COUNT_W-1:0] quad_width_q;
  logic [  QUAD_ROWS_W-1:0] quad_height_q;
  logic [PLANE_COUNT_W-1:0] plane_width_q;
  logic [  PLANE_ROW_W-1:0] plane_height_q;
  logic                     pack_done;

  // the pack's done pulse falls in the cycle the pass ends, while the clock still runs
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (pack_done) begin
      active_q <= 1'b0;
    end
  end

  assign done_o = pack_done;

  // level sizes: W0 = W/2 and W1 = ceil(W0/2), likewise for the heights
  always_ff @(posedge clk_gated) begin
    if (start) begin
      plane_q        <= pass_i.gain_in;
      quad_width_q   <= QUAD_COUNT_W'(job_i.desc.width >> 1);
      quad_height_q  <= QUAD_ROWS_W'(job_i.desc.height >> 1);
      plane_width_q  <= PLANE_COUNT_W'((job_i.desc.width + LTM_WIDTH_W'(2)) >> 2);
      plane_height_q <= PLANE_ROW_W'((job_i.desc.height + LTM_HEIGHT_W'(2)) >> 2);
    end
  end

  // gain-plane ring
  logic               ring_taps_valid;
  logic               taps_ring_ready;
  tcn_ltm_apply_col_t ring_taps_col;

  tcn_ltm_apply_ring u_ring (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .pass_start_i  (pass_start_i),
      .pass_i        (pass_i),
      .active_i      (active_q),
      .plane_i       (plane_q),
      .plane_width_i (plane_width_q),
      .plane_height_i(plane_height_q),
      .quad_height_i (quad_height_q),
      .plane_valid_i (plane_valid_i),
      .plane_ready_o (plane_ready_o),
      .plane_beat_i  (plane_beat_i),
      .col_valid_o   (ring_taps_valid),
      .col_ready_i   (taps_ring_ready),
      .col_o         (ring_taps_col)
  );

  // tap window
  logic                                            taps_up_valid;
  logic                [         G_W-1:0]          taps_up_fine_g;
  logic                [        TAPS-1:0]          taps_up_tap_valid;
  logic                [        TAPS-1:0][G_W-1:0] taps_up_tap_g;
  logic signed         [        TAPS-1:0][E_W-1:0] taps_up_tap_e;
  logic                                            taps_side_valid;
  tcn_ltm_apply_side_t                             taps_side;
  logic                [ResultCountW-1:0]          side_count;
  logic                                            result_credit;

  assign result_credit = (side_count != ResultCountW'(ResultDepth));

  tcn_ltm_apply_taps u_taps (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .start_i       (start),
      .active_i      (active_q),
      .quad_width_i  (quad_width_q),
      .plane_width_i (plane_width_q),
      .quad_valid_i  (quad_valid_i),
      .quad_ready_o  (quad_ready_o),
      .quad_i        (quad_i),
      .col_valid_i   (ring_taps_valid),
      .col_ready_o   (taps_ring_ready),
      .col_i         (ring_taps_col),
      .credit_i      (result_credit),
      .up_valid_o    (taps_up_valid),
      .up_fine_g_o   (taps_up_fine_g),
      .up_tap_valid_o(taps_up_tap_valid),
      .up_tap_g_o    (taps_up_tap_g),
      .up_tap_e_o    (taps_up_tap_e),
      .side_valid_o  (taps_side_valid),
      .side_o        (taps_side)
  );

  // edge-aware upsample of E1 to the quad, guided by G0
  logic                  up_result_valid;
  logic signed [E_W-1:0] up_result_value;

  tcn_ltm_upsample u_upsample (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (taps_up_valid),
      .fine_g_i   (taps_up_fine_g),
      .tap_valid_i(taps_up_tap_valid),
      .tap_g_i    (taps_up_tap_g),
      .tap_e_i    (taps_up_tap_e),
      .range_i    (curves_i.range),
      .out_valid_o(up_result_valid),
      .value_o    (up_result_value)
  );

  // results and the rest of each quad; the credit keeps both within their depth
  logic                          result_gain_valid;
  logic                          side_gain_valid;
  logic                          gain_result_ready;
  logic                          gain_in_valid;
  logic                          gain_pop;
  logic signed         [E_W-1:0] result_gain_value;
  tcn_ltm_apply_side_t           side_gain;

  assign gain_in_valid = result_gain_valid && side_gain_valid;
  assign gain_pop      = gain_in_valid && gain_result_ready;

  // verilator lint_off PINCONNECTEMPTY
  tcn_fifo #(
      .T    (tcn_ltm_apply_side_t),
      .DEPTH(ResultDepth)
  ) u_side (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (taps_side_valid),
      .in_ready_o (),
      .in_data_i  (taps_side),
      .out_valid_o(side_gain_valid),
      .out_ready_i(gain_pop),
      .out_data_o (side_gain),
      .count_o    (side_count)
  );

  tcn_fifo #(
      .T    (logic signed [E_W-1:0]),
      .DEPTH(ResultDepth)
  ) u_result (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (up_result_valid),
      .in_ready_o (),
      .in_data_i  (up_result_value),
      .out_valid_o(result_gain_valid),
      .out_ready_i(gain_pop),
      .out_data_o (result_gain_value),
      .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // clamp, exp2 and the gain of each pixel
  logic                pack_gain_room;
  logic                gain_pack_claim;
  logic                gain_pack_valid;
  tcn_ltm_apply_pair_t gain_pack_pair;

  tcn_ltm_apply_gain u_gain (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .start_i       (start),
      .active_i      (active_q),
      .gain_min_i    (job_i.desc.gain_min),
      .gain_max_i    (job_i.desc.gain_max),
      .in_pedestal_i (job_i.desc.in_pedestal),
      .out_pedestal_i(job_i.desc.out_pedestal),
      .out_shift_i   (job_i.desc.out_shift),
      .out_14_i      (job_i.desc.ctrl.out_14),
      .in_valid_i    (gain_in_valid),
      .in_ready_o    (gain_result_ready),
      .value_i       (result_gain_value),
      .side_i        (side_gain),
      .room_i        (pack_gain_room),
      .claim_o       (gain_pack_claim),
      .pair_valid_o  (gain_pack_valid),
      .pair_o        (gain_pack_pair)
  );

  // output chunks and bursts
  tcn_ltm_apply_pack u_pack (
      .clk_i           (clk_gated),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .start_i         (start),
      .out_base_i      (job_i.desc.out_base),
      .out_stride_i    (job_i.desc.out_stride),
      .pair_valid_i    (gain_pack_valid),
      .pair_i          (gain_pack_pair),
      .claim_i         (gain_pack_claim),
      .room_o          (pack_gain_room),
      .wr_beat_valid_o (wr_beat_valid_o),
      .wr_beat_ready_i (wr_beat_ready_i),
      .wr_beat_o       (wr_beat_o),
      .wr_burst_valid_o(wr_burst_valid_o),
      .wr_burst_ready_i(wr_burst_ready_i),
      .wr_burst_o      (wr_burst_o),
      .done_o          (pack_done)
  );

endmodule
