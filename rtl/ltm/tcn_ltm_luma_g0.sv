module tcn_ltm_luma_g0
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [       1:0]                    bayer_i,
    input logic [COLORS-1:0][LUMA_WEIGHT_W-1:0] weight_i,
    input logic [ RAW_W-1:0]                    pedestal_i,
    input logic [ RAW_W-1:0]                    clip_level_i,

    input logic                  in_valid_i,
    input logic [3:0][RAW_W-1:0] in_px_i,
    input logic                  in_last_i,

    output logic           out_valid_o,
    output logic [G_W-1:0] out_g0_o,
    output logic           out_clip_o,
    output logic           out_last_o
);

  localparam int unsigned ProductW = RAW_W + LUMA_WEIGHT_W;
  localparam int unsigned LumaW = ProductW + 2;
  localparam int unsigned LeadW = $clog2(LumaW);
  localparam int unsigned MantissaW = 14;
  localparam int unsigned IndexW = 6;
  localparam int unsigned FracW = MantissaW - IndexW;
  localparam int unsigned TableW = 12;
  localparam int unsigned StepW = TableW + FracW;
  localparam int unsigned FloorLead = 8;
  localparam logic [LumaW-1:0] Floor = LumaW'(1 << FloorLead);
  localparam logic [StepW-1:0] Round = StepW'(1 << (FracW - 1));

  // stage valids
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else if (flush_i) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s1 <= in_valid_i;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  // pedestal, weights and clip
  logic [3:0][        RAW_W-1:0] level_s1;
  logic [3:0][LUMA_WEIGHT_W-1:0] weight_s1;
  logic                          clip_s1;
  logic                          last_s1;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int c = 0; c < 4; c++) begin
        level_s1[c]  <= (in_px_i[c] > pedestal_i) ? in_px_i[c] - pedestal_i : '0;
        // the color at position c is c xor bayer in weight order
        weight_s1[c] <= weight_i[2'(c)^bayer_i];
      end
      clip_s1  <= (in_px_i[0] >= clip_level_i) || (in_px_i[1] >= clip_level_i) ||
          (in_px_i[2] >= clip_level_i) || (in_px_i[3] >= clip_level_i);
      last_s1 <= in_last_i;
    end
  end

  // weighted levels
  logic [3:0][ProductW-1:0] product_s2;
  logic                     clip_s2;
  logic                     last_s2;

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      for (int c = 0; c < 4; c++) begin
        product_s2[c] <= ProductW'(level_s1[c]) * ProductW'(weight_s1[c]);
      end
      clip_s2 <= clip_s1;
      last_s2 <= last_s1;
    end
  end

  // quad luma
  logic [LumaW-1:0] luma_s3;
  logic             clip_s3;
  logic             last_s3;

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      luma_s3  <= (LumaW'(product_s2[0]) + LumaW'(product_s2[1])) +
          (LumaW'(product_s2[2]) + LumaW'(product_s2[3]));
      clip_s3 <= clip_s2;
      last_s3 <= last_s2;
    end
  end

  // leading one and mantissa
  logic [    LumaW-1:0] floored;
  logic [    LeadW-1:0] lead;
  logic [    LumaW-1:0] aligned;
  logic [MantissaW-1:0] mantissa;

  assign floored = (luma_s3 < Floor) ? Floor : luma_s3;

  always_comb begin
    lead = LeadW'(FloorLead);
    for (int b = FloorLead + 1; b < LumaW; b++) begin
      if (floored[b]) begin
        lead = LeadW'(b);
      end
    end
  end

  assign aligned  = floored << (LeadW'(LumaW - 1) - lead);
  assign mantissa = MantissaW'(aligned >> (LumaW - 1 - MantissaW));

  logic [ LeadW-1:0] octave_s4;
  logic [IndexW-1:0] index_s4;
  logic [ FracW-1:0] frac_s4;
  logic              clip_s4;
  logic              last_s4;

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      octave_s4 <= lead - LeadW'(FloorLead);
      index_s4  <= mantissa[MantissaW-1-:IndexW];
      frac_s4   <= mantissa[FracW-1:0];
      clip_s4   <= clip_s3;
      last_s4   <= last_s3;
    end
  end

  // table lookup; the lower point is below 2048 for every index used, so it fits the fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TableW-1:0] table_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TableW-1:0] table_high;

  tcn_ltm_log2_table u_table_low (
      .index_i({1'b0, index_s4}),
      .value_o(table_low)
  );

  tcn_ltm_log2_table u_table_high (
      .index_i({1'b0, index_s4} + 7'd1),
      .value_o(table_high)
  );

  logic [ LeadW-1:0] octave_s5;
  logic [G_FRAC-1:0] base_s5;
  logic [TableW-1:0] step_s5;
  logic [ FracW-1:0] frac_s5;
  logic              clip_s5;
  logic              last_s5;

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      octave_s5 <= octave_s4;
      base_s5   <= table_low[G_FRAC-1:0];
      step_s5   <= table_high - table_low;
      frac_s5   <= frac_s4;
      clip_s5   <= clip_s4;
      last_s5   <= last_s4;
    end
  end

  // interpolation
  logic [ LeadW-1:0] octave_s6;
  logic [G_FRAC-1:0] base_s6;
  logic [ StepW-1:0] slope_s6;
  logic              clip_s6;
  logic              last_s6;

  always_ff @(posedge clk_i) begin
    if (valid_s5) begin
      octave_s6 <= octave_s5;
      base_s6   <= base_s5;
      slope_s6  <= StepW'(step_s5) * StepW'(frac_s5);
      clip_s6   <= clip_s5;
      last_s6   <= last_s5;
    end
  end

  // g0
  logic [  G_W-1:0] whole;
  logic [StepW-1:0] slope_rounded;
  logic [  G_W-1:0] g0_s7;
  logic             clip_s7;
  logic             last_s7;

  assign whole         = G_W'({octave_s6, base_s6});
  assign slope_rounded = slope_s6 + Round;

  always_ff @(posedge clk_i) begin
    if (valid_s6) begin
      g0_s7   <= whole + G_W'(slope_rounded >> FracW);
      clip_s7 <= clip_s6;
      last_s7 <= last_s6;
    end
  end

  assign out_valid_o = valid_s7;
  assign out_g0_o    = g0_s7;
  assign out_clip_o  = clip_s7;
  assign out_last_o  = last_s7;

endmodule
