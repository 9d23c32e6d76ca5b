module tcn_me_compare
  import tcn_pkg::*;
  import tcn_me_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              valid_i,
    input  logic [LEFT_W-1:0] left_i,
    input  logic [   N_W-1:0] n_x_i,
    input  logic [ SAD_W-1:0] sad_y_i,
    input  logic [   N_W-1:0] n_y_i,
    output logic              valid_o,
    output logic              less_o,
    output logic              busy_o
);

  localparam int unsigned ProductW = LEFT_W + N_W;
  localparam int unsigned LowW = 16;

  logic [2:0] valid_q;

  // stage 1 partial products
  logic [LowW+N_W-1:0] left_low_s1;
  logic [LEFT_W-LowW+N_W-1:0] left_high_s1;
  logic [LowW+N_W-1:0] right_low_s1;
  logic [SAD_W-LowW+N_W-1:0] right_high_s1;

  // stage 2 full products
  logic [ProductW-1:0] left_s2;
  logic [ProductW-1:0] right_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      left_low_s1   <= left_i[LowW-1:0] * n_y_i;
      left_high_s1  <= left_i[LEFT_W-1:LowW] * n_y_i;
      right_low_s1  <= sad_y_i[LowW-1:0] * n_x_i;
      right_high_s1 <= sad_y_i[SAD_W-1:LowW] * n_x_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      left_s2  <= (ProductW'(left_high_s1) << LowW) + ProductW'(left_low_s1);
      right_s2 <= (ProductW'(right_high_s1) << LowW) + ProductW'(right_low_s1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      less_o <= left_s2 < right_s2;
    end
  end

  assign valid_o = valid_q[2];
  assign busy_o  = |valid_q || valid_i;

endmodule
