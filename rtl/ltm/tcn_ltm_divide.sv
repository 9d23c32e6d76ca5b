module tcn_ltm_divide
  import tcn_ltm_pkg::*;
#(
    parameter int unsigned QUOTIENT_W = WEIGHTED_SUM_W - 7
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    input  logic                             in_valid_i,
    input  logic signed [WEIGHTED_SUM_W-1:0] sum_i,
    input  logic        [  WEIGHT_SUM_W-1:0] weight_i,
    output logic                             out_valid_o,
    output logic signed [    QUOTIENT_W-1:0] quotient_o
);

  localparam int unsigned Stages = 14;
  localparam int unsigned SumW = WEIGHTED_SUM_W;
  localparam int unsigned WeightW = WEIGHT_SUM_W;
  localparam int unsigned NumW = SumW + 2;
  localparam int unsigned MagW = SumW + 1;
  localparam int unsigned MinLead = 8;
  localparam int unsigned MaxShift = WeightW - 1 - MinLead;
  localparam int unsigned ShiftW = $clog2(MaxShift + 1);
  localparam int unsigned DenW = WeightW + 1;
  localparam int unsigned NormW = MagW + MaxShift;
  localparam int unsigned RecipW = 16;
  localparam int unsigned RecipIndexW = 8;
  localparam int unsigned ProbeW = DenW + RecipW;
  localparam int unsigned ProbeOne = DenW + RecipW - 1;
  localparam int unsigned ErrorDrop = DenW - 10;
  localparam int unsigned ErrorW = 18;
  localparam int unsigned AdjustW = RecipW + 1 + ErrorW;
  localparam int unsigned AdjustDrop = 17;
  localparam int unsigned InvW = 24;
  localparam int unsigned HalfW = InvW / 2;
  localparam int unsigned HeadW = 24;
  localparam int unsigned HeadProductW = HeadW + HalfW;
  localparam int unsigned QuotW = NormW - DenW + 1;
  localparam int unsigned QuotHalfW = QuotW / 2;
  localparam int unsigned QuotDrop = InvW + HeadW - 1 + DenW - NormW;

  // the first estimate falls short by less than 67,100, so its remainder stays below 2^38 and
  // the step taken from it below 2^17. both bounds follow from the worst reciprocal error over
  // every normalized divisor, 3.85e-6.
  localparam int unsigned RemW = 38;
  localparam int unsigned RemHeadW = 22;
  localparam int unsigned RemDrop = RemW - RemHeadW;
  localparam int unsigned RemProductW = RemHeadW + HalfW;
  localparam int unsigned StepDrop = InvW - 1 + DenW - RemDrop;
  localparam int unsigned StepW = 17;
  localparam int unsigned ResidueW = DenW + 1;

  logic [Stages:1] valid_q;

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[Stages];

  // numerator 2S + W, complemented when negative along with its quotient
  logic signed [NumW-1:0] numerator;
  logic [ShiftW-1:0] shift;

  assign numerator = (NumW'(sum_i) <<< 1) + $signed(NumW'(weight_i));

  always_comb begin
    shift = ShiftW'(MaxShift);
    for (int b = MinLead; b < WeightW; b++) begin
      if (weight_i[b]) begin
        shift = ShiftW'(WeightW - 1 - b);
      end
    end
  end

  logic [MagW-1:0] magnitude_s1;
  logic negative_s1;
  logic [ShiftW-1:0] shift_s1;
  logic [DenW-1:0] divisor_s1;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      negative_s1  <= numerator[NumW-1];
      magnitude_s1 <= numerator[MagW-1:0] ^ {MagW{numerator[NumW-1]}};
      shift_s1     <= shift;
      divisor_s1   <= {weight_i, 1'b0};
    end
  end

  // normalize and look up the reciprocal seed
  logic [  DenW-1:0] divisor_norm;
  logic [RecipW-1:0] seed;

  assign divisor_norm = divisor_s1 << shift_s1;

  tcn_recip_table u_recip_table (
      .index_i(divisor_norm[DenW-2-:RecipIndexW]),
      .value_o(seed)
  );

  logic negative_s2;
  logic [NormW-1:0] magnitude_s2;
  logic [DenW-1:0] divisor_s2;
  logic [RecipW-1:0] seed_s2;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      negative_s2  <= negative_s1;
      magnitude_s2 <= NormW'(magnitude_s1) << shift_s1;
      divisor_s2   <= divisor_norm;
      seed_s2      <= seed;
    end
  end

  // newton step on the seed
  logic negative_s3;
  logic [NormW-1:0] magnitude_s3;
  logic [DenW-1:0] divisor_s3;
  logic [RecipW-1:0] seed_s3;
  logic [ProbeW-1:0] probe_s3;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      negative_s3  <= negative_s2;
      magnitude_s3 <= magnitude_s2;
      divisor_s3   <= divisor_s2;
      seed_s3      <= seed_s2;
      probe_s3     <= divisor_s2 * seed_s2;
    end
  end

  logic signed [ProbeW:0] miss;

  assign miss = $signed({1'b0, ProbeW'(1) << ProbeOne}) - $signed({1'b0, probe_s3});

  logic negative_s4;
  logic [NormW-1:0] magnitude_s4;
  logic [DenW-1:0] divisor_s4;
  logic [RecipW-1:0] seed_s4;
  logic signed [ErrorW-1:0] error_s4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      negative_s4  <= negative_s3;
      magnitude_s4 <= magnitude_s3;
      divisor_s4   <= divisor_s3;
      seed_s4      <= seed_s3;
      error_s4     <= ErrorW'(miss >>> ErrorDrop);
    end
  end

  logic negative_s5;
  logic [NormW-1:0] magnitude_s5;
  logic [DenW-1:0] divisor_s5;
  logic [RecipW-1:0] seed_s5;
  logic signed [AdjustW-1:0] adjust_s5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      negative_s5  <= negative_s4;
      magnitude_s5 <= magnitude_s4;
      divisor_s5   <= divisor_s4;
      seed_s5      <= seed_s4;
      adjust_s5    <= $signed({1'b0, seed_s4}) * error_s4;
    end
  end

  // the refined reciprocal never exceeds 2^44 / divisor, so every estimate below is low
  logic negative_s6;
  logic [NormW-1:0] magnitude_s6;
  logic [DenW-1:0] divisor_s6;
  logic [InvW-1:0] inverse_s6;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      negative_s6  <= negative_s5;
      magnitude_s6 <= magnitude_s5;
      divisor_s6   <= divisor_s5;
      inverse_s6   <= InvW'({seed_s5, 8'b0}) + InvW'(adjust_s5 >>> AdjustDrop);
    end
  end

  // quotient estimate from the top of the numerator
  logic negative_s7;
  logic [RemW-1:0] magnitude_s7;
  logic [DenW-1:0] divisor_s7;
  logic [InvW-1:0] inverse_s7;
  logic [HeadProductW-1:0] head_upper_s7;
  logic [HeadProductW-1:0] head_lower_s7;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      negative_s7   <= negative_s6;
      magnitude_s7  <= magnitude_s6[RemW-1:0];
      divisor_s7    <= divisor_s6;
      inverse_s7    <= inverse_s6;
      head_upper_s7 <= magnitude_s6[NormW-1-:HeadW] * inverse_s6[InvW-1-:HalfW];
      head_lower_s7 <= magnitude_s6[NormW-1-:HeadW] * inverse_s6[HalfW-1:0];
    end
  end

  logic negative_s8;
  logic [RemW-1:0] magnitude_s8;
  logic [DenW-1:0] divisor_s8;
  logic [InvW-1:0] inverse_s8;
  logic [QuotW-1:0] estimate_s8;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      negative_s8 <= negative_s7;
      magnitude_s8 <= magnitude_s7;
      divisor_s8 <= divisor_s7;
      inverse_s8 <= inverse_s7;
      estimate_s8  <= QuotW'(({head_upper_s7, HalfW'(0)} + (HeadProductW + HalfW)'(head_lower_s7)) >>
                             QuotDrop);
    end
  end

  // remainder of the estimate
  logic negative_s9;
  logic [RemW-1:0] magnitude_s9;
  logic [DenW-1:0] divisor_s9;
  logic [InvW-1:0] inverse_s9;
  logic [QuotW-1:0] estimate_s9;
  logic [RemW-QuotHalfW-1:0] back_upper_s9;
  logic [RemW-1:0] back_lower_s9;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      negative_s9   <= negative_s8;
      magnitude_s9  <= magnitude_s8;
      divisor_s9    <= divisor_s8;
      inverse_s9    <= inverse_s8;
      estimate_s9   <= estimate_s8;
      back_upper_s9 <= (RemW - QuotHalfW)'(estimate_s8[QuotW-1-:QuotHalfW] * divisor_s8);
      back_lower_s9 <= RemW'(estimate_s8[QuotHalfW-1:0] * divisor_s8);
    end
  end

  logic negative_s10;
  logic [DenW-1:0] divisor_s10;
  logic [InvW-1:0] inverse_s10;
  logic [QuotW-1:0] estimate_s10;
  logic [RemW-1:0] remainder_s10;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      negative_s10  <= negative_s9;
      divisor_s10   <= divisor_s9;
      inverse_s10   <= inverse_s9;
      estimate_s10  <= estimate_s9;
      remainder_s10 <= magnitude_s9 - {back_upper_s9, QuotHalfW'(0)} - back_lower_s9;
    end
  end

  // second estimate from the remainder
  logic negative_s11;
  logic [DenW-1:0] divisor_s11;
  logic [QuotW-1:0] estimate_s11;
  logic [ResidueW-1:0] remainder_s11;
  logic [RemProductW-1:0] rem_upper_s11;
  logic [RemProductW-1:0] rem_lower_s11;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      negative_s11  <= negative_s10;
      divisor_s11   <= divisor_s10;
      estimate_s11  <= estimate_s10;
      remainder_s11 <= remainder_s10[ResidueW-1:0];
      rem_upper_s11 <= remainder_s10[RemW-1-:RemHeadW] * inverse_s10[InvW-1-:HalfW];
      rem_lower_s11 <= remainder_s10[RemW-1-:RemHeadW] * inverse_s10[HalfW-1:0];
    end
  end

  logic negative_s12;
  logic [DenW-1:0] divisor_s12;
  logic [QuotW-1:0] estimate_s12;
  logic [ResidueW-1:0] remainder_s12;
  logic [StepW-1:0] step_s12;

  always_ff @(posedge clk_i) begin
    if (valid_q[11]) begin
      negative_s12 <= negative_s11;
      divisor_s12 <= divisor_s11;
      estimate_s12 <= estimate_s11;
      remainder_s12 <= remainder_s11;
      step_s12      <= StepW'(({rem_upper_s11, HalfW'(0)} + (RemProductW + HalfW)'(rem_lower_s11)) >>
                              StepDrop);
    end
  end

  // the last remainder lies in 0 to twice the divisor, so it needs its low bits only
  logic negative_s13;
  logic [DenW-1:0] divisor_s13;
  logic [QuotW-1:0] estimate_s13;
  logic [QuotW-1:0] estimate_up_s13;
  logic [ResidueW-1:0] remainder_s13;
  logic [ResidueW-1:0] taken_s13;

  always_ff @(posedge clk_i) begin
    if (valid_q[12]) begin
      negative_s13    <= negative_s12;
      divisor_s13     <= divisor_s12;
      estimate_s13    <= estimate_s12 + QuotW'(step_s12);
      estimate_up_s13 <= estimate_s12 + QuotW'(step_s12) + 1'b1;
      remainder_s13   <= remainder_s12;
      taken_s13       <= ResidueW'(step_s12 * divisor_s12);
    end
  end

  // final correction and sign
  logic [ResidueW-1:0] residue;
  logic [QuotW-1:0] quotient;

  always_comb begin
    residue  = remainder_s13 - taken_s13;
    quotient = (residue >= ResidueW'(divisor_s13)) ? estimate_up_s13 : estimate_s13;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[13]) begin
      quotient_o <= QUOTIENT_W'({1'b0, quotient} ^ {(QuotW + 1) {negative_s13}});
    end
  end

endmodule
