module tcn_me_sad
  import tcn_pkg::*;
  import tcn_me_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          valid_i,
    input  logic                          first_i,
    input  logic                          last_i,
    input  logic [CAND_W-1:0]             cand_i,
    input  logic [ LANES-1:0]             mask_i,
    input  logic [ LANES-1:0][GRAY_W-1:0] ref_i,
    input  logic [ LANES-1:0][GRAY_W-1:0] alt_i,
    input  logic [CEIL_W-1:0]             ceiling_i,
    output logic                          valid_o,
    output logic [CAND_W-1:0]             cand_o,
    output logic [ SAD_W-1:0]             sad_o,
    output logic [   N_W-1:0]             count_o,
    output logic                          busy_o
);

  localparam int unsigned QuadW = GRAY_W + 2;
  localparam int unsigned RowW = GRAY_W + 4;
  localparam int unsigned Quads = LANES / 4;

  typedef struct packed {
    logic first;
    logic last;
    logic [CAND_W-1:0] cand;
  } tag_t;

  logic [2:0] valid_q;
  tag_t tag_s1;
  tag_t tag_s2;
  tag_t tag_s3;

  logic [LANES-1:0][GRAY_W-1:0] diff_s1;
  logic [LANES-1:0] counted_s1;
  logic [Quads-1:0][QuadW-1:0] quad_sum_s2;
  logic [Quads-1:0][2:0] quad_count_s2;
  logic [RowW-1:0] row_sum_s3;
  logic [4:0] row_count_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  // lane differences
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tag_s1 <= '{first: first_i, last: last_i, cand: cand_i};
      for (int lane = 0; lane < LANES; lane++) begin
        counted_s1[lane] <= mask_i[lane] && (ref_i[lane] < ceiling_i) && (alt_i[lane] < ceiling_i);
        diff_s1[lane] <= (ref_i[lane] > alt_i[lane]) ? ref_i[lane] - alt_i[lane]
                                                     : alt_i[lane] - ref_i[lane];
      end
    end
  end

  // quad sums
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      tag_s2 <= tag_s1;
      for (int quad = 0; quad < Quads; quad++) begin
        quad_sum_s2[quad] <= QuadW'(counted_s1[4*quad] ? diff_s1[4*quad] : '0)
                             + QuadW'(counted_s1[4*quad+1] ? diff_s1[4*quad+1] : '0)
                             + QuadW'(counted_s1[4*quad+2] ? diff_s1[4*quad+2] : '0)
                             + QuadW'(counted_s1[4*quad+3] ? diff_s1[4*quad+3] : '0);
        quad_count_s2[quad] <= 3'(counted_s1[4*quad]) + 3'(counted_s1[4*quad+1])
                               + 3'(counted_s1[4*quad+2]) + 3'(counted_s1[4*quad+3]);
      end
    end
  end

  // row sum
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      tag_s3 <= tag_s2;
      row_sum_s3 <= RowW'(quad_sum_s2[0]) + RowW'(quad_sum_s2[1])
                    + RowW'(quad_sum_s2[2]) + RowW'(quad_sum_s2[3]);
      row_count_s3 <= 5'(quad_count_s2[0]) + 5'(quad_count_s2[1])
                      + 5'(quad_count_s2[2]) + 5'(quad_count_s2[3]);
    end
  end

  // candidate accumulation
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      cand_o <= tag_s3.cand;
      if (tag_s3.first) begin
        sad_o   <= SAD_W'(row_sum_s3);
        count_o <= N_W'(row_count_s3);
      end else begin
        sad_o   <= sad_o + SAD_W'(row_sum_s3);
        count_o <= count_o + N_W'(row_count_s3);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else if (flush_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_q[2] && tag_s3.last;
    end
  end

  assign busy_o = valid_i || (|valid_q) || valid_o;

endmodule
