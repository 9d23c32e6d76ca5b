module tcn_merge_normalize
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     valid_i,
    input  logic signed [ ACC_W-1:0] sum_i,
    input  logic        [WSUM_W-1:0] wsum_i,
    output logic                     valid_o,
    output logic        [ OUT_W-1:0] value_o,
    output logic        [WSUM_W-1:0] wsum_o
);

  localparam int unsigned NumW = ACC_W + 1;
  localparam int unsigned ExpW = $clog2(WSUM_W);
  localparam int unsigned MantW = WSUM_W;
  localparam int unsigned ShiftedW = 25;
  localparam int unsigned InvW = 25;
  localparam int unsigned ErrW = 20;
  localparam int unsigned SplitW = 13;
  localparam int unsigned QuotW = OUT_W + 1;
  localparam int unsigned RemW = 20;
  localparam int unsigned CorrW = 4;
  localparam int unsigned Stages = NORM_LATENCY;
  localparam logic [OUT_W-1:0] OutMax = '1;
  localparam logic [28:0] InvOne = 29'd1 << 27;

  typedef struct packed {
    logic signed [NumW-1:0] num;
    logic [WSUM_W-1:0] wsum;
    logic [ExpW-1:0] exponent;
    logic [RECIP_W-1:0] recip;
    logic positive;
    logic wsum_zero;
    logic saturate;
    logic [OUT_W-1:0] fallback;
  } side_t;

  logic  [  Stages:1] valid_q;
  side_t [Stages-1:2] side_q;

  // stage valids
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

  // input registers
  logic signed [ACC_W-1:0] sum_s1;
  logic [WSUM_W-1:0] wsum_s1;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sum_s1  <= sum_i;
      wsum_s1 <= wsum_i;
    end
  end

  // rounding offset, fallback and weight sum normalization
  logic signed [NumW-1:0] fallback_round;
  logic [ExpW-1:0] lead_one;
  side_t side_s1;
  logic [MantW-1:0] mant_s1;

  always_comb begin
    lead_one = '0;
    for (int b = 0; b < WSUM_W; b++) begin
      if (wsum_s1[b]) begin
        lead_one = ExpW'(b);
      end
    end
  end

  always_comb begin
    fallback_round = (NumW'(sum_s1) + NumW'(8)) >>> 4;
    side_s1 = '0;
    side_s1.num = NumW'(sum_s1) + NumW'($signed({1'b0, wsum_s1, 3'b000}));
    side_s1.wsum = wsum_s1;
    side_s1.exponent = lead_one;
    side_s1.positive = (sum_s1 > 0);
    side_s1.wsum_zero = (wsum_s1 == '0);
    if (fallback_round < 0) begin
      side_s1.fallback = '0;
    end else if (fallback_round > $signed(NumW'(OutMax))) begin
      side_s1.fallback = OutMax;
    end else begin
      side_s1.fallback = OUT_W'(fallback_round);
    end
    mant_s1 = wsum_s1 << (ExpW'(MantW - 1) - lead_one);
  end

  logic [MantW-1:0] mant_s2;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      side_q[2] <= side_s1;
      mant_s2   <= mant_s1;
    end
  end

  // saturation test and reciprocal seed
  logic [RECIP_W-1:0] seed;
  logic [ShiftedW-1:0] shifted_s2;
  side_t side_s2;

  tcn_recip_table u_recip_table (
      .index_i(mant_s2[MantW-2-:8]),
      .value_o(seed)
  );

  always_comb begin
    side_s2 = side_q[2];
    side_s2.recip = seed;
    side_s2.saturate = (side_q[2].num >= $signed({1'b0, side_q[2].wsum, 24'b0}));
    shifted_s2 = ShiftedW'(side_q[2].num >> side_q[2].exponent);
  end

  logic [MantW-1:0] mant_s3;
  logic [ShiftedW-1:0] shifted_s3;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      side_q[3]  <= side_s2;
      mant_s3    <= mant_s2;
      shifted_s3 <= shifted_s2;
    end
  end

  // newton step: seed times mantissa
  logic [MantW+RECIP_W-1:0] check_s4;
  logic [ShiftedW-1:0] shifted_s4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      side_q[4]  <= side_q[3];
      check_s4   <= mant_s3 * side_q[3].recip;
      shifted_s4 <= shifted_s3;
    end
  end

  logic signed [ErrW-1:0] error_s5;
  logic [ShiftedW-1:0] shifted_s5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      side_q[5]  <= side_q[4];
      error_s5   <= ErrW'($signed(InvOne - {1'b0, check_s4}));
      shifted_s5 <= shifted_s4;
    end
  end

  // newton step: seed times error
  logic signed [RECIP_W+ErrW:0] adjust_s6;
  logic [ShiftedW-1:0] shifted_s6;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      side_q[6]  <= side_q[5];
      adjust_s6  <= $signed({1'b0, side_q[5].recip}) * error_s5;
      shifted_s6 <= shifted_s5;
    end
  end

  logic [InvW-1:0] inverse_s7;
  logic [ShiftedW-1:0] shifted_s7;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      side_q[7]  <= side_q[6];
      inverse_s7 <= InvW'($signed({1'b0, side_q[6].recip, 8'b0}) + (adjust_s6 >>> 19));
      shifted_s7 <= shifted_s6;
    end
  end

  // quotient estimate from four partial products
  logic [2*SplitW-1:0] high_high_s8;
  logic [2*SplitW-1:0] high_low_s8;
  logic [2*SplitW-1:0] low_high_s8;
  logic [2*SplitW-1:0] low_low_s8;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      side_q[8]    <= side_q[7];
      high_high_s8 <= shifted_s7[ShiftedW-1:SplitW] * inverse_s7[InvW-1:SplitW];
      high_low_s8  <= shifted_s7[ShiftedW-1:SplitW] * inverse_s7[SplitW-1:0];
      low_high_s8  <= shifted_s7[SplitW-1:0] * inverse_s7[InvW-1:SplitW];
      low_low_s8   <= shifted_s7[SplitW-1:0] * inverse_s7[SplitW-1:0];
    end
  end

  logic [2*SplitW-1:0] high_high_s9;
  logic [  2*SplitW:0] middle_s9;
  logic [2*SplitW-1:0] low_low_s9;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      side_q[9]    <= side_q[8];
      high_high_s9 <= high_high_s8;
      middle_s9    <= high_low_s8 + low_high_s8;
      low_low_s9   <= low_low_s8;
    end
  end

  logic [4*SplitW-1:0] product_s9;
  logic [QuotW-1:0] estimate_s10;

  assign product_s9 = ((4 * SplitW)'(high_high_s9) << (2 * SplitW)) +
                      ((4 * SplitW)'(middle_s9) << SplitW) + (4 * SplitW)'(low_low_s9);

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      side_q[10]   <= side_q[9];
      estimate_s10 <= QuotW'(product_s9 >> 28);
    end
  end

  // remainder of the estimate
  logic [WSUM_W+QuotW-1:0] back_s11;
  logic [QuotW-1:0] estimate_s11;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      side_q[11]   <= side_q[10];
      back_s11     <= side_q[10].wsum * estimate_s10;
      estimate_s11 <= estimate_s10;
    end
  end

  logic signed [RemW-1:0] remainder_s12;
  logic [QuotW-1:0] estimate_s12;

  always_ff @(posedge clk_i) begin
    if (valid_q[11]) begin
      side_q[12]    <= side_q[11];
      remainder_s12 <= RemW'(side_q[11].num - $signed({1'b0, back_s11, 4'b0}));
      estimate_s12  <= estimate_s11;
    end
  end

  // correction from the remainder
  logic signed [RemW+RECIP_W:0] scaled_s13;
  logic signed [RemW-1:0] remainder_s13;
  logic [QuotW-1:0] estimate_s13;

  always_ff @(posedge clk_i) begin
    if (valid_q[12]) begin
      side_q[13]    <= side_q[12];
      scaled_s13    <= remainder_s12 * $signed({1'b0, side_q[12].recip});
      remainder_s13 <= remainder_s12;
      estimate_s13  <= estimate_s12;
    end
  end

  logic signed [RemW+RECIP_W:0] step_s13;
  logic [CorrW-1:0] step_clamped_s13;

  always_comb begin
    step_s13 = scaled_s13 >>> (side_q[13].exponent + 5'd20);
    if (step_s13 < 0) begin
      step_clamped_s13 = '0;
    end else if (step_s13 > $signed((RemW + RECIP_W + 1)'({CorrW{1'b1}}))) begin
      step_clamped_s13 = '1;
    end else begin
      step_clamped_s13 = CorrW'(step_s13);
    end
  end

  logic [CorrW-1:0] step_s14;
  logic [QuotW:0] quotient_s14;
  logic signed [RemW-1:0] remainder_s14;

  always_ff @(posedge clk_i) begin
    if (valid_q[13]) begin
      side_q[14]    <= side_q[13];
      step_s14      <= step_clamped_s13;
      quotient_s14  <= (QuotW + 1)'(estimate_s13) + (QuotW + 1)'(step_clamped_s13);
      remainder_s14 <= remainder_s13;
    end
  end

  logic [CorrW+WSUM_W-1:0] taken_s15;
  logic [QuotW:0] quotient_s15;
  logic signed [RemW-1:0] remainder_s15;

  always_ff @(posedge clk_i) begin
    if (valid_q[14]) begin
      side_q[15]    <= side_q[14];
      taken_s15     <= step_s14 * side_q[14].wsum;
      quotient_s15  <= quotient_s14;
      remainder_s15 <= remainder_s14;
    end
  end

  // final compare
  logic signed [RemW+1:0] residue_s15;
  logic signed [RemW+1:0] divisor_s15;
  logic [QuotW:0] final_s15;

  always_comb begin
    residue_s15 = (RemW + 2)'(remainder_s15) - (RemW + 2)'($signed({2'b0, taken_s15, 4'b0}));
    divisor_s15 = (RemW + 2)'($signed({2'b0, side_q[15].wsum, 4'b0}));
    if (residue_s15 < 0) begin
      final_s15 = quotient_s15 - 1'b1;
    end else if (residue_s15 >= divisor_s15) begin
      final_s15 = quotient_s15 + 1'b1;
    end else begin
      final_s15 = quotient_s15;
    end
  end

  logic [QuotW:0] quotient_s16;

  always_ff @(posedge clk_i) begin
    if (valid_q[15]) begin
      side_q[16]   <= side_q[15];
      quotient_s16 <= final_s15;
    end
  end

  // select result
  logic [OUT_W-1:0] result_s16;

  always_comb begin
    if (side_q[16].wsum_zero) begin
      result_s16 = side_q[16].fallback;
    end else if (!side_q[16].positive) begin
      result_s16 = '0;
    end else if (side_q[16].saturate || quotient_s16 > (QuotW + 1)'(OutMax)) begin
      result_s16 = OutMax;
    end else begin
      result_s16 = OUT_W'(quotient_s16);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[16]) begin
      value_o <= result_s16;
      wsum_o  <= side_q[16].wsum;
    end
  end

endmodule
