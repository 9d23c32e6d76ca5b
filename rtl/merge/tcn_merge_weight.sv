module tcn_merge_weight
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the merge fields of the descriptor are needed
    input  tcn_desc_t                   desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        burst_i,
    input  logic                        valid_i,
    input  logic         [ FRAME_W-1:0] frame_i,
    input  logic         [         1:0] channel_i,
    input  logic                        first_pass_i,
    input  logic                        ref_best_i,
    input  logic                        alt_best_i,
    input  tcn_taps_t                   ref_taps_i,
    input  tcn_taps_t                   alt_taps_i,
    output logic                        valid_o,
    output logic         [WEIGHT_W-1:0] alt_weight_o,
    output logic                        ref_clipped_o,
    output tcn_contrib_t                contrib_o
);

  localparam int unsigned Stages = WEIGHT_LATENCY;
  localparam int unsigned LeadW = $clog2(DIST_W);
  localparam int unsigned FloorExp = $clog2(VAR_FLOOR + 1) - 1;
  localparam logic [MANT_W-1:0] FloorMant = MANT_W'(VAR_FLOOR << (MANT_W - 1 - FloorExp));
  localparam logic [ESTIMATE_W:0] NewtonOne = (ESTIMATE_W + 1)'(1) << (ESTIMATE_W - 1);
  localparam int unsigned HalfW = WEIGHT_W;
  localparam int unsigned RoundW = P2_W + HalfW;
  localparam logic signed [EXPONENT_W-1:0] ExponentBias = 11;
  localparam logic signed [EXPONENT_W-1:0] ExponentKeep = EXPONENT_W'(HalfW - 1);
  localparam logic signed [EXPONENT_W-1:0] ExponentLost = EXPONENT_W'(int'(HalfW) - 1 - int'(RoundW));
  localparam logic [RoundW-1:0] PenaltyMax = RoundW'(2 * WEIGHT_ONE - 2);
  localparam logic [WEIGHT_W-1:0] WeightOne = WEIGHT_W'(WEIGHT_ONE);

  // fields that ride along with the pixel
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [1:0] channel;
    logic first_pass;
    logic ref_best;
    logic alt_best;
    logic ref_clipped;
    logic alt_clipped;
  } side_t;

  logic [Stages:1] valid_q;
  side_t [16:1] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  assign valid_o = valid_q[Stages];

  // tap sums and clip tests
  logic [TAP_SUM_W-1:0] ref_tap_sum;
  logic [TAP_SUM_W-1:0] alt_tap_sum;
  logic [PIX_W:0] ref_level;
  logic [PIX_W:0] alt_level;
  logic [PIX_W:0] clip_level;
  side_t side_in;

  always_comb begin
    ref_tap_sum = '0;
    alt_tap_sum = '0;
    for (int t = 0; t < TAPS; t++) begin
      ref_tap_sum += TAP_SUM_W'(ref_taps_i[t]);
      alt_tap_sum += TAP_SUM_W'(alt_taps_i[t]);
    end
    ref_level  = (PIX_W + 1)'(ref_taps_i[CENTER_TAP]) + desc_i.frame[desc_i.ref_index].black[channel_i];
    alt_level = (PIX_W + 1)'(alt_taps_i[CENTER_TAP]) + desc_i.frame[frame_i].black[channel_i];
    clip_level = (PIX_W + 1)'(desc_i.clip) + desc_i.pedestal;
    side_in.frame = frame_i;
    side_in.channel = channel_i;
    side_in.first_pass = first_pass_i;
    side_in.ref_best = ref_best_i;
    side_in.alt_best = alt_best_i;
    side_in.ref_clipped = (ref_level > clip_level);
    side_in.alt_clipped = (alt_level > clip_level);
  end

  logic [TAP_SUM_W-1:0] ref_tap_sum_s1;
  logic [TAP_SUM_W-1:0] alt_tap_sum_s1;
  logic [PIX_W-1:0] ref_center_s1;
  logic [PIX_W-1:0] alt_center_s1;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      side_q[1]      <= side_in;
      ref_tap_sum_s1 <= ref_tap_sum;
      alt_tap_sum_s1 <= alt_tap_sum;
      ref_center_s1  <= ref_taps_i[CENTER_TAP];
      alt_center_s1  <= alt_taps_i[CENTER_TAP];
    end
  end

  for (genvar s = 2; s <= 16; s++) begin : gen_side_delay
    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) begin
        side_q[s] <= side_q[s-1];
      end
    end
  end

  // pedestal removal, scaling operands
  logic signed [DEV_SUM_W-1:0] ref_dev_sum;
  logic signed [DEV_SUM_W-1:0] alt_dev_sum;
  logic signed [DEV_W-1:0] ref_dev;
  logic signed [DEV_W-1:0] alt_dev;

  always_comb begin
    ref_dev_sum = $signed({1'b0, ref_tap_sum_s1}) - DEV_SUM_W'(9 * desc_i.pedestal);
    alt_dev_sum = $signed({1'b0, alt_tap_sum_s1}) - DEV_SUM_W'(9 * desc_i.pedestal);
    ref_dev = $signed({1'b0, ref_center_s1}) - $signed({1'b0, desc_i.pedestal});
    alt_dev = $signed({1'b0, alt_center_s1}) - $signed({1'b0, desc_i.pedestal});
  end

  // in burst mode every gain is 1.0, so the scaling multipliers keep their
  // operands and a shift takes their place
  logic scale_load;
  logic bypass_load;
  logic signed [DEV_SUM_W-1:0] mul_ref_sum_s2;
  logic signed [DEV_SUM_W-1:0] mul_alt_sum_s2;
  logic signed [DEV_W-1:0] mul_ref_dev_s2;
  logic signed [DEV_W-1:0] mul_alt_dev_s2;
  logic [GAIN_W-1:0] mul_ref_gain_s2;
  logic [GAIN_W-1:0] mul_alt_gain_s2;
  logic signed [DEV_SUM_W-1:0] byp_ref_sum_s2;
  logic signed [DEV_SUM_W-1:0] byp_alt_sum_s2;
  logic signed [DEV_W-1:0] byp_ref_dev_s2;
  logic signed [DEV_W-1:0] byp_alt_dev_s2;

  assign scale_load  = valid_q[1] && !burst_i;
  assign bypass_load = valid_q[1] && burst_i;

  always_ff @(posedge clk_i) begin
    if (scale_load) begin
      mul_ref_sum_s2  <= ref_dev_sum;
      mul_alt_sum_s2  <= alt_dev_sum;
      mul_ref_dev_s2  <= ref_dev;
      mul_alt_dev_s2  <= alt_dev;
      mul_ref_gain_s2 <= desc_i.frame[desc_i.ref_index].gain;
      mul_alt_gain_s2 <= desc_i.frame[side_q[1].frame].gain;
    end
    if (bypass_load) begin
      byp_ref_sum_s2 <= ref_dev_sum;
      byp_alt_sum_s2 <= alt_dev_sum;
      byp_ref_dev_s2 <= ref_dev;
      byp_alt_dev_s2 <= alt_dev;
    end
  end

  // exposure scaling
  logic signed [SCALED_SUM_W-1:0] ref_scaled_sum;
  logic signed [SCALED_SUM_W-1:0] alt_scaled_sum;
  logic signed [SCALED_W-1:0] ref_scaled;
  logic signed [SCALED_W-1:0] alt_scaled;

  always_comb begin
    if (burst_i) begin
      ref_scaled_sum = SCALED_SUM_W'(byp_ref_sum_s2) <<< 8;
      alt_scaled_sum = SCALED_SUM_W'(byp_alt_sum_s2) <<< 8;
      ref_scaled     = SCALED_W'(byp_ref_dev_s2) <<< 8;
      alt_scaled     = SCALED_W'(byp_alt_dev_s2) <<< 8;
    end else begin
      ref_scaled_sum = SCALED_SUM_W'(mul_ref_sum_s2 * $signed({1'b0, mul_ref_gain_s2}));
      alt_scaled_sum = SCALED_SUM_W'(mul_alt_sum_s2 * $signed({1'b0, mul_alt_gain_s2}));
      ref_scaled     = SCALED_W'(mul_ref_dev_s2 * $signed({1'b0, mul_ref_gain_s2}));
      alt_scaled     = SCALED_W'(mul_alt_dev_s2 * $signed({1'b0, mul_alt_gain_s2}));
    end
  end

  logic signed [SCALED_SUM_W-1:0] ref_scaled_sum_s3;
  logic signed [SCALED_SUM_W-1:0] alt_scaled_sum_s3;
  logic signed [SCALED_W-1:0] ref_value_q[3:16];
  logic signed [SCALED_W-1:0] alt_value_q[3:16];

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      ref_scaled_sum_s3 <= ref_scaled_sum;
      alt_scaled_sum_s3 <= alt_scaled_sum;
      ref_value_q[3]    <= ref_scaled;
      alt_value_q[3]    <= alt_scaled;
    end
  end

  // scaled values wait for the weight
  for (genvar s = 4; s <= 16; s++) begin : gen_value_delay
    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) begin
        ref_value_q[s] <= ref_value_q[s-1];
        alt_value_q[s] <= alt_value_q[s-1];
      end
    end
  end

  // absolute difference, reference mean and noise terms
  logic signed [DIFF_W-1:0] difference;
  logic [DIST_W-1:0] difference_negated;
  logic [DIST_W-1:0] distance;
  logic [MEAN_W-1:0] mean;
  logic [NOISE_W-1:0] noise_a;
  logic [NOISE_W-1:0] noise_b;
  logic [NOISE_A9_W-1:0] noise_a9;
  logic [VAR_FLOOR_W-1:0] noise_floor;

  always_comb begin
    difference = DIFF_W'(alt_scaled_sum_s3) - DIFF_W'(ref_scaled_sum_s3);
    difference_negated = DIST_W'(ref_scaled_sum_s3) - DIST_W'(alt_scaled_sum_s3);
    distance = (difference < 0) ? difference_negated : DIST_W'(difference);
    mean = (ref_scaled_sum_s3 > 0) ? MEAN_W'(ref_scaled_sum_s3) : '0;
    noise_a = desc_i.frame[side_q[3].frame].noise_a[side_q[3].channel];
    noise_b = desc_i.frame[side_q[3].frame].noise_b[side_q[3].channel];
    noise_a9 = (NOISE_A9_W'(noise_a) << 3) + NOISE_A9_W'(noise_a);
    // VAR_FLOOR is 2^14 + 2^12 + 2^8
    noise_floor = (VAR_FLOOR_W'(noise_b) << 14) + (VAR_FLOOR_W'(noise_b) << 12) +
        (VAR_FLOOR_W'(noise_b) << 8);
  end

  logic [DIST_W-1:0] distance_s4;
  logic [MEAN_W-1:0] mean_s4;
  logic [NOISE_A9_W-1:0] noise_a9_s4;
  logic [VAR_FLOOR_W-1:0] noise_floor_s4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      distance_s4    <= distance;
      mean_s4        <= mean;
      noise_a9_s4    <= noise_a9;
      noise_floor_s4 <= noise_floor;
    end
  end

  // shot noise in two partial products, distance mantissa
  logic [LeadW-1:0] distance_lead;
  logic signed [DIST_EXP_W-1:0] distance_exp;
  logic [MANT_W-1:0] distance_mant;

  always_comb begin
    distance_lead = '0;
    for (int b = 0; b < DIST_W; b++) begin
      if (distance_s4[b]) begin
        distance_lead = LeadW'(b);
      end
    end
    distance_exp = $signed({1'b0, distance_lead}) - $signed(DIST_EXP_W'(MANT_W - 1));
    if (distance_exp >= 0) begin
      distance_mant = MANT_W'(distance_s4 >> distance_exp);
    end else begin
      distance_mant = MANT_W'(distance_s4 << (-distance_exp));
    end
  end

  logic [SHOT_PART_W-1:0] shot_low_s5;
  logic [SHOT_PART_W-1:0] shot_high_s5;
  logic [VAR_FLOOR_W-1:0] noise_floor_s5;
  logic [MANT_W-1:0] distance_mant_s5;
  logic signed [DIST_EXP_W-1:0] distance_exp_s5;
  logic distance_zero_s5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      shot_low_s5      <= noise_a9_s4 * mean_s4[MEAN_SPLIT_W-1:0];
      shot_high_s5     <= noise_a9_s4 * mean_s4[MEAN_W-1:MEAN_SPLIT_W];
      noise_floor_s5   <= noise_floor_s4;
      distance_mant_s5 <= distance_mant;
      distance_exp_s5  <= distance_exp;
      distance_zero_s5 <= (distance_s4 == '0);
    end
  end

  // variance, square of the distance mantissa
  logic [VAR_W-1:0] variance;

  // the high part is weighted by 2^14, so the floor shift by 8 splits exactly over
  // the two parts
  assign variance = (VAR_W'(shot_high_s5) << (MEAN_SPLIT_W - 8)) + VAR_W'(shot_low_s5 >> 8) +
      VAR_W'(noise_floor_s5);

  logic [VAR_W-1:0] variance_s6;
  logic [SQUARE_W-1:0] square_s6;
  logic signed [DIST_EXP_W-1:0] distance_exp_s6;
  logic distance_zero_s6;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      variance_s6      <= variance;
      square_s6        <= distance_mant_s5 * distance_mant_s5;
      distance_exp_s6  <= distance_exp_s5;
      distance_zero_s6 <= distance_zero_s5;
    end
  end

  // variance mantissa, square mantissa
  logic [VAR_EXP_W-1:0] variance_lead;
  logic [VAR_EXP_W-1:0] variance_exp;
  logic [MANT_W-1:0] variance_mant;
  logic [MANT_W-1:0] square_mant;

  // a variance at or above the floor has its leading one at bit 14 or higher, so one
  // right shift of its double gives every mantissa
  always_comb begin
    variance_lead = '0;
    for (int b = 0; b < VAR_W; b++) begin
      if (variance_s6[b]) begin
        variance_lead = VAR_EXP_W'(b);
      end
    end
    if (variance_s6 < VAR_W'(VAR_FLOOR)) begin
      variance_exp  = VAR_EXP_W'(FloorExp);
      variance_mant = FloorMant;
    end else begin
      variance_exp  = variance_lead;
      variance_mant = MANT_W'({variance_s6, 1'b0} >> (variance_lead - VAR_EXP_W'(FloorExp)));
    end
    square_mant = square_s6[SQUARE_W-1] ? square_s6[SQUARE_W-1-:MANT_W] :
        square_s6[SQUARE_W-2-:MANT_W];
  end

  logic [MANT_W-1:0] variance_mant_s7;
  logic [VAR_EXP_W-1:0] variance_exp_s7;
  logic [MANT_W-1:0] square_mant_s7;
  logic square_carry_s7;
  logic signed [DIST_EXP_W-1:0] distance_exp_s7;
  logic distance_zero_s7;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      variance_mant_s7 <= variance_mant;
      variance_exp_s7  <= variance_exp;
      square_mant_s7   <= square_mant;
      square_carry_s7  <= square_s6[SQUARE_W-1];
      distance_exp_s7  <= distance_exp_s6;
      distance_zero_s7 <= distance_zero_s6;
    end
  end

  // reciprocal seed, exponent of the penalty
  logic [RECIP_W-1:0] recip_seed;
  logic signed [EXPONENT_W-1:0] exponent;
  logic [ROUND_SHIFT_W-1:0] round_shift;

  tcn_recip_table u_recip_table (
      .index_i(variance_mant_s7[MANT_W-2-:8]),
      .value_o(recip_seed)
  );

  // the penalty is shifted right by 8 - E from a copy 9 bits up, so the bit below
  // the last one kept rounds it. Shifts past the width leave zero and a penalty
  // 9 bits up already saturates, so the shift is limited to 0 to the width.
  always_comb begin
    exponent = (EXPONENT_W'(distance_exp_s7) <<< 1) + $signed(EXPONENT_W'(square_carry_s7)) -
        $signed(EXPONENT_W'(variance_exp_s7)) + ExponentBias;
    if (exponent > ExponentKeep) begin
      round_shift = '0;
    end else if (exponent < ExponentLost) begin
      round_shift = ROUND_SHIFT_W'(RoundW);
    end else begin
      round_shift = ROUND_SHIFT_W'(ExponentKeep - exponent);
    end
  end

  logic [RECIP_W-1:0] recip_seed_s8;
  logic [MANT_W-1:0] variance_mant_s8;
  logic [MANT_W-1:0] square_mant_s8;
  logic [ROUND_SHIFT_W-1:0] round_shift_s8;
  logic distance_zero_s8;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      recip_seed_s8    <= recip_seed;
      variance_mant_s8 <= variance_mant_s7;
      square_mant_s8   <= square_mant_s7;
      round_shift_s8   <= round_shift;
      distance_zero_s8 <= distance_zero_s7;
    end
  end

  // newton step on the reciprocal
  logic [ESTIMATE_W-1:0] estimate_s9;
  logic [RECIP_W-1:0] recip_seed_s9;
  logic [MANT_W-1:0] square_mant_s9;
  logic [ROUND_SHIFT_W-1:0] round_shift_s9;
  logic distance_zero_s9;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      estimate_s9      <= variance_mant_s8 * recip_seed_s8;
      recip_seed_s9    <= recip_seed_s8;
      square_mant_s9   <= square_mant_s8;
      round_shift_s9   <= round_shift_s8;
      distance_zero_s9 <= distance_zero_s8;
    end
  end

  // the error of the seed lies within +/-2^22 for every mantissa, so only its
  // low bits are kept
  logic signed [NEWTON_ERROR_W-1:0] newton_error_s10;
  logic [RECIP_W-1:0] recip_seed_s10;
  logic [MANT_W-1:0] square_mant_s10;
  logic [ROUND_SHIFT_W-1:0] round_shift_s10;
  logic distance_zero_s10;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      newton_error_s10  <= NEWTON_ERROR_W'(NewtonOne - {1'b0, estimate_s9});
      recip_seed_s10    <= recip_seed_s9;
      square_mant_s10   <= square_mant_s9;
      round_shift_s10   <= round_shift_s9;
      distance_zero_s10 <= distance_zero_s9;
    end
  end

  logic signed [RECIP_W+NEWTON_ERROR_W:0] newton_product;

  assign newton_product = $signed({1'b0, recip_seed_s10}) * newton_error_s10;

  logic signed [NEWTON_FIX_W-1:0] newton_fix_s11;
  logic [RECIP_W-1:0] recip_seed_s11;
  logic [MANT_W-1:0] square_mant_s11;
  logic [ROUND_SHIFT_W-1:0] round_shift_s11;
  logic distance_zero_s11;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      newton_fix_s11    <= NEWTON_FIX_W'(newton_product >>> (ESTIMATE_W - 1));
      recip_seed_s11    <= recip_seed_s10;
      square_mant_s11   <= square_mant_s10;
      round_shift_s11   <= round_shift_s10;
      distance_zero_s11 <= distance_zero_s10;
    end
  end

  logic signed [RECIP_W-1:0] newton_fix_wide;

  assign newton_fix_wide = RECIP_W'(newton_fix_s11);

  logic [RECIP_W-1:0] recip_s12;
  logic [MANT_W-1:0] square_mant_s12;
  logic [ROUND_SHIFT_W-1:0] round_shift_s12;
  logic distance_zero_s12;

  always_ff @(posedge clk_i) begin
    if (valid_q[11]) begin
      recip_s12         <= recip_seed_s11 + newton_fix_wide;
      square_mant_s12   <= square_mant_s11;
      round_shift_s12   <= round_shift_s11;
      distance_zero_s12 <= distance_zero_s11;
    end
  end

  // ratio of the square to the variance
  logic [SQUARE_W-1:0] ratio_full;

  assign ratio_full = square_mant_s12 * recip_s12;

  logic [P1_W-1:0] ratio_s13;
  logic [K_W-1:0] strength_s13;
  logic [ROUND_SHIFT_W-1:0] round_shift_s13;
  logic distance_zero_s13;

  always_ff @(posedge clk_i) begin
    if (valid_q[12]) begin
      ratio_s13         <= P1_W'(ratio_full >> MANT_W);
      strength_s13      <= desc_i.k;
      round_shift_s13   <= round_shift_s12;
      distance_zero_s13 <= distance_zero_s12;
    end
  end

  // strength
  logic [P2_W-1:0] penalty_s14;
  logic [ROUND_SHIFT_W-1:0] round_shift_s14;
  logic distance_zero_s14;

  always_ff @(posedge clk_i) begin
    if (valid_q[13]) begin
      penalty_s14       <= ratio_s13 * strength_s13;
      round_shift_s14   <= round_shift_s13;
      distance_zero_s14 <= distance_zero_s13;
    end
  end

  // penalty scaled to twice its final size
  logic [RoundW-1:0] penalty_double;

  assign penalty_double = {penalty_s14, HalfW'(0)} >> round_shift_s14;

  logic [HalfW-1:0] penalty_double_s15;
  logic penalty_over_s15;
  logic distance_zero_s15;

  always_ff @(posedge clk_i) begin
    if (valid_q[14]) begin
      penalty_double_s15 <= penalty_double[HalfW-1:0];
      penalty_over_s15   <= (penalty_double > PenaltyMax);
      distance_zero_s15  <= distance_zero_s14;
    end
  end

  // rounded penalty, weight and clip rules
  logic [WEIGHT_W-1:0] penalty;
  logic [WEIGHT_W-1:0] raw_weight;
  logic [WEIGHT_W-1:0] alt_weight;
  logic [WEIGHT_W-1:0] ref_weight;

  always_comb begin
    penalty = WEIGHT_W'(({1'b0, penalty_double_s15} + 1'b1) >> 1);
    if (distance_zero_s15) begin
      raw_weight = WeightOne;
    end else if (penalty_over_s15) begin
      raw_weight = '0;
    end else begin
      raw_weight = WeightOne - penalty;
    end
    ref_weight = side_q[15].ref_clipped ? '0 : WeightOne;
    if (side_q[15].alt_clipped) begin
      alt_weight = '0;
    end else if (side_q[15].ref_clipped) begin
      alt_weight = WeightOne;
    end else begin
      alt_weight = raw_weight;
    end
  end

  logic [WEIGHT_W-1:0] alt_weight_s16;
  logic [WEIGHT_W-1:0] ref_weight_s16;

  always_ff @(posedge clk_i) begin
    if (valid_q[15]) begin
      alt_weight_s16 <= alt_weight;
      ref_weight_s16 <= ref_weight;
    end
  end

  // weighted values
  logic signed [CONTRIB_W-1:0] alt_product;
  logic signed [CONTRIB_W-1:0] ref_product;

  always_comb begin
    if (alt_weight_s16[8]) begin
      alt_product = CONTRIB_W'(alt_value_q[16]) <<< 8;
    end else begin
      alt_product = CONTRIB_W'(alt_value_q[16] * $signed({1'b0, alt_weight_s16[7:0]}));
    end
    ref_product = ref_weight_s16[8] ? (CONTRIB_W'(ref_value_q[16]) <<< 8) : '0;
  end

  logic signed [CONTRIB_W-1:0] alt_product_s17;
  logic signed [CONTRIB_W-1:0] ref_product_s17;
  logic [WEIGHT_W-1:0] alt_weight_s17;
  logic [WEIGHT_W-1:0] ref_weight_s17;
  logic signed [SCALED_W-1:0] ref_value_s17;
  logic signed [SCALED_W-1:0] alt_value_s17;
  logic first_pass_s17;
  logic ref_best_s17;
  logic alt_best_s17;
  logic ref_clipped_s17;

  always_ff @(posedge clk_i) begin
    if (valid_q[16]) begin
      first_pass_s17  <= side_q[16].first_pass;
      ref_best_s17    <= side_q[16].ref_best;
      alt_best_s17    <= side_q[16].alt_best;
      ref_clipped_s17 <= side_q[16].ref_clipped;
      alt_product_s17 <= alt_product;
      ref_product_s17 <= ref_product;
      alt_weight_s17  <= alt_weight_s16;
      ref_weight_s17  <= ref_weight_s16;
      ref_value_s17   <= ref_value_q[16];
      alt_value_s17   <= alt_value_q[16];
    end
  end

  // contribution to the accumulator
  tcn_contrib_t contrib;

  always_comb begin
    contrib.sum  = ACC_W'(alt_product_s17);
    contrib.wsum = WSUM_W'(alt_weight_s17);
    if (first_pass_s17) begin
      contrib.sum  = contrib.sum + ACC_W'(ref_product_s17);
      contrib.wsum = contrib.wsum + WSUM_W'(ref_weight_s17);
    end
    contrib.fallback_valid = alt_best_s17 || (first_pass_s17 && ref_best_s17);
    contrib.fallback = (first_pass_s17 && ref_best_s17) ? ref_value_s17 : alt_value_s17;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[17]) begin
      contrib_o     <= contrib;
      alt_weight_o  <= alt_weight_s17;
      ref_clipped_o <= ref_clipped_s17;
    end
  end

endmodule
