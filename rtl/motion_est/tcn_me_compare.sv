module tcn_me_compare
  import tcn_pkg::*;
  import tcn_me_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i,
    input  logic                valid_i,
    input  logic [   SAD_W-1:0] sad_x_i,
    input  logic [     N_W-1:0] n_x_i,
    input  logic [   SAD_W-1:0] sad_y_i,
    input  logic [     N_W-1:0] n_y_i,
    input  logic [MARGIN_W-1:0] margin_i,
    output logic                valid_o,
    output logic                less_o,
    output logic                busy_o
);

  localparam int unsigned LeftW = SAD_W + 2;
  localparam int unsigned ProductW = LeftW + N_W;
  localparam int unsigned LowW = 16;

  logic [4:0] valid_q;

  // stage 1 margin product
  logic [SAD_W-1:0] sad_x_s1;
  logic [SAD_W-1:0] sad_y_s1;
  logic [N_W-1:0] n_x_s1;
  logic [N_W-1:0] n_y_s1;
  logic [MARGIN_W+N_W-1:0] margin_s1;

  // stage 2 left operand
  logic [LeftW-1:0] left_s2;
  logic [SAD_W-1:0] sad_y_s2;
  logic [N_W-1:0] n_x_s2;
  logic [N_W-1:0] n_y_s2;

  // stage 3 partial products
  logic [LowW+N_W-1:0] left_low_s3;
  logic [LeftW-LowW+N_W-1:0] left_high_s3;
  logic [LowW+N_W-1:0] right_low_s3;
  logic [SAD_W-LowW+N_W-1:0] right_high_s3;

  // stage 4 full products
  logic [ProductW-1:0] left_s4;
  logic [ProductW-1:0] right_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sad_x_s1  <= sad_x_i;
      sad_y_s1  <= sad_y_i;
      n_x_s1    <= n_x_i;
      n_y_s1    <= n_y_i;
      margin_s1 <= margin_i * n_x_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      left_s2  <= LeftW'(sad_x_s1) + LeftW'(margin_s1);
      sad_y_s2 <= sad_y_s1;
      n_x_s2   <= n_x_s1;
      n_y_s2   <= n_y_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      left_low_s3   <= left_s2[LowW-1:0] * n_y_s2;
      left_high_s3  <= left_s2[LeftW-1:LowW] * n_y_s2;
      right_low_s3  <= sad_y_s2[LowW-1:0] * n_x_s2;
      right_high_s3 <= sad_y_s2[SAD_W-1:LowW] * n_x_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      left_s4  <= (ProductW'(left_high_s3) << LowW) + ProductW'(left_low_s3);
      right_s4 <= (ProductW'(right_high_s3) << LowW) + ProductW'(right_low_s3);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      less_o <= left_s4 < right_s4;
    end
  end

  assign valid_o = valid_q[4];
  assign busy_o  = |valid_q || valid_i;

endmodule
