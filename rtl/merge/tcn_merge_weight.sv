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
  localparam int unsigned ProdDistW = MEAN_IN_W + NINTH_W;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned WideW = P2_W + 24;
  localparam int unsigned LeadInW = 64;
  localparam int unsigned LeadGroups = LeadInW / 8;
  localparam int unsigned LeadW = $clog2(LeadInW);
  localparam int unsigned GroupW = $clog2(LeadGroups);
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
  side_t [13:1] side_q;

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

  for (genvar s = 2; s <= 13; s++) begin : gen_side_delay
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
  logic signed [SCALED_W-1:0] ref_value_q[3:13];
  logic signed [SCALED_W-1:0] alt_value_q[3:13];

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      ref_scaled_sum_s3 <= ref_scaled_sum;
      alt_scaled_sum_s3 <= alt_scaled_sum;
      ref_value_q[3]    <= ref_scaled;
      alt_value_q[3]    <= alt_scaled;
    end
  end

  // scaled values wait for the weight
  for (genvar s = 4; s <= 13; s++) begin : gen_value_delay
    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) begin
        ref_value_q[s] <= ref_value_q[s-1];
        alt_value_q[s] <= alt_value_q[s-1];
      end
    end
  end

  // absolute difference and reference mean, before the divide by nine
  logic signed [DIFF_W-1:0] difference;
  logic [DIFF_W-1:0] magnitude;
  logic [DIFF_W-1:0] distance_in;
  logic [MEAN_IN_W-1:0] distance_sat;
  logic [MEAN_IN_W-1:0] mean_in;

  always_comb begin
    difference = DIFF_W'(alt_scaled_sum_s3) - DIFF_W'(ref_scaled_sum_s3);
    magnitude = (difference < 0) ? DIFF_W'(-difference) : DIFF_W'(difference);
    distance_in = magnitude >> 4;
    distance_sat = (distance_in > DIFF_W'({MEAN_IN_W{1'b1}})) ? '1 : MEAN_IN_W'(distance_in);
    mean_in = (ref_scaled_sum_s3 > 0) ? MEAN_IN_W'(ref_scaled_sum_s3 >>> 4) : '0;
  end

  logic [MEAN_IN_W-1:0] distance_s4;
  logic [MEAN_IN_W-1:0] mean_s4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      distance_s4 <= distance_sat;
      mean_s4     <= mean_in;
    end
  end

  // divide by nine
  logic [ProdDistW-1:0] distance_prod_s5;
  logic [ProdDistW-1:0] mean_prod_s5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      distance_prod_s5 <= distance_s4 * NINTH_W'(NINTH_Q16);
      mean_prod_s5     <= mean_s4 * NINTH_W'(NINTH_Q16);
    end
  end

  function automatic logic [LEVEL_W-1:0] level_sat(logic [ProdDistW-1:0] product);
    logic [ProdDistW-1:0] level;
    level = product >> 16;
    return (level > ProdDistW'({LEVEL_W{1'b1}})) ? '1 : LEVEL_W'(level);
  endfunction

  logic [LEVEL_W-1:0] distance_s6;
  logic [LEVEL_W-1:0] mean_s6;
  logic [NOISE_W-1:0] noise_a_s6;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      distance_s6 <= level_sat(distance_prod_s5);
      mean_s6     <= level_sat(mean_prod_s5);
      noise_a_s6  <= desc_i.frame[side_q[5].frame].noise_a[side_q[5].channel];
    end
  end

  // square of the distance, noise variance
  logic [SQUARE_W-1:0] square_s7;
  logic [  SHOT_W-1:0] shot_s7;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      square_s7 <= distance_s6 * distance_s6;
      shot_s7   <= noise_a_s6 * mean_s6;
    end
  end

  logic [VAR_W-1:0] variance;

  always_comb begin
    variance = VAR_W'(shot_s7 >> 12) + VAR_W'(desc_i.frame[side_q[7].frame].noise_b[side_q[7].channel]);
    if (variance == '0) begin
      variance = VAR_W'(1);
    end
  end

  logic [VAR_W-1:0] variance_s8;
  logic [SQUARE_W-1:0] square_s8;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      variance_s8 <= variance;
      square_s8   <= square_s7;
    end
  end

  // leading ones of the variance and the square
  function automatic logic [LeadW-1:0] lead_one(logic [LeadInW-1:0] value);
    logic [LeadGroups-1:0] group_any;
    logic [LeadGroups-1:0][2:0] group_lead;
    logic [GroupW-1:0] top;
    top = '0;
    for (int g = 0; g < LeadGroups; g++) begin
      group_any[g]  = |value[8*g+:8];
      group_lead[g] = '0;
      for (int b = 0; b < 8; b++) begin
        if (value[8*g+b]) begin
          group_lead[g] = 3'(b);
        end
      end
      if (group_any[g]) begin
        top = GroupW'(g);
      end
    end
    return {top, group_lead[top]};
  endfunction

  logic [VAR_W-1:0] variance_s9;
  logic [SQUARE_W-1:0] square_s9;
  logic [EXP_POS_W-1:0] variance_lead_s9;
  logic [SQUARE_POS_W-1:0] square_lead_s9;
  logic square_zero_s9;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      variance_s9      <= variance_s8;
      square_s9        <= square_s8;
      variance_lead_s9 <= EXP_POS_W'(lead_one(LeadInW'(variance_s8)));
      square_lead_s9   <= SQUARE_POS_W'(lead_one(LeadInW'(square_s8)));
      square_zero_s9   <= (square_s8 == '0);
    end
  end

  // normalization and reciprocal of the variance
  logic [7:0] recip_index;
  logic [RECIP_W-1:0] recip;
  logic [MANT_W-1:0] square_mant;
  logic signed [ShiftW-1:0] square_shift;
  logic signed [ShiftW-1:0] exponent;

  always_comb begin
    recip_index  = 8'({variance_s9, 8'b0} >> variance_lead_s9);
    square_mant  = MANT_W'({square_s9, (MANT_W - 1)'(0)} >> square_lead_s9);
    square_shift = $signed({1'b0, square_lead_s9}) - ShiftW'(MANT_W - 1);
    exponent     = square_shift - $signed({2'b0, variance_lead_s9}) - ShiftW'(4);
  end

  tcn_recip_table u_recip_table (
      .index_i(recip_index),
      .value_o(recip)
  );

  logic [RECIP_W-1:0] recip_s10;
  logic [MANT_W-1:0] square_mant_s10;
  logic signed [ShiftW-1:0] exponent_s10;
  logic square_zero_s10;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      recip_s10       <= recip;
      square_mant_s10 <= square_mant;
      exponent_s10    <= exponent;
      square_zero_s10 <= square_zero_s9;
    end
  end

  logic [PRODUCT_W-1:0] ratio_full;
  logic [MANT_W-1:0] ratio_s11;
  logic [K_W-1:0] strength_s11;
  logic signed [ShiftW-1:0] exponent_s11;
  logic square_zero_s11;

  assign ratio_full = square_mant_s10 * recip_s10;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      ratio_s11       <= MANT_W'(ratio_full >> MANT_W);
      strength_s11    <= desc_i.k;
      exponent_s11    <= exponent_s10;
      square_zero_s11 <= square_zero_s10;
    end
  end

  // strength
  logic [P2_W-1:0] penalty_s12;
  logic signed [ShiftW-1:0] exponent_s12;
  logic square_zero_s12;

  always_ff @(posedge clk_i) begin
    if (valid_q[11]) begin
      penalty_s12     <= ratio_s11 * strength_s11;
      exponent_s12    <= exponent_s11;
      square_zero_s12 <= square_zero_s11;
    end
  end

  // weight and clip rules
  logic [WideW-1:0] penalty_wide;
  logic [WEIGHT_W-1:0] raw_weight;
  logic [WEIGHT_W-1:0] alt_weight;
  logic [WEIGHT_W-1:0] ref_weight;

  always_comb begin
    if (exponent_s12 >= 0) begin
      penalty_wide = WideW'(penalty_s12) << exponent_s12;
    end else begin
      penalty_wide = WideW'(penalty_s12) >> (-exponent_s12);
    end
    if (square_zero_s12) begin
      raw_weight = WeightOne;
    end else if (|penalty_wide[WideW-1:8]) begin
      raw_weight = '0;
    end else begin
      raw_weight = WeightOne - WEIGHT_W'(penalty_wide[7:0]);
    end
    ref_weight = side_q[12].ref_clipped ? '0 : WeightOne;
    if (side_q[12].alt_clipped) begin
      alt_weight = '0;
    end else if (side_q[12].ref_clipped) begin
      alt_weight = WeightOne;
    end else begin
      alt_weight = raw_weight;
    end
  end

  logic [WEIGHT_W-1:0] alt_weight_s13;
  logic [WEIGHT_W-1:0] ref_weight_s13;

  always_ff @(posedge clk_i) begin
    if (valid_q[12]) begin
      alt_weight_s13 <= alt_weight;
      ref_weight_s13 <= ref_weight;
    end
  end

  // weighted values
  logic signed [CONTRIB_W-1:0] alt_product;
  logic signed [CONTRIB_W-1:0] ref_product;

  always_comb begin
    if (alt_weight_s13[8]) begin
      alt_product = CONTRIB_W'(alt_value_q[13]) <<< 8;
    end else begin
      alt_product = CONTRIB_W'(alt_value_q[13] * $signed({1'b0, alt_weight_s13[7:0]}));
    end
    ref_product = ref_weight_s13[8] ? (CONTRIB_W'(ref_value_q[13]) <<< 8) : '0;
  end

  logic signed [CONTRIB_W-1:0] alt_product_s14;
  logic signed [CONTRIB_W-1:0] ref_product_s14;
  logic [WEIGHT_W-1:0] alt_weight_s14;
  logic [WEIGHT_W-1:0] ref_weight_s14;
  logic signed [SCALED_W-1:0] ref_value_s14;
  logic signed [SCALED_W-1:0] alt_value_s14;
  logic first_pass_s14;
  logic ref_best_s14;
  logic alt_best_s14;
  logic ref_clipped_s14;

  always_ff @(posedge clk_i) begin
    if (valid_q[13]) begin
      first_pass_s14  <= side_q[13].first_pass;
      ref_best_s14    <= side_q[13].ref_best;
      alt_best_s14    <= side_q[13].alt_best;
      ref_clipped_s14 <= side_q[13].ref_clipped;
      alt_product_s14 <= alt_product;
      ref_product_s14 <= ref_product;
      alt_weight_s14  <= alt_weight_s13;
      ref_weight_s14  <= ref_weight_s13;
      ref_value_s14   <= ref_value_q[13];
      alt_value_s14   <= alt_value_q[13];
    end
  end

  // contribution to the accumulator
  tcn_contrib_t contrib;

  always_comb begin
    contrib.sum  = ACC_W'(alt_product_s14);
    contrib.wsum = WSUM_W'(alt_weight_s14);
    if (first_pass_s14) begin
      contrib.sum  = contrib.sum + ACC_W'(ref_product_s14);
      contrib.wsum = contrib.wsum + WSUM_W'(ref_weight_s14);
    end
    contrib.fallback_valid = alt_best_s14 || (first_pass_s14 && ref_best_s14);
    contrib.fallback = (first_pass_s14 && ref_best_s14) ? ref_value_s14 : alt_value_s14;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[14]) begin
      contrib_o     <= contrib;
      alt_weight_o  <= alt_weight_s14;
      ref_clipped_o <= ref_clipped_s14;
    end
  end

endmodule
