module tcn_merge_stats
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    input  logic       [COUNT_W-1:0]               frames_i,
    input  logic       [FRAME_W-1:0]               ref_index_i,
    input  logic                                   valid_i,
    input  logic                                   half_i,
    input  logic       [ PASS_W-1:0]               pass_i,
    input  logic                                   first_pass_i,
    input  logic                                   first_item_i,
    input  logic       [  LANES-1:0][WEIGHT_W-1:0] alt_weight_i,
    input  logic       [  LANES-1:0]               ref_clipped_i,
    output logic                                   free_o,
    input  logic                                   capture_i,
    input  logic                                   capture_half_i,
    input  tcn_tile_t                              capture_tile_i,
    output logic                                   stats_valid_o,
    input  logic                                   stats_ready_i,
    output tcn_stats_t                             stats_o
);

  localparam int unsigned SumW = WEIGHT_W + 2 * $clog2(TILE);
  localparam int unsigned PixelsW = 2 * $clog2(TILE) + 1;
  localparam int unsigned BitW = $clog2(WEIGHT_W);

  typedef enum logic [1:0] {
    StatsIdle,
    StatsDivide,
    StatsSend
  } state_e;

  // per half running sums
  logic [HALVES-1:0][MAX_ALTS-1:0][SumW-1:0] sum_q;
  logic [HALVES-1:0][CLIP_COUNT_W-1:0] clipped_q;
  logic [WEIGHT_W:0] weight_step;
  logic [1:0] clipped_step;

  always_comb begin
    weight_step  = (WEIGHT_W + 1)'(alt_weight_i[0]) + (WEIGHT_W + 1)'(alt_weight_i[1]);
    clipped_step = 2'(ref_clipped_i[0]) + 2'(ref_clipped_i[1]);
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int s = 0; s < MAX_ALTS; s++) begin
        if (pass_i == PASS_W'(s)) begin
          sum_q[half_i][s] <= (first_item_i ? '0 : sum_q[half_i][s]) + SumW'(weight_step);
        end else if (first_pass_i && first_item_i) begin
          sum_q[half_i][s] <= '0;
        end
      end
      if (first_pass_i) begin
        clipped_q[half_i] <= (first_item_i ? '0 : clipped_q[half_i]) + CLIP_COUNT_W'(clipped_step);
      end
    end
  end

  // snapshot and mean weights
  state_e state_q;
  logic [TILE_INDEX_W-1:0] index_q;
  logic [TILE_COL_W-1:0] col_q;
  logic [TILE_ROW_W-1:0] row_q;
  logic last_q;
  tcn_vec_t [MAX_ALTS-1:0] vec_q;
  logic [MAX_ALTS-1:0][SumW-1:0] snapshot_q;
  logic [CLIP_COUNT_W-1:0] clipped_snapshot_q;
  logic [PixelsW-1:0] pixels_q;
  logic [PASS_W-1:0] slot_q;
  logic [BitW-1:0] bit_q;
  logic [SumW-1:0] remainder_q;
  logic [WEIGHT_W-1:1] quotient_q;
  logic [MAX_ALTS-1:0][WEIGHT_W-1:0] mean_q;
  logic [SumW+WEIGHT_W-1:0] trial;
  logic fits;
  logic slot_used;
  logic slot_end;

  assign free_o = (state_q == StatsIdle);
  assign stats_valid_o = (state_q == StatsSend);
  assign trial = (SumW + WEIGHT_W)'(pixels_q) << bit_q;
  assign fits = ((SumW + WEIGHT_W)'(remainder_q) >= trial);
  assign slot_used = (COUNT_W'(slot_q) < frames_i - 1'b1);
  assign slot_end = (bit_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StatsIdle;
      slot_q  <= '0;
      bit_q   <= '0;
    end else if (flush_i) begin
      state_q <= StatsIdle;
      slot_q  <= '0;
      bit_q   <= '0;
    end else begin
      unique case (state_q)
        StatsIdle: begin
          if (capture_i) begin
            state_q <= StatsDivide;
            slot_q  <= '0;
            bit_q   <= BitW'(WEIGHT_W - 1);
          end
        end
        StatsDivide: begin
          if (slot_end) begin
            bit_q <= BitW'(WEIGHT_W - 1);
            if (slot_q == PASS_W'(MAX_ALTS - 1)) begin
              state_q <= StatsSend;
            end else begin
              slot_q <= slot_q + 1'b1;
            end
          end else begin
            bit_q <= bit_q - 1'b1;
          end
        end
        StatsSend: begin
          if (stats_ready_i) begin
            state_q <= StatsIdle;
          end
        end
        default: state_q <= StatsIdle;
      endcase
    end
  end

  // one quotient bit per cycle
  always_ff @(posedge clk_i) begin
    if (capture_i && free_o) begin
      index_q <= capture_tile_i.index;
      col_q   <= capture_tile_i.col;
      row_q   <= capture_tile_i.row;
      last_q  <= capture_tile_i.last;
      for (int s = 0; s < MAX_ALTS; s++) begin
        vec_q[s] <= '0;
        if (s < int'(frames_i) - 1) begin
          vec_q[s] <= capture_tile_i.vec[alt_frame(PASS_W'(s), ref_index_i)];
        end
      end
      snapshot_q         <= sum_q[capture_half_i];
      clipped_snapshot_q <= clipped_q[capture_half_i];
      pixels_q           <= PixelsW'(capture_tile_i.width * capture_tile_i.height);
      remainder_q        <= sum_q[capture_half_i][0];
      quotient_q         <= '0;
    end else if (state_q == StatsDivide) begin
      if (slot_end) begin
        mean_q[slot_q] <= slot_used ? {quotient_q, fits} : '0;
        if (slot_q != PASS_W'(MAX_ALTS - 1)) begin
          remainder_q <= snapshot_q[slot_q+1'b1];
        end
        quotient_q <= '0;
      end else begin
        quotient_q[bit_q] <= fits;
        if (fits) begin
          remainder_q <= remainder_q - SumW'(trial);
        end
      end
    end
  end

  // record, from registers only. Slots past the job's alternates hold zero means, and their
  // vectors are zeroed as the tile is captured.
  always_comb begin
    stats_o = '0;
    stats_o.index = index_q;
    stats_o.col = col_q;
    stats_o.row = row_q;
    stats_o.ref_clipped = clipped_snapshot_q;
    stats_o.last = last_q;
    stats_o.mean_weight = mean_q;
    stats_o.vec = vec_q;
  end

endmodule
