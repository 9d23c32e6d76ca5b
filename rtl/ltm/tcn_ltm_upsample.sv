module tcn_ltm_upsample
  import tcn_ltm_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        flush_i,
    input  logic                                        in_valid_i,
    input  logic        [         G_W-1:0]              fine_g_i,
    input  logic        [        TAPS-1:0]              tap_valid_i,
    input  logic        [        TAPS-1:0][    G_W-1:0] tap_g_i,
    input  logic signed [        TAPS-1:0][    E_W-1:0] tap_e_i,
    input  logic        [RANGE_POINTS-1:0][RANGE_W-1:0] range_i,
    output logic                                        out_valid_o,
    output logic signed [         E_W-1:0]              value_o
);

  localparam int unsigned Stages = 10;
  localparam int unsigned StepBits = 9;
  localparam int unsigned IndexW = $clog2(RANGE_POINTS);
  localparam int unsigned SlopeW = RANGE_W + 1;
  localparam int unsigned SlopeProductW = SlopeW + StepBits;
  localparam int unsigned WeightFrac = 8;
  localparam int unsigned SlopeDrop = StepBits - WeightFrac;
  localparam int unsigned ProductW = RANGE_WEIGHT_W + E_W;
  localparam int unsigned Level1 = (TAPS + 1) / 2;
  localparam int unsigned Level2 = (Level1 + 1) / 2;
  localparam int unsigned Level3 = (Level2 + 1) / 2;
  localparam logic [IndexW-1:0] LastIndex = IndexW'(RANGE_POINTS - 1);
  localparam logic signed [SlopeProductW-1:0] SlopeHalf = SlopeProductW'(1 << (SlopeDrop - 1));

  typedef struct packed {
    logic valid;
    logic [IndexW-1:0] index;
    logic last;
    logic [StepBits-1:0] step;
    logic signed [E_W-1:0] e;
  } distance_t;

  typedef struct packed {
    logic valid;
    logic [RANGE_W-1:0] low;
    logic signed [SlopeW-1:0] slope;
    logic [StepBits-1:0] step;
    logic signed [E_W-1:0] e;
  } segment_t;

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

  // input registers
  logic [G_W-1:0] fine_g_s1;
  logic [TAPS-1:0] tap_valid_s1;
  logic [TAPS-1:0][G_W-1:0] tap_g_s1;
  logic signed [TAPS-1:0][E_W-1:0] tap_e_s1;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      fine_g_s1    <= fine_g_i;
      tap_valid_s1 <= tap_valid_i;
      tap_g_s1     <= tap_g_i;
      tap_e_s1     <= tap_e_i;
    end
  end

  // guide distance, split into table index and step
  distance_t [TAPS-1:0] distance;

  always_comb begin
    for (int t = 0; t < TAPS; t++) begin
      logic [  G_W:0] diff;
      logic [G_W-1:0] magnitude;
      diff = {1'b0, fine_g_s1} - {1'b0, tap_g_s1[t]};
      magnitude = diff[G_W] ? G_W'(-diff) : diff[G_W-1:0];
      distance[t].valid = tap_valid_s1[t];
      distance[t].last = (magnitude[G_W-1:StepBits] >= (G_W - StepBits)'(LastIndex));
      distance[t].index = distance[t].last ? LastIndex : magnitude[StepBits+:IndexW];
      distance[t].step = magnitude[StepBits-1:0];
      distance[t].e = tap_e_s1[t];
    end
  end

  distance_t [TAPS-1:0] distance_s2;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      distance_s2 <= distance;
    end
  end

  // table segment, with entries of zero read as one
  logic [RANGE_POINTS-1:0][RANGE_W-1:0] range_floor;
  segment_t [TAPS-1:0] segment;

  always_comb begin
    for (int i = 0; i < RANGE_POINTS; i++) begin
      range_floor[i] = (range_i[i] == '0) ? RANGE_W'(1) : range_i[i];
    end
    for (int t = 0; t < TAPS; t++) begin
      logic [RANGE_W-1:0] high;
      segment[t].valid = distance_s2[t].valid;
      segment[t].low = range_floor[distance_s2[t].index];
      high = distance_s2[t].last ? segment[t].low : range_floor[distance_s2[t].index+1'b1];
      segment[t].slope = $signed({1'b0, high}) - $signed({1'b0, segment[t].low});
      segment[t].step = distance_s2[t].step;
      segment[t].e = distance_s2[t].e;
    end
  end

  segment_t [TAPS-1:0] segment_s3;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      segment_s3 <= segment;
    end
  end

  // range weight slope over the step, then the weight, zero for an unused tap
  logic [TAPS-1:0] used_s4;
  logic [TAPS-1:0][RANGE_W-1:0] low_s4;
  logic signed [TAPS-1:0][SlopeProductW-1:0] rise_s4;
  logic signed [TAPS-1:0][E_W-1:0] e_s4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int t = 0; t < TAPS; t++) begin
        used_s4[t] <= segment_s3[t].valid;
        low_s4[t]  <= segment_s3[t].low;
        rise_s4[t] <= $signed(segment_s3[t].slope) * $signed({1'b0, segment_s3[t].step});
        e_s4[t]    <= segment_s3[t].e;
      end
    end
  end

  logic [TAPS-1:0][RANGE_WEIGHT_W-1:0] weight;

  always_comb begin
    for (int t = 0; t < TAPS; t++) begin
      if (used_s4[t]) begin
        weight[t] = {low_s4[t], WeightFrac'(0)} +
            RANGE_WEIGHT_W'(($signed(rise_s4[t]) + SlopeHalf) >>> SlopeDrop);
      end else begin
        weight[t] = '0;
      end
    end
  end

  logic [TAPS-1:0][RANGE_WEIGHT_W-1:0] weight_s5;
  logic signed [TAPS-1:0][E_W-1:0] e_s5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      weight_s5 <= weight;
      e_s5      <= e_s4;
    end
  end

  // weighted values
  logic [TAPS-1:0][RANGE_WEIGHT_W-1:0] weight_s6;
  logic signed [TAPS-1:0][ProductW-1:0] product_s6;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      weight_s6 <= weight_s5;
      for (int t = 0; t < TAPS; t++) begin
        product_s6[t] <= $signed({1'b0, weight_s5[t]}) * $signed(e_s5[t]);
      end
    end
  end

  // adder trees, one level per stage
  logic [Level1-1:0][RANGE_WEIGHT_W:0] weight_s7;
  logic signed [Level1-1:0][ProductW:0] product_s7;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      for (int i = 0; i < Level1; i++) begin
        if (2 * i + 1 < TAPS) begin
          weight_s7[i]  <= (RANGE_WEIGHT_W + 1)'(weight_s6[2*i]) + weight_s6[2*i+1];
          product_s7[i] <= (ProductW + 1)'($signed(product_s6[2*i])) + $signed(product_s6[2*i+1]);
        end else begin
          weight_s7[i]  <= (RANGE_WEIGHT_W + 1)'(weight_s6[2*i]);
          product_s7[i] <= (ProductW + 1)'($signed(product_s6[2*i]));
        end
      end
    end
  end

  logic [Level2-1:0][RANGE_WEIGHT_W+1:0] weight_s8;
  logic signed [Level2-1:0][ProductW+1:0] product_s8;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      for (int i = 0; i < Level2; i++) begin
        if (2 * i + 1 < Level1) begin
          weight_s8[i]  <= (RANGE_WEIGHT_W + 2)'(weight_s7[2*i]) + weight_s7[2*i+1];
          product_s8[i] <= (ProductW + 2)'($signed(product_s7[2*i])) + $signed(product_s7[2*i+1]);
        end else begin
          weight_s8[i]  <= (RANGE_WEIGHT_W + 2)'(weight_s7[2*i]);
          product_s8[i] <= (ProductW + 2)'($signed(product_s7[2*i]));
        end
      end
    end
  end

  logic [Level3-1:0][RANGE_WEIGHT_W+2:0] weight_s9;
  logic signed [Level3-1:0][ProductW+2:0] product_s9;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      for (int i = 0; i < Level3; i++) begin
        if (2 * i + 1 < Level2) begin
          weight_s9[i]  <= (RANGE_WEIGHT_W + 3)'(weight_s8[2*i]) + weight_s8[2*i+1];
          product_s9[i] <= (ProductW + 3)'($signed(product_s8[2*i])) + $signed(product_s8[2*i+1]);
        end else begin
          weight_s9[i]  <= (RANGE_WEIGHT_W + 3)'(weight_s8[2*i]);
          product_s9[i] <= (ProductW + 3)'($signed(product_s8[2*i]));
        end
      end
    end
  end

  logic [WEIGHT_SUM_W-1:0] weight_sum_s10;
  logic signed [WEIGHTED_SUM_W-1:0] sum_s10;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      weight_sum_s10 <= WEIGHT_SUM_W'(weight_s9[0]) + WEIGHT_SUM_W'(weight_s9[1]);
      sum_s10 <= WEIGHTED_SUM_W'($signed(product_s9[0])) + WEIGHTED_SUM_W'($signed(product_s9[1]));
    end
  end

  // rounded quotient
  tcn_ltm_divide #(
      .QUOTIENT_W(E_W)
  ) u_divide (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (valid_q[Stages]),
      .sum_i      (sum_s10),
      .weight_i   (weight_sum_s10),
      .out_valid_o(out_valid_o),
      .quotient_o (value_o)
  );

endmodule
