module tcn_dn_filter
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic job_start_i,
    input logic job_denoise_i,

    input logic [STRENGTHS-1:0][7:0] strength_i,

    input logic                                   valid_i,
    input logic [       NEIGHBORS-1:0][OUT_W-1:0] taps_i,
    input logic [       NEIGHBORS-1:0]            included_i,
    input logic [           OUT_W-1:0]            center_i,
    input logic [STRENGTH_INDEX_W-1:0]            strength_index_i,
    input logic                                   last_i,

    output logic             valid_o,
    output logic [OUT_W-1:0] value_o,
    output logic             last_o,
    output logic             busy_o
);

  localparam int unsigned Stages = 9;
  localparam int unsigned Groups = NEIGHBORS / 4;
  localparam int unsigned GroupW = OUT_W + 2;
  localparam int unsigned HalfW = OUT_W + 4;
  localparam int unsigned SumW = OUT_W + 5;
  localparam int unsigned CountW = $clog2(TAPS * TAPS + 1);
  localparam int unsigned RecipW = 25;
  localparam int unsigned PartW = 16;
  localparam int unsigned SumHighW = SumW - PartW;
  localparam int unsigned RecipHighW = RecipW - PartW;
  localparam int unsigned CrossW = SumHighW + RecipHighW + PartW + 1;
  localparam int unsigned ProductW = SumW + RecipW;
  localparam int unsigned MeanW = OUT_W + 1;
  localparam int unsigned DeltaW = MeanW + 1;
  localparam int unsigned StepW = DeltaW + 9;
  localparam int unsigned ResultW = StepW + 1;

  // clear on a flush or on the start of a denoised job
  logic clear;

  assign clear = flush_i || (job_start_i && job_denoise_i);

  // round(2^24 / count)
  function automatic logic [RecipW-1:0] reciprocal(logic [CountW-1:0] count);
    unique case (count)
      5'd1: return 25'd16777216;
      5'd2: return 25'd8388608;
      5'd3: return 25'd5592405;
      5'd4: return 25'd4194304;
      5'd5: return 25'd3355443;
      5'd6: return 25'd2796203;
      5'd7: return 25'd2396745;
      5'd8: return 25'd2097152;
      5'd9: return 25'd1864135;
      5'd10: return 25'd1677722;
      5'd11: return 25'd1525201;
      5'd12: return 25'd1398101;
      5'd13: return 25'd1290555;
      5'd14: return 25'd1198373;
      5'd15: return 25'd1118481;
      5'd16: return 25'd1048576;
      5'd17: return 25'd986895;
      5'd18: return 25'd932068;
      5'd19: return 25'd883011;
      5'd20: return 25'd838861;
      5'd21: return 25'd798915;
      5'd22: return 25'd762601;
      5'd23: return 25'd729444;
      5'd24: return 25'd699051;
      default: return 25'd671089;
    endcase
  endfunction

  logic [Stages:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  // center, strength index and last travel with the pipeline
  logic [Stages:1][           OUT_W-1:0] center_q;
  logic [Stages:1][STRENGTH_INDEX_W-1:0] strength_index_q;
  logic [Stages:1]                       last_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      center_q[1]         <= center_i;
      strength_index_q[1] <= strength_index_i;
      last_q[1]           <= last_i;
    end
    for (int s = 2; s <= Stages; s++) begin
      if (valid_q[s-1]) begin
        center_q[s]         <= center_q[s-1];
        strength_index_q[s] <= strength_index_q[s-1];
        last_q[s]           <= last_q[s-1];
      end
    end
  end

  // groups of four taps and the count
  logic [Groups-1:0][GroupW-1:0] group_q;
  logic [CountW-1:0]             count_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int g = 0; g < Groups; g++) begin
        group_q[g] <= (GroupW'(taps_i[4*g]) + GroupW'(taps_i[4*g+1]))
                    + (GroupW'(taps_i[4*g+2]) + GroupW'(taps_i[4*g+3]));
      end
      count_q <= CountW'($countones(included_i)) + 1'b1;
    end
  end

  // two halves
  logic [ HalfW-1:0] first_half_q;
  logic [ HalfW-1:0] second_half_q;
  logic [CountW-1:0] half_count_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      first_half_q  <= (HalfW'(group_q[0]) + HalfW'(group_q[1]))
                     + (HalfW'(group_q[2]) + HalfW'(group_q[3]));
      second_half_q <= (HalfW'(group_q[4]) + HalfW'(group_q[5])) + HalfW'(center_q[1]);
      half_count_q <= count_q;
    end
  end

  // sum of the included taps and its reciprocal
  logic [  SumW-1:0] sum_q;
  logic [RecipW-1:0] recip_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      sum_q   <= SumW'(first_half_q) + SumW'(second_half_q);
      recip_q <= reciprocal(half_count_q);
    end
  end

  // sum * R25 as four partial products
  logic [            2*PartW-1:0] low_low_q;
  logic [   PartW+RecipHighW-1:0] low_high_q;
  logic [     SumHighW+PartW-1:0] high_low_q;
  logic [SumHighW+RecipHighW-1:0] high_high_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      low_low_q   <= sum_q[PartW-1:0] * recip_q[PartW-1:0];
      low_high_q  <= sum_q[PartW-1:0] * recip_q[RecipW-1:PartW];
      high_low_q  <= sum_q[SumW-1:PartW] * recip_q[PartW-1:0];
      high_high_q <= sum_q[SumW-1:PartW] * recip_q[RecipW-1:PartW];
    end
  end

  // cross terms and the rounding constant
  logic [CrossW-1:0] cross_q;
  logic [ 2*PartW:0] low_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      cross_q <= (CrossW'(low_high_q) + CrossW'(high_low_q)) + (CrossW'(high_high_q) << PartW);
      low_q   <= (2 * PartW + 1)'(low_low_q) + (2 * PartW + 1)'(1 << 23);
    end
  end

  // M
  logic [ProductW-1:0] product;
  logic [   MeanW-1:0] mean_q;

  assign product = ProductW'(low_q) + (ProductW'(cross_q) << PartW);

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      mean_q <= MeanW'(product >> 24);
    end
  end

  // M - u and the strength for this weight sum
  logic signed [DeltaW-1:0] delta_q;
  logic        [       7:0] strength_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      delta_q    <= $signed({1'b0, mean_q}) - $signed(DeltaW'(center_q[6]));
      strength_q <= strength_i[strength_index_q[6]];
    end
  end

  // S * (M - u)
  logic signed [StepW-1:0] step_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      step_q <= $signed({1'b0, strength_q}) * delta_q;
    end
  end

  // rounded step and clamp, where adding 128 before the floor shift equals adding bit 7 after it
  logic signed [ResultW-1:0] result;
  logic        [  OUT_W-1:0] value_q;

  assign result = $signed(
      ResultW'(center_q[8])
  ) + $signed(
      ResultW'(step_q >>> 8)
  ) + $signed(
      ResultW'(step_q[7])
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      if (result[ResultW-1]) begin
        value_q <= '0;
      end else if (result[ResultW-2:OUT_W] != '0) begin
        value_q <= '1;
      end else begin
        value_q <= OUT_W'(result);
      end
    end
  end

  assign valid_o = valid_q[Stages];
  assign value_o = value_q;
  assign last_o  = last_q[Stages];
  assign busy_o  = |valid_q;

endmodule
