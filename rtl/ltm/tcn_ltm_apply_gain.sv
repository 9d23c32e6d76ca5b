module tcn_ltm_apply_gain
  import tcn_ltm_pkg::*;
  import tcn_ltm_apply_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                          start_i,
    input logic                          active_i,
    input logic signed [ LOG_GAIN_W-1:0] gain_min_i,
    input logic signed [ LOG_GAIN_W-1:0] gain_max_i,
    input logic        [      RAW_W-1:0] in_pedestal_i,
    input logic        [  OUT_MAX_W-1:0] out_pedestal_i,
    input logic        [OUT_SHIFT_W-1:0] out_shift_i,
    input logic                          out_14_i,

    input  logic                          in_valid_i,
    output logic                          in_ready_o,
    input  logic signed         [E_W-1:0] value_i,
    input  tcn_ltm_apply_side_t           side_i,

    // a new chunk needs a free output buffer
    input  logic room_i,
    output logic claim_o,

    output logic                pair_valid_o,
    output tcn_ltm_apply_pair_t pair_o
);

  localparam int unsigned IndexW = 6;
  localparam int unsigned StepW = 5;
  localparam int unsigned TableW = EXP_TABLE_W;
  localparam int unsigned SlopeW = 10;
  localparam int unsigned ExponentW = LOG_GAIN_W - E1_FRAC;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned DiffW = RAW_W + 1;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = DiffW - LowW;
  localparam int unsigned LowProductW = LowW + MANTISSA_W;
  localparam int unsigned HighProductW = HighW + MANTISSA_W + 1;
  localparam int unsigned SumW = DiffW + MANTISSA_W + 1;
  localparam int unsigned ValueW = SumW + 1;

  // with the rounding half, every shift from 37 up gives zero, so larger shifts are cut to 37
  // and the sum keeps 38 bits
  localparam int unsigned MaxShift = SumW - 1;

  // intake, at most one quad every two cycles
  logic pop;
  logic pop_q;
  logic first_q;

  assign in_ready_o = active_i && !pop_q && (!first_q || room_i);
  assign pop        = in_valid_i && in_ready_o;
  assign claim_o    = pop && first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q   <= 1'b0;
      first_q <= 1'b1;
    end else if (flush_i || start_i) begin
      pop_q   <= 1'b0;
      first_q <= 1'b1;
    end else begin
      pop_q <= pop;
      if (pop) begin
        first_q <= side_i.chunk_last || side_i.x_last;
      end
    end
  end

  // stage 1: clamp; without a plane the taps are all zero, so the value is zero
  logic                                 valid_s1;
  logic signed         [LOG_GAIN_W-1:0] gain_s1;
  tcn_ltm_apply_side_t                  side_s1;

  always_ff @(posedge clk_i) begin
    if (pop) begin
      side_s1 <= side_i;
      if (value_i < E_W'(gain_min_i)) begin
        gain_s1 <= gain_min_i;
      end else if (value_i > E_W'(gain_max_i)) begin
        gain_s1 <= gain_max_i;
      end else begin
        gain_s1 <= LOG_GAIN_W'(value_i);
      end
    end
  end

  // stage 2: exp2 table segment and the total shift t = 15 + S - n
  logic                [IndexW-1:0] index;
  logic                [TableW-1:0] table_low;
  logic                [TableW-1:0] table_high;
  logic                             valid_s2;
  logic                [  LowW-1:0] low_s2;
  logic                [SlopeW-1:0] slope_s2;
  logic                [ StepW-1:0] step_s2;
  logic                [ShiftW-1:0] shift_s2;
  tcn_ltm_apply_side_t              side_s2;

  assign index = gain_s1[E1_FRAC-1-:IndexW];

  tcn_ltm_exp2_table u_table_low (
      .index_i({1'b0, index}),
      .value_o(table_low)
  );

  tcn_ltm_exp2_table u_table_high (
      .index_i(7'({1'b0, index}) + 7'd1),
      .value_o(table_high)
  );

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      side_s2 <= side_s1;
      low_s2 <= LowW'(table_low);
      slope_s2 <= SlopeW'(table_high - table_low);
      step_s2 <= gain_s1[StepW-1:0];
      shift_s2 <= ShiftW'(7'sd15 + 7'($signed(
          {1'b0, out_shift_i}
      )) - 7'($signed(
          gain_s1[LOG_GAIN_W-1-:ExponentW]
      )));
    end
  end

  // stage 3: mantissa M = X[i] + ((X[i+1] - X[i]) s + 16) >> 5
  logic                                 valid_s3;
  logic                [MANTISSA_W-1:0] mantissa_s3;
  logic                [    ShiftW-1:0] shift_s3;
  tcn_ltm_apply_side_t                  side_s3;

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      side_s3     <= side_s2;
      shift_s3    <= shift_s2;
      mantissa_s3 <= low_s2 + LowW'((32'(slope_s2) * 32'(step_s2) + 32'd16) >> StepW);
    end
  end

  // the two raw rows of a quad take one cycle each from here on
  logic second_q;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;
  logic valid_s8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      second_q <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else if (flush_i) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      second_q <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else begin
      valid_s1 <= pop;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      second_q <= valid_s3;
      valid_s4 <= valid_s3 || second_q;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
    end
  end

  // stage 4: pedestal
  typedef struct packed {
    logic bottom;
    logic [QX_W-1:0] x;
    logic chunk_last;
    logic x_last;
    logic y_last;
  } tag_t;

  logic signed [     DiffW-1:0] diff_s4     [2];
  logic        [MANTISSA_W-1:0] mantissa_s4;
  logic        [    ShiftW-1:0] shift_s4;
  tag_t                         tag_s4;

  always_ff @(posedge clk_i) begin
    if (valid_s3 || second_q) begin
      for (int i = 0; i < 2; i++) begin
        diff_s4[i] <= $signed({1'b0, side_s3.px[2*second_q+i]}) - $signed({1'b0, in_pedestal_i});
      end
      mantissa_s4       <= mantissa_s3;
      shift_s4          <= shift_s3;
      tag_s4.bottom     <= second_q;
      tag_s4.x          <= side_s3.x;
      tag_s4.chunk_last <= side_s3.chunk_last;
      tag_s4.x_last     <= side_s3.x_last;
      tag_s4.y_last     <= side_s3.y_last;
    end
  end

  // stage 5: partial products of the 21 x 16 multiply
  logic        [ LowProductW-1:0] low_s5   [2];
  logic signed [HighProductW-1:0] high_s5  [2];
  logic        [      ShiftW-1:0] shift_s5;
  tag_t                           tag_s5;

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      for (int i = 0; i < 2; i++) begin
        low_s5[i] <= LowProductW'(diff_s4[i][LowW-1:0]) * LowProductW'(mantissa_s4);
        high_s5[i] <= HighProductW'($signed(
            diff_s4[i][DiffW-1:LowW]
        )) * $signed(
            HighProductW'({1'b0, mantissa_s4})
        );
      end
      shift_s5 <= (shift_s4 > ShiftW'(MaxShift)) ? ShiftW'(MaxShift) : shift_s4;
      tag_s5   <= tag_s4;
    end
  end

  // stage 6: product and rounding half
  logic signed [  SumW-1:0] sum_s6   [2];
  logic        [ShiftW-1:0] shift_s6;
  tag_t                     tag_s6;
  logic        [  SumW-1:0] half;

  assign half = (shift_s5 == '0) ? '0 : SumW'(1) << (shift_s5 - 1'b1);

  always_ff @(posedge clk_i) begin
    if (valid_s5) begin
      for (int i = 0; i < 2; i++) begin
        sum_s6[i] <= (SumW'(high_s5[i]) <<< LowW) + SumW'(low_s5[i]) + half;
      end
      shift_s6 <= shift_s5;
      tag_s6   <= tag_s5;
    end
  end

  // stage 7: shift
  logic signed [SumW-1:0] scaled_s7[2];
  tag_t                   tag_s7;

  always_ff @(posedge clk_i) begin
    if (valid_s6) begin
      for (int i = 0; i < 2; i++) begin
        scaled_s7[i] <= sum_s6[i] >>> shift_s6;
      end
      tag_s7 <= tag_s6;
    end
  end

  // stage 8: output pedestal and clamp
  logic [OUT_MAX_W-1:0] out_max;

  assign out_max = out_14_i ? OUT_MAX_W'((1 << 14) - 1) : OUT_MAX_W'((1 << 12) - 1);

  always_ff @(posedge clk_i) begin
    if (valid_s7) begin
      for (int i = 0; i < 2; i++) begin
        logic signed [ValueW-1:0] level;
        level = ValueW'(scaled_s7[i]) + $signed(ValueW'({1'b0, out_pedestal_i}));
        if (level < 0) begin
          pair_o.px[i] <= '0;
        end else if (level > $signed(ValueW'({1'b0, out_max}))) begin
          pair_o.px[i] <= out_max;
        end else begin
          pair_o.px[i] <= OUT_MAX_W'(level);
        end
      end
      pair_o.bottom     <= tag_s7.bottom;
      pair_o.x          <= tag_s7.x;
      pair_o.chunk_last <= tag_s7.chunk_last;
      pair_o.x_last     <= tag_s7.x_last;
      pair_o.y_last     <= tag_s7.y_last;
    end
  end

  assign pair_valid_o = valid_s8;

endmodule
