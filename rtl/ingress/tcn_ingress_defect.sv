module tcn_ingress_defect
  import tcn_pkg::*;
  import tcn_ingress_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             beat_valid_i,
    output logic             beat_ready_o,
    input  tcn_in_raw_beat_t beat_i,
    input  logic             frame_push_i,
    input  tcn_in_frame_t    frame_i,
    output logic             frame_full_o,
    output logic             px_valid_o,
    input  logic             px_ready_i,
    output tcn_in_px_beat_t  px_o,
    output tcn_pyr_frame_t   px_frame_o,
    output logic             px_pyramid_o,
    output logic             px_job_last_o,
    output logic             idle_o
);

  // seven row slots hold the five window rows, the row being written and one row of slack, so a
  // single-port slot is never read and written in the same cycle and the bottom rows of a frame
  // are corrected while the next frame arrives
  localparam int unsigned Slots = 7;
  localparam int unsigned SlotW = 3;
  localparam int unsigned Taps = 5;
  localparam int unsigned Center = 2;
  localparam int unsigned SeqW = 4;
  localparam int unsigned WindowCols = 6;
  localparam int unsigned Neighbors = 8;
  localparam int unsigned OutDepth = 12;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned WordW = 2 * PIX_W;
  localparam int unsigned FrameCountW = $clog2(FRAME_SLOTS + 1);

  typedef logic [1:0][PIX_W-1:0] pair_t;
  typedef logic [Taps-1:0][1:0][PIX_W-1:0] column_t;
  typedef logic [Taps-1:0][WindowCols-1:0][PIX_W-1:0] window_t;

  typedef struct packed {
    logic [FRAME_PTR_W-1:0] frame;
    logic                   row_odd;
    logic                   col_first;
    logic                   col_last;
    logic                   frame_first;
    logic                   frame_last;
  } pair_info_t;

  typedef struct packed {
    logic [FRAME_PTR_W-1:0] frame;
    tcn_in_px_beat_t        beat;
  } out_entry_t;

  function automatic logic [SlotW-1:0] slot_add(logic [SlotW-1:0] slot,
                                                logic signed [SlotW:0] offset);
    logic signed [SlotW+1:0] sum;
    sum = $signed({2'b00, slot}) + offset;
    if (sum < 0) begin
      sum = sum + (SlotW + 2)'(Slots);
    end else if (sum >= (SlotW + 2)'(Slots)) begin
      sum = sum - (SlotW + 2)'(Slots);
    end
    return sum[SlotW-1:0];
  endfunction

  function automatic logic [PIX_W-1:0] max2(logic [PIX_W-1:0] a, logic [PIX_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [PIX_W-1:0] min2(logic [PIX_W-1:0] a, logic [PIX_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // frame ring
  tcn_in_frame_t                   ring_q        [FRAME_SLOTS];
  logic          [FRAME_PTR_W-1:0] push_ptr_q;
  logic          [FRAME_PTR_W-1:0] issue_ptr_q;
  logic          [FRAME_PTR_W-1:0] pop_ptr_q;
  logic          [FrameCountW-1:0] ring_count_q;
  logic          [FrameCountW-1:0] issue_count_q;
  logic                            frame_pop;
  logic                            frame_issued;

  always_ff @(posedge clk_i) begin
    if (frame_push_i) begin
      ring_q[push_ptr_q] <= frame_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ptr_q    <= '0;
      issue_ptr_q   <= '0;
      pop_ptr_q     <= '0;
      ring_count_q  <= '0;
      issue_count_q <= '0;
    end else if (flush_i) begin
      push_ptr_q    <= '0;
      issue_ptr_q   <= '0;
      pop_ptr_q     <= '0;
      ring_count_q  <= '0;
      issue_count_q <= '0;
    end else begin
      if (frame_push_i) begin
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (frame_issued) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (frame_pop) begin
        pop_ptr_q <= pop_ptr_q + 1'b1;
      end
      if (frame_push_i != frame_pop) begin
        ring_count_q <= frame_push_i ? ring_count_q + 1'b1 : ring_count_q - 1'b1;
      end
      if (frame_push_i != frame_issued) begin
        issue_count_q <= frame_push_i ? issue_count_q + 1'b1 : issue_count_q - 1'b1;
      end
    end
  end

  assign frame_full_o = (ring_count_q == FrameCountW'(FRAME_SLOTS));
  assign idle_o       = (ring_count_q == '0);

  // line writer
  logic [PAIR_COL_W-1:0] write_col_q;
  logic [     SlotW-1:0] write_slot_q;
  logic [      SeqW-1:0] written_q;
  logic [      SeqW-1:0] released_q;
  logic [      SeqW-1:0] released_d;
  logic                  release_rows;
  logic [      SeqW-1:0] live_rows;
  logic                  write;

  assign live_rows = written_q - released_q;
  assign write     = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_col_q  <= '0;
      write_slot_q <= '0;
      written_q    <= '0;
      released_q   <= '0;
    end else if (flush_i) begin
      write_col_q  <= '0;
      write_slot_q <= '0;
      written_q    <= '0;
      released_q   <= '0;
    end else begin
      if (write) begin
        if (beat_i.row_last) begin
          write_col_q  <= '0;
          write_slot_q <= slot_add(write_slot_q, 4'sd1);
          written_q    <= written_q + 1'b1;
        end else begin
          write_col_q <= write_col_q + 1'b1;
        end
      end
      if (release_rows) begin
        released_q <= released_d;
      end
    end
  end

  // read issue
  logic                                    issue_defect;
  logic        [   WIDTH_W-2:0]            issue_half;
  logic        [  HEIGHT_W-1:0]            issue_height;
  logic        [PAIR_COL_W-1:0]            issue_col_q;
  logic        [  HEIGHT_W-1:0]            issue_row_q;
  logic        [     SlotW-1:0]            center_slot_q;
  logic        [      SeqW-1:0]            frame_seq_q;
  logic        [  HEIGHT_W-1:0]            rows_left;
  logic                                    issue_col_last;
  logic                                    issue_row_last;
  logic        [      SeqW-1:0]            rows_needed;
  logic        [      SeqW-1:0]            rows_ready;
  logic        [ OutCountW-1:0]            inflight_q;
  logic        [ OutCountW-1:0]            out_count;
  logic                                    issue;
  logic signed [      Taps-1:0][  SlotW:0] tap_offset;
  logic        [      Taps-1:0][SlotW-1:0] tap_slot;
  logic        [     Slots-1:0]            read_enable;
  pair_info_t                              issue_info;
  logic                                    out_push;

  assign issue_defect   = ring_q[issue_ptr_q].defect;
  assign issue_half     = ring_q[issue_ptr_q].pyr.width[WIDTH_W-1:1];
  assign issue_height   = ring_q[issue_ptr_q].pyr.height;
  assign rows_left      = issue_height - issue_row_q;
  assign issue_col_last = ({1'b0, issue_col_q} == issue_half - 1'b1);
  assign issue_row_last = (rows_left == HEIGHT_W'(1));
  assign rows_ready     = written_q - frame_seq_q - issue_row_q[SeqW-1:0];

  // a defect row waits for the row two below it, or for the end of its frame
  always_comb begin
    if (!issue_defect) begin
      rows_needed = SeqW'(1);
    end else if (rows_left >= HEIGHT_W'(3)) begin
      rows_needed = SeqW'(3);
    end else begin
      rows_needed = SeqW'(rows_left);
    end
  end

  assign issue = (issue_count_q != '0) && (rows_ready >= rows_needed) &&
                 ((inflight_q + out_count) < OutCountW'(OutDepth));

  // rows outside the frame are taken at the opposite offset
  always_comb begin
    tap_offset[0] = (issue_row_q >= HEIGHT_W'(2)) ? -4'sd2 : 4'sd2;
    tap_offset[1] = (issue_row_q != '0) ? -4'sd1 : 4'sd1;
    tap_offset[2] = 4'sd0;
    tap_offset[3] = (rows_left >= HEIGHT_W'(2)) ? 4'sd1 : -4'sd1;
    tap_offset[4] = (rows_left >= HEIGHT_W'(3)) ? 4'sd2 : -4'sd2;
    for (int t = 0; t < Taps; t++) begin
      tap_slot[t] = issue_defect ? slot_add(center_slot_q, tap_offset[t]) : center_slot_q;
    end
    for (int s = 0; s < Slots; s++) begin
      read_enable[s] = 1'b0;
      for (int t = 0; t < Taps; t++) begin
        if (issue && (tap_slot[t] == SlotW'(s))) begin
          read_enable[s] = 1'b1;
        end
      end
    end
  end

  assign issue_info.frame = issue_ptr_q;
  assign issue_info.row_odd = issue_row_q[0];
  assign issue_info.col_first = (issue_col_q == '0);
  assign issue_info.col_last = issue_col_last;
  assign issue_info.frame_first = (issue_col_q == '0) && (issue_row_q == '0);
  assign issue_info.frame_last = issue_col_last && issue_row_last;

  assign beat_ready_o = (live_rows < SeqW'(Slots));

  assign frame_issued = issue && issue_col_last && issue_row_last;
  assign release_rows = issue && issue_col_last;

  always_comb begin
    if (issue_row_last) begin
      released_d = frame_seq_q + issue_height[SeqW-1:0];
    end else if (!issue_defect) begin
      released_d = frame_seq_q + issue_row_q[SeqW-1:0] + 1'b1;
    end else if (issue_row_q != '0) begin
      released_d = frame_seq_q + issue_row_q[SeqW-1:0] - 1'b1;
    end else begin
      released_d = frame_seq_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_col_q   <= '0;
      issue_row_q   <= '0;
      center_slot_q <= '0;
      frame_seq_q   <= '0;
      inflight_q    <= '0;
    end else if (flush_i) begin
      issue_col_q   <= '0;
      issue_row_q   <= '0;
      center_slot_q <= '0;
      frame_seq_q   <= '0;
      inflight_q    <= '0;
    end else begin
      if (issue) begin
        if (issue_col_last) begin
          issue_col_q   <= '0;
          center_slot_q <= slot_add(center_slot_q, 4'sd1);
          if (issue_row_last) begin
            issue_row_q <= '0;
            frame_seq_q <= frame_seq_q + issue_height[SeqW-1:0];
          end else begin
            issue_row_q <= issue_row_q + 1'b1;
          end
        end else begin
          issue_col_q <= issue_col_q + 1'b1;
        end
      end
      if (issue != out_push) begin
        inflight_q <= issue ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
    end
  end

  // line buffers
  logic [Slots-1:0][WordW-1:0] read_data;
  logic [Slots-1:0]            write_enable;

  for (genvar s = 0; s < Slots; s++) begin : gen_line
    assign write_enable[s] = write && (write_slot_q == SlotW'(s));

    tcn_sram_1p #(
        .DEPTH(LINE_PAIRS),
        .WIDTH(WordW)
    ) u_line (
        .clk_i  (clk_i),
        .req_i  (write_enable[s] || read_enable[s]),
        .we_i   (write_enable[s]),
        .addr_i (write_enable[s] ? write_col_q : issue_col_q),
        .wdata_i(beat_i.px),
        .rdata_o(read_data[s])
    );
  end

  // read data
  logic                             valid_s1;
  pair_info_t                       info_s1;
  logic       [Taps-1:0][SlotW-1:0] tap_slot_s1;
  logic                             valid_s2;
  pair_info_t                       info_s2;
  column_t                          column_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (flush_i) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      info_s1     <= issue_info;
      tap_slot_s1 <= tap_slot;
    end
    if (valid_s1) begin
      info_s2 <= info_s1;
      for (int t = 0; t < Taps; t++) begin
        column_s2[t] <= read_data[tap_slot_s1[t]];
      end
    end
  end

  // window; the pairs beyond the frame edges are never selected below
  column_t    left_q;
  column_t    middle_q;
  column_t    right;
  logic       pending_q;
  pair_info_t pending_info_q;
  logic       emit;
  logic       valid_s3;
  pair_info_t info_s3;
  window_t    window_s3;

  assign emit  = pending_q && (valid_s2 || pending_info_q.col_last);
  assign right = (valid_s2 && !info_s2.col_first) ? column_s2 : middle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      valid_s3  <= 1'b0;
    end else if (flush_i) begin
      pending_q <= 1'b0;
      valid_s3  <= 1'b0;
    end else begin
      valid_s3 <= emit;
      if (valid_s2) begin
        pending_q <= 1'b1;
      end else if (emit) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      info_s3 <= pending_info_q;
      for (int r = 0; r < Taps; r++) begin
        window_s3[r] <= {right[r], middle_q[r], left_q[r]};
      end
    end
    if (valid_s2) begin
      pending_info_q <= info_s2;
      middle_q       <= column_s2;
      left_q         <= info_s2.col_first ? column_s2 : middle_q;
    end
  end

  // columns outside the frame are taken at the opposite offset
  function automatic int neighbor_column(int center_column, int offset, logic first, logic last);
    int target;
    target = center_column + offset;
    if ((first && target < Center) || (last && target > Center + 1)) begin
      return center_column - offset;
    end
    return target;
  endfunction

  // neighbor range
  logic                                   valid_s4;
  pair_info_t                             info_s4;
  logic       [1:0][PIX_W-1:0]            pixel_s4;
  logic       [1:0][      1:0][PIX_W-1:0] high_s4;
  logic       [1:0][      1:0][PIX_W-1:0] low_s4;
  logic       [1:0][PIX_W-1:0]            pixel_s3;
  logic       [1:0][      1:0][PIX_W-1:0] high_s3;
  logic       [1:0][      1:0][PIX_W-1:0] low_s3;
  logic                                   green_even;
  logic       [1:0]                       bayer_s3;

  assign bayer_s3   = ring_q[info_s3.frame].bayer;
  assign green_even = (bayer_s3 == 2'd0 || bayer_s3 == 2'd3) ? info_s3.row_odd : !info_s3.row_odd;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic [Neighbors-1:0][PIX_W-1:0] near;
      logic [          3:0][PIX_W-1:0] high_pairs;
      logic [          3:0][PIX_W-1:0] low_pairs;
      logic                            green;
      int                              cx;
      cx    = Center + e;
      green = (e == 0) ? green_even : !green_even;
      pixel_s3[e] = window_s3[Center][cx];
      near[0] = window_s3[Center][neighbor_column(cx, -2, info_s3.col_first, info_s3.col_last)];
      near[1] = window_s3[Center][neighbor_column(cx, 2, info_s3.col_first, info_s3.col_last)];
      near[2] = window_s3[0][cx];
      near[3] = window_s3[4][cx];
      if (green) begin
        near[4] = window_s3[1][neighbor_column(cx, -1, info_s3.col_first, info_s3.col_last)];
        near[5] = window_s3[1][neighbor_column(cx, 1, info_s3.col_first, info_s3.col_last)];
        near[6] = window_s3[3][neighbor_column(cx, -1, info_s3.col_first, info_s3.col_last)];
        near[7] = window_s3[3][neighbor_column(cx, 1, info_s3.col_first, info_s3.col_last)];
      end else begin
        near[4] = window_s3[0][neighbor_column(cx, -2, info_s3.col_first, info_s3.col_last)];
        near[5] = window_s3[0][neighbor_column(cx, 2, info_s3.col_first, info_s3.col_last)];
        near[6] = window_s3[4][neighbor_column(cx, -2, info_s3.col_first, info_s3.col_last)];
        near[7] = window_s3[4][neighbor_column(cx, 2, info_s3.col_first, info_s3.col_last)];
      end
      for (int k = 0; k < 4; k++) begin
        high_pairs[k] = max2(near[2*k], near[2*k+1]);
        low_pairs[k]  = min2(near[2*k], near[2*k+1]);
      end
      high_s3[e][0] = max2(high_pairs[0], high_pairs[1]);
      high_s3[e][1] = max2(high_pairs[2], high_pairs[3]);
      low_s3[e][0]  = min2(low_pairs[0], low_pairs[1]);
      low_s3[e][1]  = min2(low_pairs[2], low_pairs[3]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4 <= 1'b0;
    end else if (flush_i) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      info_s4  <= info_s3;
      pixel_s4 <= pixel_s3;
      high_s4  <= high_s3;
      low_s4   <= low_s3;
    end
  end

  // replacement
  logic                              valid_s5;
  pair_info_t                        info_s5;
  logic       [      1:0][PIX_W-1:0] fixed_s5;
  logic       [      1:0][PIX_W-1:0] fixed_s4;
  logic                              defect_s4;
  logic       [PIX_W-1:0]            threshold_s4;

  assign defect_s4    = ring_q[info_s4.frame].defect;
  assign threshold_s4 = ring_q[info_s4.frame].threshold;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic [PIX_W-1:0] high;
      logic [PIX_W-1:0] low;
      logic [  PIX_W:0] high_limit;
      logic [  PIX_W:0] low_limit;
      high       = max2(high_s4[e][0], high_s4[e][1]);
      low        = min2(low_s4[e][0], low_s4[e][1]);
      high_limit = {1'b0, high} + {1'b0, threshold_s4};
      low_limit  = {1'b0, pixel_s4[e]} + {1'b0, threshold_s4};
      if (!defect_s4) begin
        fixed_s4[e] = pixel_s4[e];
      end else if ({1'b0, pixel_s4[e]} > high_limit) begin
        fixed_s4[e] = high;
      end else if (low_limit < {1'b0, low}) begin
        fixed_s4[e] = low;
      end else begin
        fixed_s4[e] = pixel_s4[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5 <= 1'b0;
    end else if (flush_i) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      info_s5  <= info_s4;
      fixed_s5 <= fixed_s4;
    end
  end

  // black level and pedestal
  logic       [   PIX_W-1:0]            pedestal_s5;
  logic       [CHANNELS-1:0][PIX_W-1:0] black_s5;
  out_entry_t                           out_entry;
  out_entry_t                           out_head;

  assign pedestal_s5 = ring_q[info_s5.frame].pyr.pedestal;
  assign black_s5    = ring_q[info_s5.frame].black;

  always_comb begin
    out_entry                  = '0;
    out_entry.frame            = info_s5.frame;
    out_entry.beat.row_first   = info_s5.col_first;
    out_entry.beat.row_last    = info_s5.col_last;
    out_entry.beat.frame_first = info_s5.frame_first;
    out_entry.beat.frame_last  = info_s5.frame_last;
    for (int e = 0; e < 2; e++) begin
      logic signed [PIX_W+1:0] level;
      level = $signed({2'b00, fixed_s5[e]}) + $signed({2'b00, pedestal_s5}) -
          $signed({2'b00, black_s5[{info_s5.row_odd, e[0]}]});
      if (level < 0) begin
        out_entry.beat.px[e] = '0;
      end else if (level > (PIX_W + 2)'((1 << PIX_W) - 1)) begin
        out_entry.beat.px[e] = '1;
      end else begin
        out_entry.beat.px[e] = level[PIX_W-1:0];
      end
    end
  end

  assign out_push = valid_s5;

  // the issue credit keeps this fifo from overflowing, so its in_ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (out_entry_t),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_push),
      .in_ready_o (),
      .in_data_i  (out_entry),
      .out_valid_o(px_valid_o),
      .out_ready_i(px_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign px_o          = out_head.beat;
  assign px_frame_o    = ring_q[out_head.frame].pyr;
  assign px_pyramid_o  = ring_q[out_head.frame].pyramid;
  assign px_job_last_o = ring_q[out_head.frame].job_last;
  assign frame_pop     = px_valid_o && px_ready_i && out_head.beat.frame_last;

endmodule
