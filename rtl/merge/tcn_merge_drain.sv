module tcn_merge_drain
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           stats_en_i,
    input  logic                           tile_done_i,
    input  logic                           tile_done_half_i,
    input  tcn_tile_t     [    HALVES-1:0] half_tile_i,
    output logic          [    HALVES-1:0] pending_o,
    output logic                           reading_o,
    output logic                           half_o,
    output logic          [ACC_ADDR_W-1:0] next_addr_o,
    output logic                           read_o,
    output logic          [ACC_ADDR_W-1:0] read_addr_o,
    input  tcn_acc_word_t                  read_data_i,
    input  logic                           stats_free_i,
    output logic                           stats_capture_o,
    output tcn_tile_t                      tile_o,
    output logic                           rect_valid_o,
    input  logic                           rect_ready_i,
    output tcn_rect_t                      rect_o,
    output logic                           px_valid_o,
    input  logic                           px_ready_i,
    output tcn_px_beat_t                   px_o,
    output logic                           idle_o
);

  localparam int unsigned FifoDepth = 32;
  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  localparam int unsigned Latency = NORM_LATENCY + 1;

  typedef enum logic [1:0] {
    DrainIdle,
    DrainRect,
    DrainPixels
  } state_e;

  state_e state_q;
  logic half_q;
  logic [HALVES-1:0] pending_q;
  logic [TILE_Y_W-1:0] row_q;
  logic [TILE_PAIR_W-1:0] pair_q;
  logic [CountW-1:0] in_flight_q;
  logic [CountW-1:0] fifo_count;
  logic fifo_push;
  // verilator lint_off UNUSEDSIGNAL
  // the credit count keeps room in the FIFO, the checker watches this
  logic fifo_ready;
  // verilator lint_on UNUSEDSIGNAL
  tcn_tile_t tile_q;
  logic last_pair;
  logic last_row;
  logic credit;
  logic start;
  logic stats_capture_q;

  assign last_pair = (pair_q == TILE_PAIR_W'((tile_q.width >> 1) - 1'b1));
  assign last_row = (row_q == TILE_Y_W'(tile_q.height - 1'b1));
  assign credit = (in_flight_q + fifo_count) < CountW'(FifoDepth);
  assign start = pending_q[half_q] && (!stats_en_i || stats_free_i);

  assign read_o = (state_q == DrainPixels) && credit;
  assign read_addr_o = {row_q, pair_q};
  assign next_addr_o = {row_q, pair_q};
  assign reading_o = (state_q == DrainPixels);
  assign half_o = half_q;
  assign tile_o = tile_q;
  assign pending_o = pending_q;
  assign rect_valid_o = (state_q == DrainRect);
  assign stats_capture_o = stats_capture_q;

  always_comb begin
    rect_o = '0;
    rect_o.x = WIDTH_W'(tile_q.col) << $clog2(TILE);
    rect_o.y = HEIGHT_W'(tile_q.row) << $clog2(TILE);
    rect_o.width = RECT_DIM_W'(tile_q.width);
    rect_o.height = RECT_DIM_W'(tile_q.height);
    rect_o.last = tile_q.last;
  end

  // tile sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= DrainIdle;
      half_q    <= 1'b0;
      pending_q <= '0;
      row_q     <= '0;
      pair_q    <= '0;
    end else if (flush_i) begin
      state_q   <= DrainIdle;
      half_q    <= 1'b0;
      pending_q <= '0;
      row_q     <= '0;
      pair_q    <= '0;
    end else begin
      if (tile_done_i) begin
        pending_q[tile_done_half_i] <= 1'b1;
      end
      unique case (state_q)
        DrainIdle: begin
          if (start) begin
            state_q <= DrainRect;
          end
        end
        DrainRect: begin
          if (rect_ready_i) begin
            state_q <= DrainPixels;
            row_q   <= '0;
            pair_q  <= '0;
          end
        end
        DrainPixels: begin
          if (read_o) begin
            pair_q <= last_pair ? '0 : pair_q + 1'b1;
            if (last_pair) begin
              row_q <= row_q + 1'b1;
            end
            if (last_pair && last_row) begin
              state_q           <= DrainIdle;
              pending_q[half_q] <= 1'b0;
              half_q            <= !half_q;
            end
          end
        end
        default: state_q <= DrainIdle;
      endcase
    end
  end

  // the statistics take their snapshot a cycle after the rectangle leaves, while the half and
  // the tile still belong to it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_capture_q <= 1'b0;
    end else if (flush_i) begin
      stats_capture_q <= 1'b0;
    end else begin
      stats_capture_q <= rect_valid_o && rect_ready_i && stats_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == DrainIdle) && start) begin
      tile_q <= half_tile_i[half_q];
    end
  end

  // credits toward the output FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (flush_i) begin
      in_flight_q <= '0;
    end else if (read_o != fifo_push) begin
      in_flight_q <= read_o ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  // last flag rides beside the normalizers
  logic [Latency:1] last_q;
  logic [Latency:1] carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
    end else if (flush_i) begin
      carry_q <= '0;
    end else begin
      carry_q <= {carry_q[Latency-1:1], read_o};
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_o) begin
      last_q[1] <= last_pair && last_row;
    end
    for (int s = 2; s <= Latency; s++) begin
      if (carry_q[s-1]) begin
        last_q[s] <= last_q[s-1];
      end
    end
  end

  // normalizers
  // verilator lint_off UNUSEDSIGNAL
  // both lanes run in step, the checker compares their valids
  logic [LANES-1:0] norm_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic [LANES-1:0][OUT_W-1:0] norm_value;
  logic [LANES-1:0][WSUM_W-1:0] norm_wsum;

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    tcn_merge_normalize u_normalize (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(carry_q[1]),
        .sum_i  (read_data_i[l].sum),
        .wsum_i (read_data_i[l].wsum),
        .valid_o(norm_valid[l]),
        .value_o(norm_value[l]),
        .wsum_o (norm_wsum[l])
    );
  end

  tcn_px_beat_t beat;

  assign fifo_push = norm_valid[0];

  always_comb begin
    beat.px   = norm_value;
    beat.wsum = norm_wsum;
    beat.last = last_q[Latency];
  end

  tcn_fifo_ram #(
      .T    (tcn_px_beat_t),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (beat),
      .out_valid_o(px_valid_o),
      .out_ready_i(px_ready_i),
      .out_data_o (px_o),
      .count_o    (fifo_count)
  );

  assign idle_o = (state_q == DrainIdle) && (pending_q == '0) && (in_flight_q == '0) &&
                  (fifo_count == '0);

endmodule
