module tcn_ltm_recon_detail
  import tcn_ltm_pkg::*;
  import tcn_ltm_recon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [DETAIL_POINTS-1:0][POINT_W-1:0] curve_i,

    input logic                               in_valid_i,
    input tcn_ltm_recon_side_t                in_side_i,
    input logic                [3:0][G_W-1:0] in_plain_g_i,

    output logic                out_valid_o,
    output tcn_ltm_recon_corr_t out_corr_o
);

  localparam int unsigned Stages = 6;
  localparam int unsigned MagnitudeW = DETAIL_W - 1;
  localparam int unsigned StepBits = G_FRAC;
  localparam int unsigned IndexW = $clog2(DETAIL_POINTS);
  localparam int unsigned SlopeW = POINT_W + 1;
  localparam int unsigned RiseW = SlopeW + MagnitudeW;
  localparam int unsigned CurveW = POINT_W + 11;
  localparam int unsigned Shift = E_FRAC - 13;
  localparam logic [IndexW-1:0] LastIndex = IndexW'(DETAIL_POINTS - 1);
  localparam int unsigned RiseDrop = StepBits - 2;
  localparam logic signed [RiseW-1:0] RiseHalf = RiseW'(1 << (RiseDrop - 1));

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

  // plain upsample, four coarse samples
  tcn_ltm_recon_side_t side_s1;
  logic [U4_W-1:0] plain_s1;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      side_s1 <= in_side_i;
      plain_s1 <= (U4_W'(in_plain_g_i[0]) + U4_W'(in_plain_g_i[1])) +
          (U4_W'(in_plain_g_i[2]) + U4_W'(in_plain_g_i[3]));
    end
  end

  // detail band and its magnitude
  logic signed [DETAIL_W-1:0] band;

  assign band = $signed({1'b0, side_s1.fine_g, 2'b00}) - $signed({1'b0, plain_s1});

  tcn_ltm_recon_side_t side_s2;
  logic signed [DETAIL_W-1:0] band_s2;
  logic [MagnitudeW-1:0] magnitude_s2;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      side_s2      <= side_s1;
      band_s2      <= band;
      magnitude_s2 <= MagnitudeW'(band[DETAIL_W-1] ? -band : band);
    end
  end

  // curve segment, the last one extended past its end
  logic [MagnitudeW-StepBits-1:0] segment;
  logic last;
  logic [IndexW-1:0] index;
  logic [POINT_W-1:0] low;
  logic [POINT_W-1:0] high;
  logic [MagnitudeW-1:0] step;

  assign segment = magnitude_s2[MagnitudeW-1:StepBits];
  assign last = (segment >= (MagnitudeW - StepBits)'(LastIndex));
  assign index = last ? LastIndex : IndexW'(segment);
  assign low = (index == '0) ? '0 : curve_i[index-1'b1];
  assign high = curve_i[index];
  assign step = magnitude_s2 - MagnitudeW'({index, StepBits'(0)});

  tcn_ltm_recon_side_t side_s3;
  logic signed [DETAIL_W-1:0] band_s3;
  logic [POINT_W-1:0] low_s3;
  logic signed [SlopeW-1:0] slope_s3;
  logic [MagnitudeW-1:0] step_s3;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      side_s3  <= side_s2;
      band_s3  <= band_s2;
      low_s3   <= low;
      slope_s3 <= $signed({1'b0, high}) - $signed({1'b0, low});
      step_s3  <= step;
    end
  end

  tcn_ltm_recon_side_t side_s4;
  logic signed [DETAIL_W-1:0] band_s4;
  logic [POINT_W-1:0] low_s4;
  logic signed [RiseW-1:0] rise_s4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      side_s4 <= side_s3;
      band_s4 <= band_s3;
      low_s4  <= low_s3;
      rise_s4 <= slope_s3 * $signed({1'b0, step_s3});
    end
  end

  // curve value at four times the points, rounded as (rise + 2^8) >> 9, which equals
  // (4 rise + 2^10) >> 11
  tcn_ltm_recon_side_t side_s5;
  logic signed [DETAIL_W-1:0] band_s5;
  logic signed [CurveW-1:0] curve_s5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      side_s5 <= side_s4;
      band_s5 <= band_s4;
      curve_s5 <= CurveW'($signed(
          {1'b0, low_s4, 2'b00}
      )) + CurveW'((rise_s4 + RiseHalf) >>> RiseDrop);
    end
  end

  // odd symmetry and the correction (M - D) << 3
  logic signed [CurveW-1:0] mapped;

  assign mapped = band_s5[DETAIL_W-1] ? -curve_s5 : curve_s5;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      out_corr_o.side <= side_s5;
      out_corr_o.corr <= (CORR_W'(mapped) - CORR_W'(band_s5)) <<< Shift;
    end
  end

endmodule
