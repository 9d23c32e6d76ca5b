module tcn_me_search
  import tcn_pkg::*;
  import tcn_me_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       write_i,
    input  logic                       write_ref_i,
    input  logic                       write_bank_i,
    input  logic           [ROW_W-1:0] write_row_i,
    input  tcn_me_row_t                write_data_i,
    input  logic                       search_valid_i,
    output logic                       search_ready_o,
    input  tcn_me_search_t             search_i,
    output logic                       result_valid_o,
    output tcn_me_result_t             result_o
);

  localparam int unsigned OffsetW = 4;

  typedef enum logic [2:0] {
    StIdle,
    StRun,
    StDrain,
    StHysteresis,
    StWait,
    StDone
  } state_e;

  typedef struct packed {
    logic first;
    logic last;
    logic row_valid;
    logic [OffsetW-1:0] offset;
    logic [CAND_W-1:0] cand;
  } tag_t;

  state_e state_q;
  tcn_me_search_t search_q;
  logic [CAND_W-1:0] cand_q;
  logic [3:0] row_q;
  logic [CAND_W-1:0] cand_last;
  logic [3:0] row_last;
  logic signed [3:0] step_x;
  logic signed [3:0] step_y;
  logic signed [COORD_W-1:0] probe_x;
  logic signed [COORD_W-1:0] probe_y;
  logic visited;
  logic issue;

  // buffers
  logic [LANES-1:0][GRAY_W-1:0] ref_rdata;
  tcn_me_row_t alt_rdata;
  logic [ROW_W-1:0] alt_raddr;
  logic [1:0] read_valid_q;
  tag_t tag_s1;
  tag_t tag_s2;
  logic [LANES-1:0][GRAY_W-1:0] ref_s2;
  tcn_me_row_t alt_s2;
  logic [LANES-1:0][GRAY_W-1:0] alt_lanes;
  logic [LANES-1:0] lane_mask;

  // costs
  logic sad_valid;
  logic [CAND_W-1:0] sad_cand;
  logic [SAD_W-1:0] sad_value;
  logic [N_W-1:0] sad_count;
  logic sad_busy;
  logic rejected;
  logic is_left;

  // best candidate
  logic best_valid_q;
  logic [CAND_W-1:0] best_cand_q;
  logic [SAD_W-1:0] best_sad_q;
  logic [N_W-1:0] best_count_q;
  logic [CAND_W-1:0] pending_cand_q;
  logic [SAD_W-1:0] pending_sad_q;
  logic [N_W-1:0] pending_count_q;
  logic left_seen_q;
  logic [SAD_W-1:0] left_sad_q;
  logic [N_W-1:0] left_count_q;
  logic left_kept_q;

  logic compare_valid;
  logic [SAD_W-1:0] compare_sad_x;
  logic [N_W-1:0] compare_n_x;
  logic [SAD_W-1:0] compare_sad_y;
  logic [N_W-1:0] compare_n_y;
  logic [MARGIN_W-1:0] compare_margin;
  logic compare_done;
  logic compare_less;
  logic compare_busy;

  assign search_ready_o = (state_q == StIdle);

  always_ff @(posedge clk_i) begin
    if (search_valid_i && search_ready_o) begin
      search_q <= search_i;
    end
  end

  // candidate order
  assign cand_last = (search_q.radius == 3'd4) ? CAND_W'(80) : CAND_W'(24);
  assign row_last = search_q.wide ? 4'd15 : 4'd7;
  assign step_x = RING[cand_q][7:4];
  assign step_y = RING[cand_q][3:0];
  assign probe_x = search_q.pred_x + COORD_W'(step_x);
  assign probe_y = search_q.pred_y + COORD_W'(step_y);
  assign visited   = !search_q.limit
                     || ((probe_x >= -G1_LIMIT) && (probe_x <= G1_LIMIT)
                         && (probe_y >= -G1_LIMIT) && (probe_y <= G1_LIMIT));
  assign issue = (state_q == StRun) && visited;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cand_q  <= '0;
      row_q   <= '0;
    end else if (flush_i) begin
      state_q <= StIdle;
      cand_q  <= '0;
      row_q   <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (search_valid_i) begin
            state_q <= StRun;
            cand_q  <= '0;
            row_q   <= '0;
          end
        end
        StRun: begin
          if (!visited || (row_q == row_last)) begin
            row_q  <= '0;
            cand_q <= cand_q + 1'b1;
            if (cand_q == cand_last) begin
              state_q <= StDrain;
            end
          end else begin
            row_q <= row_q + 1'b1;
          end
        end
        StDrain: begin
          if (!sad_busy && !compare_busy) begin
            state_q <= left_seen_q ? StHysteresis : StDone;
          end
        end
        StHysteresis: state_q <= StWait;
        StWait: begin
          if (compare_done) begin
            state_q <= StDone;
          end
        end
        StDone: state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  // window buffers
  tcn_sram_1r1w #(
      .DEPTH(LANES),
      .WIDTH(LANES * GRAY_W)
  ) u_ref_buffer (
      .clk_i  (clk_i),
      .we_i   (write_i && write_ref_i),
      .waddr_i(write_row_i[3:0]),
      .wdata_i(write_data_i[LANES-1:0]),
      .re_i   (issue),
      .raddr_i(row_q),
      .rdata_o(ref_rdata)
  );

  assign alt_raddr = ROW_W'(row_q) + ROW_W'(step_y) + ROW_W'(search_q.radius);

  // two banks, so the next alternate can load during this search
  tcn_sram_1r1w #(
      .DEPTH(64),
      .WIDTH(WIN_COLS * GRAY_W)
  ) u_alt_buffer (
      .clk_i  (clk_i),
      .we_i   (write_i && !write_ref_i),
      .waddr_i({write_bank_i, write_row_i}),
      .wdata_i(write_data_i),
      .re_i   (issue),
      .raddr_i({search_q.bank, alt_raddr}),
      .rdata_o(alt_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else if (flush_i) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      tag_s1 <= '{
          first: (row_q == '0),
          last: (row_q == row_last),
          row_valid: ({1'b0, row_q} < search_q.rows_in),
          offset: OffsetW'(step_x) + OffsetW'(search_q.radius),
          cand: cand_q
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q[0]) begin
      tag_s2 <= tag_s1;
      ref_s2 <= ref_rdata;
      alt_s2 <= alt_rdata;
    end
  end

  // candidate columns
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      alt_lanes[lane] = '0;
      for (int offset = 0; offset <= 8; offset++) begin
        if ((tag_s2.offset == OffsetW'(offset)) && (lane + offset < WIN_COLS)) begin
          alt_lanes[lane] = alt_s2[lane+offset];
        end
      end
      lane_mask[lane] = tag_s2.row_valid && (5'(lane) < search_q.cols_in);
    end
  end

  tcn_me_sad u_sad (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .valid_i  (read_valid_q[1]),
      .first_i  (tag_s2.first),
      .last_i   (tag_s2.last),
      .cand_i   (tag_s2.cand),
      .mask_i   (lane_mask),
      .ref_i    (ref_s2),
      .alt_i    (alt_lanes),
      .ceiling_i(search_q.ceiling),
      .valid_o  (sad_valid),
      .cand_o   (sad_cand),
      .sad_o    (sad_value),
      .count_o  (sad_count),
      .busy_o   (sad_busy)
  );

  // candidate decisions
  assign rejected = ({sad_count, 2'b00} < (N_W + 2)'(search_q.pixels));
  assign is_left  = search_q.left_in_window && (RING[sad_cand] == {search_q.left_dx, search_q.left_dy});

  always_comb begin
    compare_valid  = 1'b0;
    compare_sad_x  = sad_value;
    compare_n_x    = sad_count;
    compare_sad_y  = best_sad_q;
    compare_n_y    = best_count_q;
    compare_margin = '0;
    if (state_q == StHysteresis) begin
      compare_valid  = 1'b1;
      compare_sad_x  = best_sad_q;
      compare_n_x    = best_count_q;
      compare_sad_y  = left_sad_q;
      compare_n_y    = left_count_q;
      compare_margin = search_q.margin;
    end else if (sad_valid && !rejected && best_valid_q) begin
      compare_valid = 1'b1;
    end
  end

  tcn_me_compare u_compare (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .valid_i (compare_valid),
      .sad_x_i (compare_sad_x),
      .n_x_i   (compare_n_x),
      .sad_y_i (compare_sad_y),
      .n_y_i   (compare_n_y),
      .margin_i(compare_margin),
      .valid_o (compare_done),
      .less_o  (compare_less),
      .busy_o  (compare_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
      left_seen_q  <= 1'b0;
      left_kept_q  <= 1'b0;
    end else if (flush_i || (search_valid_i && search_ready_o)) begin
      best_valid_q <= 1'b0;
      left_seen_q  <= 1'b0;
      left_kept_q  <= 1'b0;
    end else begin
      if (sad_valid && !rejected) begin
        best_valid_q <= 1'b1;
        if (is_left) begin
          left_seen_q <= 1'b1;
        end
      end
      if ((state_q == StWait) && compare_done) begin
        left_kept_q <= !compare_less;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sad_valid && !rejected) begin
      pending_cand_q  <= sad_cand;
      pending_sad_q   <= sad_value;
      pending_count_q <= sad_count;
      if (!best_valid_q) begin
        best_cand_q  <= sad_cand;
        best_sad_q   <= sad_value;
        best_count_q <= sad_count;
      end
      if (is_left) begin
        left_sad_q   <= sad_value;
        left_count_q <= sad_count;
      end
    end else if ((state_q != StWait) && compare_done && compare_less) begin
      best_cand_q  <= pending_cand_q;
      best_sad_q   <= pending_sad_q;
      best_count_q <= pending_count_q;
    end
  end

  assign result_valid_o      = (state_q == StDone);
  assign result_o.best_valid = best_valid_q;
  assign result_o.best_dx    = RING[best_cand_q][7:4];
  assign result_o.best_dy    = RING[best_cand_q][3:0];
  assign result_o.left_kept  = left_kept_q;

endmodule
