module tcn_dn_filter
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // job settings
    input logic [          7:0]      threshold_i,
    input logic [STRENGTHS-1:0][7:0] strength_i,
    input logic [  NOISE_W-1:0]      noise_a_i,
    input logic [  NOISE_W-1:0]      noise_b_i,

    input logic                         valid_i,
    input logic [ OUT_W-1:0]            centre_i,
    input logic [WSUM_W-1:0]            wsum_i,
    input logic [       7:0][OUT_W-1:0] neighbour_i,
    input logic                         last_i,

    output logic              valid_o,
    output logic [ OUT_W-1:0] value_o,
    output logic [WSUM_W-1:0] wsum_o,
    output logic              last_o
);

  localparam int unsigned Stages = 12;
  localparam int unsigned Neighbours = 8;
  localparam int unsigned DiffW = 16;
  localparam int unsigned VarW = 25;
  localparam int unsigned ScaledVarW = VarW + 8;
  localparam int unsigned SumW = 24;
  localparam int unsigned HalfSumW = SumW / 2;
  localparam int unsigned RecipW = 25;
  localparam int unsigned CountW = 4;
  localparam int unsigned MeanW = 21;
  localparam int unsigned DeltaW = MeanW + 1;
  localparam int unsigned BlendW = DeltaW + 9;
  localparam int unsigned StrengthIndexW = $clog2(STRENGTHS);

  function automatic logic [RecipW-1:0] reciprocal(logic [CountW-1:0] count);
    unique case (count)
      4'd1: return 25'd16777216;
      4'd2: return 25'd8388608;
      4'd3: return 25'd5592405;
      4'd4: return 25'd4194304;
      4'd5: return 25'd3355443;
      4'd6: return 25'd2796203;
      4'd7: return 25'd2396745;
      4'd8: return 25'd2097152;
      default: return 25'd1864135;
    endcase
  endfunction

  logic [Stages:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  // centre and weight sum travel with the pipeline
  logic [Stages:1][ OUT_W-1:0] centre_q;
  logic [Stages:1][WSUM_W-1:0] wsum_q;
  logic [Stages:1]             last_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      centre_q[1] <= centre_i;
      wsum_q[1]   <= wsum_i;
      last_q[1]   <= last_i;
    end
    for (int s = 2; s <= Stages; s++) begin
      if (valid_q[s-1]) begin
        centre_q[s] <= centre_q[s-1];
        wsum_q[s]   <= wsum_q[s-1];
        last_q[s]   <= last_q[s-1];
      end
    end
  end

  // neighbours are needed until the sum
  logic [5:1][Neighbours-1:0][OUT_W-1:0] neighbour_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      neighbour_q[1] <= neighbour_i;
    end
    for (int s = 2; s <= 5; s++) begin
      if (valid_q[s-1]) begin
        neighbour_q[s] <= neighbour_q[s-1];
      end
    end
  end

  // stage 1: centre code and absolute differences
  logic [   NOISE_W-1:0]            code_q1;
  logic [   NOISE_W-1:0]            noise_a_q1;
  logic [   NOISE_W-1:0]            noise_b_q1;
  logic [   NOISE_W-1:0]            noise_b_q2;
  logic [Neighbours-1:0][DiffW-1:0] distance_q1;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      code_q1    <= DiffW'(centre_i >> 4);
      noise_a_q1 <= noise_a_i;
      noise_b_q1 <= noise_b_i;
      for (int n = 0; n < Neighbours; n++) begin
        distance_q1[n] <= (neighbour_i[n] >= centre_i) ? DiffW'((neighbour_i[n] - centre_i) >> 4)
                                                        : DiffW'((centre_i - neighbour_i[n]) >> 4);
      end
    end
  end

  // stage 2: A * cv and the squared differences
  logic [ 2*NOISE_W-1:0]              slope_q2;
  logic [Neighbours-1:0][2*DiffW-1:0] square_q2;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      slope_q2   <= noise_a_q1 * code_q1;
      noise_b_q2 <= noise_b_q1;
      for (int n = 0; n < Neighbours; n++) begin
        square_q2[n] <= distance_q1[n] * distance_q1[n];
      end
    end
  end

  // stage 3: variance
  logic [      VarW-1:0]              variance;
  logic [      VarW-1:0]              variance_q3;
  logic [Neighbours-1:0][2*DiffW-1:0] square_q3;

  assign variance = VarW'(slope_q2 >> 8) + VarW'(noise_b_q2);

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      variance_q3 <= (variance == '0) ? VarW'(1) : variance;
      square_q3   <= square_q2;
    end
  end

  // stage 4: H * var
  logic [ScaledVarW-1:0]              limit_q4;
  logic [Neighbours-1:0][2*DiffW-1:0] square_q4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      limit_q4  <= threshold_i * variance_q3;
      square_q4 <= square_q3;
    end
  end

  // stage 5: include test
  logic [Neighbours-1:0] include_q5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      for (int n = 0; n < Neighbours; n++) begin
        include_q5[n] <= ({square_q4[n], 4'b0000} < (2 * DiffW + 4)'(limit_q4));
      end
    end
  end

  // stage 6: partial sums and count
  logic [SumW-1:0] left_sum_q6;
  logic [SumW-1:0] right_sum_q6;
  logic [CountW-1:0] count_q6;

  logic [Neighbours-1:0][SumW-1:0] masked;

  always_comb begin
    for (int n = 0; n < Neighbours; n++) begin
      masked[n] = include_q5[n] ? SumW'(neighbour_q[5][n]) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      left_sum_q6  <= (masked[0] + masked[1]) + (masked[2] + masked[3]);
      right_sum_q6 <= (masked[4] + masked[5]) + (masked[6] + masked[7]);
      count_q6     <= CountW'($countones(include_q5)) + 1'b1;
    end
  end

  // stage 7: tap sum and its reciprocal
  logic [  SumW-1:0] sum_q7;
  logic [RecipW-1:0] recip_q7;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      sum_q7   <= left_sum_q6 + right_sum_q6 + SumW'(centre_q[6]);
      recip_q7 <= reciprocal(count_q6);
    end
  end

  // stage 8: sum * R9 as two partial products
  logic [HalfSumW+RecipW-1:0] low_product_q8;
  logic [HalfSumW+RecipW-1:0] high_product_q8;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      low_product_q8  <= sum_q7[HalfSumW-1:0] * recip_q7;
      high_product_q8 <= sum_q7[SumW-1:HalfSumW] * recip_q7;
    end
  end

  // stage 9: rounded mean
  localparam int unsigned ProductW = SumW + RecipW;
  logic [ProductW-1:0] product;
  logic [   MeanW-1:0] mean_q9;

  assign product = {high_product_q8, {HalfSumW{1'b0}}} + ProductW'(low_product_q8)
                 + ProductW'(1 << 23);

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      mean_q9 <= MeanW'(product >> 24);
    end
  end

  // stage 10: step toward the mean and the strength for this weight sum
  logic signed [        DeltaW-1:0] delta_q10;
  logic        [               7:0] strength_q10;
  logic        [StrengthIndexW-1:0] strength_index;

  assign strength_index = (wsum_q[9] >> 7) > WSUM_W'(STRENGTHS - 1)
                        ? StrengthIndexW'(STRENGTHS - 1) : StrengthIndexW'(wsum_q[9] >> 7);

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      delta_q10    <= $signed({1'b0, mean_q9}) - $signed(DeltaW'(centre_q[9]));
      strength_q10 <= strength_i[strength_index];
    end
  end

  // stage 11: S * (M - u)
  logic signed [BlendW-1:0] blend_q11;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      blend_q11 <= $signed({1'b0, strength_q10}) * delta_q10;
    end
  end

  // stage 12: rounded step and clamp
  localparam int unsigned ResultW = BlendW + 1;
  logic signed [ResultW-1:0] result;

  assign result = $signed(
      ResultW'(centre_q[11])
  ) + ($signed(
      ResultW'(blend_q11) + ResultW'(128)
  ) >>> 8);

  always_ff @(posedge clk_i) begin
    if (valid_q[11]) begin
      if (result < 0) begin
        value_o <= '0;
      end else if (result > $signed(ResultW'((1 << OUT_W) - 1))) begin
        value_o <= '1;
      end else begin
        value_o <= OUT_W'(result);
      end
    end
  end

  assign valid_o = valid_q[Stages];
  assign wsum_o  = wsum_q[Stages];
  assign last_o  = last_q[Stages];

endmodule
