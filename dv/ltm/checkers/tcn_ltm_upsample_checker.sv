module tcn_ltm_upsample_checker
  import tcn_ltm_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        flush_i,
    input logic                                        in_valid_i,
    input logic        [         G_W-1:0]              fine_g_i,
    input logic        [        TAPS-1:0]              tap_valid_i,
    input logic        [        TAPS-1:0][    G_W-1:0] tap_g_i,
    input logic signed [        TAPS-1:0][    E_W-1:0] tap_e_i,
    input logic        [RANGE_POINTS-1:0][RANGE_W-1:0] range_i,
    input logic                                        out_valid_o,
    input logic signed [         E_W-1:0]              value_o,
    input logic        [            10:1]              valid_q,
    input logic        [WEIGHT_SUM_W-1:0]              weight_sum_s10
);

  localparam int unsigned MinTaps = 4;
  localparam int unsigned MinWeightSum = MinTaps * 256;
  localparam int unsigned MaxWeightSum = TAPS * 255 * 256;

  // expected valid and value bounds, delayed by the latency
  logic [UPSAMPLE_LATENCY:1] expect_valid_q;
  logic signed [UPSAMPLE_LATENCY:1][E_W-1:0] expect_low_q;
  logic signed [UPSAMPLE_LATENCY:1][E_W-1:0] expect_high_q;
  logic signed [E_W-1:0] tap_low;
  logic signed [E_W-1:0] tap_high;
  logic [$clog2(TAPS+1)-1:0] tap_count;

  always_comb begin
    tap_low   = {1'b0, {(E_W - 1) {1'b1}}};
    tap_high  = {1'b1, {(E_W - 1) {1'b0}}};
    tap_count = '0;
    for (int t = 0; t < TAPS; t++) begin
      if (tap_valid_i[t]) begin
        tap_count = tap_count + 1'b1;
        if ($signed(tap_e_i[t]) < tap_low) begin
          tap_low = tap_e_i[t];
        end
        if ($signed(tap_e_i[t]) > tap_high) begin
          tap_high = tap_e_i[t];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
    end else if (flush_i) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[UPSAMPLE_LATENCY-1:1], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    expect_low_q  <= {expect_low_q[UPSAMPLE_LATENCY-1:1], tap_low};
    expect_high_q <= {expect_high_q[UPSAMPLE_LATENCY-1:1], tap_high};
  end

  // fixed latency, in order
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == expect_valid_q[UPSAMPLE_LATENCY])
  else $error("out_valid_o does not follow in_valid_i by %0d cycles", UPSAMPLE_LATENCY);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({out_valid_o, valid_q}))
  else $error("stage valid unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(value_o))
  else $error("value_o unknown");

  // a weighted mean stays within its values
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> ($signed(
      value_o
  ) >= $signed(
      expect_low_q[UPSAMPLE_LATENCY]
  ) && $signed(
      value_o
  ) <= $signed(
      expect_high_q[UPSAMPLE_LATENCY]
  )))
  else $error("value_o %0d outside the tap values", value_o);

  // the divider needs a weight sum of 256 or more
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> tap_count >= ($clog2(
      TAPS + 1
  ))'(MinTaps))
  else $error("%0d taps, fewer than %0d", tap_count, MinTaps);

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {fine_g_i, tap_valid_i, tap_g_i, tap_e_i}
  ))
  else $error("unknown input in a valid cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[10] |-> (weight_sum_s10 >= WEIGHT_SUM_W'(MinWeightSum) &&
                                   weight_sum_s10 <= WEIGHT_SUM_W'(MaxWeightSum)))
  else $error("weight sum %0d out of range", weight_sum_s10);

  // the range table is read in flight and must hold while samples are in the pipeline
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_valid_i || (|valid_q[2:1])) |-> $stable(
      range_i
  ))
  else $error("range_i changed with samples in flight");

endmodule
