module tcn_me_search
  import tcn_pkg::*;
  import tcn_me_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       write_i,
    input  logic                       write_ref_i,
    input  logic                       write_wide_i,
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
  localparam int unsigned StepW = 4;
  localparam int unsigned HalfW = ROW_W - 1;

  typedef enum logic [2:0] {
    StIdle,
    StRun,
    StDrain,
    StMargin,
    StSum,
    StHysteresis,
    StWait,
    StDone
  } state_e;

  typedef struct packed {
    logic first;
    logic last;
    logic low_valid;
    logic high_valid;
    logic [OffsetW-1:0] offset;
    logic [CAND_W-1:0] cand;
  } tag_t;

  typedef logic [HALF_LANES-1:0][GRAY_W-1:0] half_t;

  state_e state_q;
  // the first flag acts when the request is taken
  /* verilator lint_off UNUSEDSIGNAL */
  tcn_me_search_t search_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CAND_W-1:0] cand_q;
  logic [StepW-1:0] step_q;
  logic [CAND_W-1:0] cand_last;
  logic [StepW-1:0] step_last;
  logic signed [3:0] step_x;
  logic signed [3:0] step_y;
  logic signed [COORD_W-1:0] probe_x;
  logic signed [COORD_W-1:0] probe_y;
  logic visited;
  logic issue;

  // block rows of this step, one at G1 and two at G2 and G3
  logic [ROW_W-1:0] low_row;
  logic [ROW_W-1:0] high_row;
  logic [ROW_W-1:0] alt_row;
  logic [HalfW-1:0] alt_even_row;

  // buffers
  half_t ref_low_rdata;
  half_t ref_high_rdata;
  tcn_me_row_t alt_even_rdata;
  tcn_me_row_t alt_odd_rdata;
  logic ref_write;
  logic alt_write;
  logic [HalfW-1:0] ref_waddr;
  logic [HalfW:0] ref_raddr;
  logic [1:0] read_valid_q;
  tag_t tag_s1;
  logic swap_s1;
  tag_t tag_s2;
  logic [LANES-1:0][GRAY_W-1:0] ref_s2;
  tcn_me_row_t alt_first_s2;
  tcn_me_row_t alt_second_s2;
  logic [LANES-1:0][GRAY_W-1:0] alt_lanes;
  logic [LANES-1:0] lane_mask;

  // costs
  logic sad_valid;
  logic [CAND_W-1:0] sad_cand;
  logic [SAD_W-1:0] sad_value;
  logic [N_W-1:0] sad_count;
  logic sad_busy;
  logic rejected;
  logic accepted;
  logic is_left;
  logic signed [COORD_W-1:0] cand_x;
  logic signed [COORD_W-1:0] cand_y;

  // best candidate
  logic best_valid_q;
  logic signed [COORD_W-1:0] best_x_q;
  logic signed [COORD_W-1:0] best_y_q;
  logic [SAD_W-1:0] best_sad_q;
  logic [N_W-1:0] best_count_q;
  logic signed [COORD_W-1:0] pending_x_q;
  logic signed [COORD_W-1:0] pending_y_q;
  logic [SAD_W-1:0] pending_sad_q;
  logic [N_W-1:0] pending_count_q;
  logic left_seen_q;
  logic [SAD_W-1:0] left_sad_q;
  logic [N_W-1:0] left_count_q;
  logic left_kept_q;
  logic [MARGIN_W+N_W-1:0] margin_q;
  logic [LEFT_W-1:0] hysteresis_left_q;

  logic compare_valid;
  logic [LEFT_W-1:0] compare_left;
  logic [N_W-1:0] compare_n_x;
  logic [SAD_W-1:0] compare_sad_y;
  logic [N_W-1:0] compare_n_y;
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
  assign step_last = search_q.wide ? StepW'(15) : StepW'(3);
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
      step_q  <= '0;
    end else if (flush_i) begin
      state_q <= StIdle;
      cand_q  <= '0;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (search_valid_i) begin
            state_q <= StRun;
            cand_q  <= '0;
            step_q  <= '0;
          end
        end
        StRun: begin
          if (!visited || (step_q == step_last)) begin
            step_q <= '0;
            cand_q <= cand_q + 1'b1;
            if (cand_q == cand_last) begin
              state_q <= StDrain;
            end
          end else begin
            step_q <= step_q + 1'b1;
          end
        end
        StDrain: begin
          if (!sad_busy && !compare_busy) begin
            state_q <= (search_q.last && left_seen_q) ? StMargin : StDone;
          end
        end
        StMargin: state_q <= StSum;
        StSum: state_q <= StHysteresis;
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

  // block rows and the alternate rows under them
  assign low_row = search_q.wide ? ROW_W'(step_q) : ROW_W'({step_q, 1'b0});
  assign high_row = search_q.wide ? low_row : low_row + 1'b1;
  assign alt_row = low_row + ROW_W'(step_y) + ROW_W'(search_q.radius);
  assign alt_even_row = alt_row[ROW_W-1:1] + HalfW'(alt_row[0]);

  // reference rows in two banks, so the next block can load during this search. a G2 or G3
  // row pair shares an address, the even row in the low lanes. Each RAM is 4,096 bits, the
  // most the wrapper keeps in flops, so a macro is asked for to avoid 8,192 flops and their
  // read multiplexers.
  assign ref_write = write_i && write_ref_i;
  assign ref_waddr = write_wide_i ? HalfW'(write_row_i) : HalfW'(write_row_i[ROW_W-1:1]);
  assign ref_raddr = {search_q.ref_bank, step_q};

  tcn_sram_1r1w #(
      .DEPTH    (2 * LANES),
      .WIDTH    (HALF_LANES * GRAY_W),
      .MACRO    (1'b1),
      .READ_HOLD(1'b0)
  ) u_ref_low (
      .clk_i  (clk_i),
      .we_i   (ref_write && (write_wide_i || !write_row_i[0])),
      .wlane_i(1'b1),
      .waddr_i({write_bank_i, ref_waddr}),
      .wdata_i(write_data_i[HALF_LANES-1:0]),
      .re_i   (issue),
      .raddr_i(ref_raddr),
      .rdata_o(ref_low_rdata)
  );

  tcn_sram_1r1w #(
      .DEPTH    (2 * LANES),
      .WIDTH    (HALF_LANES * GRAY_W),
      .MACRO    (1'b1),
      .READ_HOLD(1'b0)
  ) u_ref_high (
      .clk_i  (clk_i),
      .we_i   (ref_write && (write_wide_i || write_row_i[0])),
      .wlane_i(1'b1),
      .waddr_i({write_bank_i, ref_waddr}),
      .wdata_i(write_wide_i ? write_data_i[LANES-1:HALF_LANES] : write_data_i[HALF_LANES-1:0]),
      .re_i   (issue),
      .raddr_i(ref_raddr),
      .rdata_o(ref_high_rdata)
  );

  // alternate rows split by parity, so any two adjacent rows read in one cycle. each has two
  // banks, so the next window can load during this search.
  assign alt_write = write_i && !write_ref_i;

  tcn_sram_1r1w #(
      .DEPTH    (32),
      .WIDTH    (WIN_COLS * GRAY_W),
      .READ_HOLD(1'b0)
  ) u_alt_even (
      .clk_i  (clk_i),
      .we_i   (alt_write && !write_row_i[0]),
      .wlane_i(1'b1),
      .waddr_i({write_bank_i, write_row_i[ROW_W-1:1]}),
      .wdata_i(write_data_i),
      .re_i   (issue),
      .raddr_i({search_q.bank, alt_even_row}),
      .rdata_o(alt_even_rdata)
  );

  tcn_sram_1r1w #(
      .DEPTH    (32),
      .WIDTH    (WIN_COLS * GRAY_W),
      .READ_HOLD(1'b0)
  ) u_alt_odd (
      .clk_i  (clk_i),
      .we_i   (alt_write && write_row_i[0]),
      .wlane_i(1'b1),
      .waddr_i({write_bank_i, write_row_i[ROW_W-1:1]}),
      .wdata_i(write_data_i),
      .re_i   (issue),
      .raddr_i({search_q.bank, alt_row[ROW_W-1:1]}),
      .rdata_o(alt_odd_rdata)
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
          first: (step_q == '0),
          last: (step_q == step_last),
          low_valid: (low_row < search_q.rows_in),
          high_valid: (high_row < search_q.rows_in),
          offset: OffsetW'(step_x) + OffsetW'(search_q.radius),
          cand: cand_q
      };
      swap_s1 <= alt_row[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q[0]) begin
      tag_s2        <= tag_s1;
      ref_s2        <= {ref_high_rdata, ref_low_rdata};
      alt_first_s2  <= swap_s1 ? alt_odd_rdata : alt_even_rdata;
      alt_second_s2 <= swap_s1 ? alt_even_rdata : alt_odd_rdata;
    end
  end

  // candidate columns; at G2 and G3 the high lanes take the second row
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic second;
      int   column;
      second = !search_q.wide && (lane >= HALF_LANES);
      column = second ? lane - HALF_LANES : lane;
      alt_lanes[lane] = '0;
      for (int offset = 0; offset <= 8; offset++) begin
        if ((tag_s2.offset == OffsetW'(offset)) && (column + offset < WIN_COLS)) begin
          alt_lanes[lane] = second ? alt_second_s2[column+offset] : alt_first_s2[column+offset];
        end
      end
      lane_mask[lane] = (second ? tag_s2.high_valid : tag_s2.low_valid)
                        && (5'(column) < search_q.cols_in);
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
  assign accepted = sad_valid && !rejected;
  assign is_left  = search_q.left_in_window && (RING[sad_cand] == {search_q.left_dx, search_q.left_dy});
  assign cand_x = search_q.pred_x + COORD_W'($signed(RING[sad_cand][7:4]));
  assign cand_y = search_q.pred_y + COORD_W'($signed(RING[sad_cand][3:0]));

  // candidates arrive four cycles apart at G2 and G3, and the compare returns in three, so
  // every candidate meets the best that all earlier ones left.
  always_comb begin
    compare_valid = 1'b0;
    compare_left  = LEFT_W'(sad_value);
    compare_n_x   = sad_count;
    compare_sad_y = best_sad_q;
    compare_n_y   = best_count_q;
    if (state_q == StHysteresis) begin
      compare_valid = 1'b1;
      compare_left  = hysteresis_left_q;
      compare_n_x   = best_count_q;
      compare_sad_y = left_sad_q;
      compare_n_y   = left_count_q;
    end else if (accepted && best_valid_q) begin
      compare_valid = 1'b1;
    end
  end

  tcn_me_compare u_compare (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(compare_valid),
      .left_i (compare_left),
      .n_x_i  (compare_n_x),
      .sad_y_i(compare_sad_y),
      .n_y_i  (compare_n_y),
      .valid_o(compare_done),
      .less_o (compare_less),
      .busy_o (compare_busy)
  );

  // hysteresis operand
  always_ff @(posedge clk_i) begin
    if (state_q == StMargin) begin
      margin_q <= search_q.margin * best_count_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StSum) begin
      hysteresis_left_q <= LEFT_W'(best_sad_q) + LEFT_W'(margin_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
      left_seen_q  <= 1'b0;
      left_kept_q  <= 1'b0;
    end else if (flush_i) begin
      best_valid_q <= 1'b0;
      left_seen_q  <= 1'b0;
      left_kept_q  <= 1'b0;
    end else if (search_valid_i && search_ready_o) begin
      // the left vector may lie in any seed's window of a G2 block
      if (search_i.first) begin
        best_valid_q <= 1'b0;
        left_seen_q  <= 1'b0;
      end
      left_kept_q <= 1'b0;
    end else begin
      if (accepted) begin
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
    if (accepted) begin
      pending_x_q     <= cand_x;
      pending_y_q     <= cand_y;
      pending_sad_q   <= sad_value;
      pending_count_q <= sad_count;
      if (!best_valid_q) begin
        best_x_q     <= cand_x;
        best_y_q     <= cand_y;
        best_sad_q   <= sad_value;
        best_count_q <= sad_count;
      end
      if (is_left) begin
        left_sad_q   <= sad_value;
        left_count_q <= sad_count;
      end
    end else if ((state_q != StWait) && compare_done && compare_less) begin
      best_x_q     <= pending_x_q;
      best_y_q     <= pending_y_q;
      best_sad_q   <= pending_sad_q;
      best_count_q <= pending_count_q;
    end
  end

  assign result_valid_o      = (state_q == StDone);
  assign result_o.best_valid = best_valid_q;
  assign result_o.best_x     = best_x_q;
  assign result_o.best_y     = best_y_q;
  assign result_o.left_kept  = left_kept_q;

endmodule
