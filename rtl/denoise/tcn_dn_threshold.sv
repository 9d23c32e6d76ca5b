module tcn_dn_threshold
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic job_start_i,
    input logic job_denoise_i,

    // job settings
    input logic [         7:0]              h_i,
    input logic [CHANNELS-1:0][NOISE_W-1:0] noise_a_i,
    input logic [CHANNELS-1:0][NOISE_W-1:0] noise_b_i,

    // input pair that will be a center
    input logic                        valid_i,
    input logic           [       1:0] row_i,
    input logic           [PAIR_W-1:0] pair_i,
    input tcn_dn_values_t              values_i,

    // t of both pixels
    output logic                            valid_o,
    output logic               [       1:0] row_o,
    output logic               [PAIR_W-1:0] pair_o,
    output tcn_dn_thresholds_t              thresholds_o,
    output logic                            busy_o
);

  localparam int unsigned CodeW = 16;
  localparam int unsigned ProductW = 2 * NOISE_W;
  localparam int unsigned VarW = ProductW - 8 + 1;
  localparam int unsigned LimitW = 32;
  localparam int unsigned RadicandW = LimitW - 4;
  localparam int unsigned RootW = RadicandW / 2;
  localparam int unsigned RemainderW = RootW + 2;
  localparam int unsigned BitsPerStage = 2;
  localparam int unsigned RootStages = RootW / BitsPerStage;
  localparam int unsigned Stages = 5 + RootStages;

  // clear on a flush or on the start of a denoised job
  logic clear;

  assign clear = flush_i || (job_start_i && job_denoise_i);

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][1:0] row_q;
  logic [Stages-1:0][PAIR_W-1:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      row_q[0]  <= row_i;
      pair_q[0] <= pair_i;
    end
    for (int s = 1; s < Stages; s++) begin
      if (valid_q[s-1]) begin
        row_q[s]  <= row_q[s-1];
        pair_q[s] <= pair_q[s-1];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lanes
    // operands, channel 2 * (y mod 2) + (x mod 2)
    logic [          1:0] channel;
    logic [    CodeW-1:0] code_q;
    logic [  NOISE_W-1:0] slope_q;
    logic [  NOISE_W-1:0] offset_q;
    logic [  NOISE_W-1:0] offset_product_q;
    logic [ ProductW-1:0] product_q;
    logic [     VarW-1:0] variance;
    logic [     VarW-1:0] variance_q;
    logic [   LimitW-1:0] limit_q;
    logic                 none_q;
    logic [RadicandW-1:0] radicand_q;

    assign channel = {row_i[0], 1'(l)};

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        code_q   <= CodeW'(values_i[l] >> 4);
        slope_q  <= noise_a_i[channel];
        offset_q <= noise_b_i[channel];
      end
    end

    // A * cv
    always_ff @(posedge clk_i) begin
      if (valid_q[0]) begin
        product_q        <= slope_q * code_q;
        offset_product_q <= offset_q;
      end
    end

    // var
    assign variance = VarW'(product_q >> 8) + VarW'(offset_product_q);

    always_ff @(posedge clk_i) begin
      if (valid_q[1]) begin
        variance_q <= (variance == '0) ? VarW'(1) : variance;
      end
    end

    // H * var, below 2^32 by the field ranges
    always_ff @(posedge clk_i) begin
      if (valid_q[2]) begin
        limit_q <= LimitW'(h_i * variance_q);
      end
    end

    // 16 t^2 < H var is t^2 <= (H var - 1) >> 4
    always_ff @(posedge clk_i) begin
      if (valid_q[3]) begin
        none_q     <= (limit_q == '0);
        radicand_q <= RadicandW'((limit_q - 1'b1) >> 4);
      end
    end

    // restoring square root, two bits a stage
    logic [RootStages-1:0][RemainderW-1:0] remainder;
    logic [  RootStages:0][     RootW-1:0] root;
    logic [RootStages-1:0][ RadicandW-1:0] bits;
    logic [  RootStages:0]                 none;

    assign remainder[0] = '0;
    assign root[0]      = '0;
    assign bits[0]      = radicand_q;
    assign none[0]      = none_q;

    for (genvar s = 0; s < RootStages; s++) begin : g_root
      logic [RemainderW-1:0] remainder_next;
      logic [     RootW-1:0] root_next;
      logic [     RootW-1:0] root_q;
      logic                  none_stage_q;

      always_comb begin
        logic [RemainderW+1:0] trial_remainder;
        logic [RemainderW+1:0] trial;
        remainder_next = remainder[s];
        root_next      = root[s];
        for (int k = 0; k < BitsPerStage; k++) begin
          trial_remainder = {remainder_next, bits[s][RadicandW-1-2*k-:2]};
          trial           = (RemainderW + 2)'({root_next, 2'b01});
          if (trial_remainder >= trial) begin
            remainder_next = RemainderW'(trial_remainder - trial);
            root_next      = {root_next[RootW-2:0], 1'b1};
          end else begin
            remainder_next = RemainderW'(trial_remainder);
            root_next      = {root_next[RootW-2:0], 1'b0};
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (valid_q[4+s]) begin
          root_q       <= root_next;
          none_stage_q <= none[s];
        end
      end

      assign root[s+1] = root_q;
      assign none[s+1] = none_stage_q;

      if (s + 1 < RootStages) begin : g_carry
        logic [RemainderW-1:0] remainder_q;
        logic [ RadicandW-1:0] bits_q;

        always_ff @(posedge clk_i) begin
          if (valid_q[4+s]) begin
            remainder_q <= remainder_next;
            bits_q      <= bits[s] << (2 * BitsPerStage);
          end
        end

        assign remainder[s+1] = remainder_q;
        assign bits[s+1]      = bits_q;
      end
    end

    assign thresholds_o[l] = none[RootStages] ? '1 : THRESHOLD_W'(root[RootStages]);
  end

  assign valid_o = valid_q[Stages-1];
  assign busy_o  = |valid_q;
  assign row_o   = row_q[Stages-1];
  assign pair_o  = pair_q[Stages-1];

endmodule
