module tcn_fetch_sched
  import tcn_pkg::*;
  import tcn_fetch_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           flush_i,
    input logic           start_i,
    input tcn_fetch_job_t job_i,

    input  logic                      vec_valid_i,
    output logic                      vec_ready_o,
    input  tcn_vec_t [MAX_FRAMES-1:0] vec_i,

    output logic      tile_valid_o,
    input  logic      tile_ready_i,
    output tcn_tile_t tile_o,

    output logic           req_valid_o,
    input  logic           req_ready_i,
    output tcn_fetch_req_t req_o,

    output logic                        win_valid_o,
    input  logic                        win_ready_i,
    output tcn_fetch_win_t              win_o,
    input  logic                        win_done_i,
    input  logic           [SLOT_W-1:0] free_slots_i,

    output logic busy_o
);

  localparam int unsigned PageBeats = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned PageW = $clog2(PageBeats) + 1;
  localparam int unsigned RunW = RING_W + 1;
  localparam int unsigned WindowCountW = 4;

  typedef enum logic [3:0] {
    StIdle,
    StTile,
    StGeometry1,
    StGeometry2,
    StGeometry3,
    StGeometry4,
    StRows,
    StCommand,
    StNext
  } state_e;

  typedef logic signed [COORD_W-1:0] coord_t;

  function automatic coord_t clamp(coord_t value, coord_t low, coord_t high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  // last beat of a pixel pair
  function automatic logic [BEAT_INDEX_W-1:0] end_beat(logic [COORD_W-2:0] pair);
    logic [COORD_W:0] pair_byte;
    pair_byte = (COORD_W + 1)'(pair) + (COORD_W + 1)'({pair, 1'b0}) + (COORD_W + 1)'(2);
    return BEAT_INDEX_W'(pair_byte >> 4);
  endfunction

  state_e                                         state_q;

  // job
  logic      [     WIDTH_W-1:0]                   width_q;
  logic      [    HEIGHT_W-1:0]                   height_q;
  logic      [     COUNT_W-1:0]                   frames_q;
  logic      [     FRAME_W-1:0]                   ref_q;
  logic                                           align_q;
  logic      [  AXI_ADDR_W-1:0]                   in_base_q;
  logic      [            31:0]                   frame_pitch_q;
  logic      [            15:0]                   raw_stride_q;
  logic      [    TILE_COL_W:0]                   tile_cols_q;
  logic      [    TILE_ROW_W:0]                   tile_rows_q;

  // tile walk
  logic      [  TILE_COL_W-1:0]                   col_q;
  logic      [  TILE_ROW_W-1:0]                   row_q;
  logic      [TILE_INDEX_W-1:0]                   index_q;
  logic      [     COUNT_W-1:0]                   order_q;
  tcn_vec_t  [  MAX_FRAMES-1:0]                   tile_vec_q;
  logic                                           last_col;
  logic                                           last_row;

  // vector sets, current one and the one after it
  logic                                           vec_now_valid_q;
  tcn_vec_t  [  MAX_FRAMES-1:0]                   vec_now_q;
  logic                                           vec_next_valid_q;
  tcn_vec_t  [  MAX_FRAMES-1:0]                   vec_next_q;
  logic                                           vec_take;
  logic                                           vec_accept;
  tcn_vec_t  [  MAX_FRAMES-1:0]                   vec_masked;

  // reuse per frame
  logic      [  MAX_FRAMES-1:0]                   held_valid_q;
  tcn_vec_t  [  MAX_FRAMES-1:0]                   held_vec_q;
  logic      [  MAX_FRAMES-1:0][BEAT_INDEX_W-1:0] held_last_q;

  // window geometry
  logic      [     FRAME_W-1:0]                   frame;
  logic      [     FRAME_W-1:0]                   frame_q;
  tcn_vec_t                                       vec_q;
  coord_t                                         x0_q;
  coord_t                                         y0_q;
  logic                                           pair_q;
  logic                                           reuse_q;
  logic      [            34:0]                   pitch_offset_q;
  coord_t                                         col_lo_q;
  logic      [     COORD_W-2:0]                   pair_hi_q;
  logic      [     COORD_W-2:0]                   pair_hi_next_q;
  coord_t                                         row_lo_q;
  coord_t                                         row_hi_q;
  logic      [  AXI_ADDR_W-1:0]                   frame_base_q;
  logic      [BEAT_INDEX_W-1:0]                   first_beat_q;
  logic      [BEAT_INDEX_W-1:0]                   last_beat_q;
  logic      [BEAT_INDEX_W-1:0]                   last_beat_pair_q;
  logic      [             3:0]                   shift_q;
  logic      [      SLOT_W-1:0]                   rows_q;
  logic      [            28:0]                   row_offset_q;

  // row bursts
  logic      [  AXI_ADDR_W-1:0]                   row_addr_q;
  logic      [BEAT_INDEX_W-1:0]                   read_first;
  logic      [BEAT_INDEX_W-1:0]                   read_last;
  logic                                           need_read;
  logic      [BEAT_INDEX_W-1:0]                   burst_offset_q;
  logic      [        RunW-1:0]                   burst_remaining_q;
  logic      [BEAT_INDEX_W-1:0]                   row_first_q;
  logic      [        RunW-1:0]                   row_beats_q;
  logic      [      SLOT_W-1:0]                   slot_q;
  logic      [    ROW_ID_W-1:0]                   row_id_q;
  logic      [  AXI_ADDR_W-1:0]                   burst_addr;
  logic      [       PageW-1:0]                   page_left;
  logic                                           page_split;
  logic      [        RunW-1:0]                   burst_beats;
  logic      [       SEQ_W-1:0]                   seq_q;
  logic      [       SEQ_W-1:0]                   window_seq_q;
  logic                                           window_reads_q;
  logic                                           req_done;

  // windows in flight
  logic      [WindowCountW-1:0]                   pending_q;
  logic                                           window_room;
  logic                                           row_room;
  logic                                           row_room_q;
  logic      [      SLOT_W-1:0]                   slot_next;
  logic      [WindowCountW-1:0]                   pending_next;
  logic                                           cmd_push;

  logic                                           tile_push;
  logic                                           tile_fifo_ready;
  tcn_tile_t                                      tile_header;
  logic      [  TILE_DIM_W-1:0]                   tile_width;
  logic      [  TILE_DIM_W-1:0]                   tile_height;

  assign last_col = (9'(col_q) == tile_cols_q - 1'b1);
  assign last_row = (9'(row_q) == tile_rows_q - 1'b1);

  // reference first, then alternates ascending
  always_comb begin
    if (order_q == '0) begin
      frame = ref_q;
    end else if (FRAME_W'(order_q - 1'b1) < ref_q) begin
      frame = FRAME_W'(order_q - 1'b1);
    end else begin
      frame = FRAME_W'(order_q);
    end
  end

  // vector sets
  assign vec_ready_o = align_q && (state_q != StIdle) && !(vec_now_valid_q && vec_next_valid_q);
  assign vec_accept  = vec_valid_i && vec_ready_o;
  assign vec_take    = (state_q == StTile) && tile_push && align_q;

  always_comb begin
    vec_masked = '0;
    if (align_q) begin
      vec_masked = vec_now_q;
      vec_masked[ref_q] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_now_valid_q  <= 1'b0;
      vec_next_valid_q <= 1'b0;
    end else if (flush_i || (start_i && state_q == StIdle)) begin
      vec_now_valid_q  <= 1'b0;
      vec_next_valid_q <= 1'b0;
    end else begin
      if (vec_take) begin
        vec_now_valid_q  <= vec_next_valid_q || vec_accept;
        vec_next_valid_q <= vec_next_valid_q && vec_accept;
      end else if (vec_accept) begin
        vec_now_valid_q  <= 1'b1;
        vec_next_valid_q <= vec_now_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (vec_take) begin
      vec_now_q <= vec_next_valid_q ? vec_next_q : vec_i;
      if (vec_accept) begin
        vec_next_q <= vec_i;
      end
    end else if (vec_accept) begin
      if (vec_now_valid_q) begin
        vec_next_q <= vec_i;
      end else begin
        vec_now_q <= vec_i;
      end
    end
  end

  // tile headers
  assign tile_width  = (last_col && width_q[4:0] != '0) ? TILE_DIM_W'(width_q[4:0]) : TILE_DIM_W'(TILE);
  assign tile_height = (last_row && height_q[4:0] != '0) ? TILE_DIM_W'(height_q[4:0]) : TILE_DIM_W'(TILE);
  assign tile_header = '{
          index: index_q,
          col: col_q,
          row: row_q,
          width: tile_width,
          height: tile_height,
          last: last_col && last_row,
          vec: vec_masked
      };
  assign tile_push = (state_q == StTile) && tile_fifo_ready && (!align_q || vec_now_valid_q);

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (tcn_tile_t),
      .DEPTH(2)
  ) u_tile_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (tile_push),
      .in_ready_o (tile_fifo_ready),
      .in_data_i  (tile_header),
      .out_valid_o(tile_valid_o),
      .out_ready_i(tile_ready_i),
      .out_data_o (tile_o),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // reuse decision
  always_comb begin
    need_read  = !(reuse_q && (held_last_q[frame_q] >= last_beat_q));
    read_first = first_beat_q;
    if (reuse_q && (held_last_q[frame_q] >= first_beat_q)) begin
      read_first = held_last_q[frame_q] + 1'b1;
    end
    read_last = pair_q ? last_beat_pair_q : last_beat_q;
  end

  // the window of this frame one tile back must have left the store, or at
  // least the rows that the next burst refills.
  assign window_room = (32'(pending_q) <= 32'(frames_q));

  // the row room is registered from the next slot and window count, so free_slots_i is one
  // cycle old where it is used. that is safe, because the slots the window has released only
  // grow until it leaves that window, which then lowers the window count.
  always_comb begin
    slot_next = slot_q;
    if (state_q == StGeometry4 && window_room) begin
      slot_next = '0;
    end else if (req_valid_o && req_ready_i && !page_split) begin
      slot_next = slot_q + 1'b1;
    end
  end

  assign pending_next = (cmd_push == win_done_i) ? pending_q
                        : cmd_push ? pending_q + 1'b1 : pending_q - 1'b1;
  assign row_room = (32'(pending_next) < 32'(frames_q)) || (slot_next < free_slots_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_room_q <= 1'b0;
    end else if (flush_i) begin
      row_room_q <= 1'b0;
    end else begin
      row_room_q <= row_room;
    end
  end

  // row bursts, split at 4 KB pages
  assign burst_addr = row_addr_q + AXI_ADDR_W'({burst_offset_q, 4'b0});
  assign page_left = PageW'(PageBeats) - PageW'(burst_addr[11:4]);
  assign page_split = (PageW'(burst_remaining_q) > page_left);
  assign burst_beats = page_split ? RunW'(page_left) : burst_remaining_q;
  assign req_valid_o = (state_q == StRows) && row_room_q;
  assign req_o = '{
          addr: burst_addr,
          len: BURST_LEN_W'(burst_beats - 1'b1),
          row: row_id_q,
          ring: burst_offset_q[RING_W-1:0],
          row_end: !page_split
      };
  assign req_done = req_valid_o && req_ready_i && !page_split && (slot_q == rows_q - 1'b1);

  // window commands
  assign win_valid_o = (state_q == StCommand);
  assign cmd_push = win_valid_o && win_ready_i;
  assign win_o = '{
          frame: frame_q,
          x0: x0_q,
          col_lo: col_lo_q,
          y0: y0_q,
          row_lo: row_lo_q,
          ring: first_beat_q[RING_W-1:0],
          beats: ROW_BEATS_W'(last_beat_q - first_beat_q),
          shift: shift_q,
          reads: window_reads_q,
          row_seq: window_seq_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (flush_i) begin
      pending_q <= '0;
    end else if (cmd_push != win_done_i) begin
      pending_q <= cmd_push ? pending_q + 1'b1 : pending_q - 1'b1;
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      align_q      <= 1'b0;
      col_q        <= '0;
      row_q        <= '0;
      index_q      <= '0;
      order_q      <= '0;
      held_valid_q <= '0;
      seq_q        <= '0;
      slot_q       <= '0;
    end else if (flush_i) begin
      state_q      <= StIdle;
      align_q      <= 1'b0;
      col_q        <= '0;
      row_q        <= '0;
      index_q      <= '0;
      order_q      <= '0;
      held_valid_q <= '0;
      seq_q        <= '0;
      slot_q       <= '0;
    end else begin
      if (req_valid_o && req_ready_i && !page_split) begin
        seq_q <= seq_q + 1'b1;
      end
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q      <= StTile;
            align_q      <= job_i.align;
            col_q        <= '0;
            row_q        <= '0;
            index_q      <= '0;
            held_valid_q <= '0;
          end
        end
        StTile: begin
          if (tile_push) begin
            state_q <= StGeometry1;
            order_q <= '0;
          end
        end
        StGeometry1: state_q <= StGeometry2;
        StGeometry2: state_q <= StGeometry3;
        StGeometry3: state_q <= StGeometry4;
        StGeometry4: begin
          if (window_room) begin
            held_valid_q[frame_q] <= 1'b1;
            slot_q                <= '0;
            state_q               <= need_read ? StRows : StCommand;
          end
        end
        StRows: begin
          if (req_valid_o && req_ready_i && !page_split) begin
            slot_q <= slot_q + 1'b1;
            if (req_done) begin
              state_q <= StCommand;
            end
          end
        end
        StCommand: begin
          if (cmd_push) begin
            state_q <= StNext;
          end
        end
        StNext: begin
          if (order_q != frames_q - 1'b1) begin
            order_q <= order_q + 1'b1;
            state_q <= StGeometry1;
          end else begin
            index_q <= index_q + 1'b1;
            if (last_col) begin
              col_q        <= '0;
              row_q        <= row_q + 1'b1;
              held_valid_q <= '0;
            end else begin
              col_q <= col_q + 1'b1;
            end
            state_q <= (last_col && last_row) ? StIdle : StTile;
          end
        end
        default:     state_q <= StIdle;
      endcase
    end
  end

  // job fields
  always_ff @(posedge clk_i) begin
    if (start_i && state_q == StIdle) begin
      width_q       <= job_i.width;
      height_q      <= job_i.height;
      frames_q      <= job_i.frames;
      ref_q         <= job_i.ref_index;
      in_base_q     <= job_i.in_base;
      frame_pitch_q <= job_i.frame_pitch;
      raw_stride_q  <= job_i.raw_stride;
      tile_cols_q   <= job_i.tile_cols;
      tile_rows_q   <= job_i.tile_rows;
    end
    if (tile_push) begin
      tile_vec_q <= vec_masked;
    end
  end

  // geometry pipeline
  always_ff @(posedge clk_i) begin
    if (state_q == StGeometry1) begin
      frame_q <= frame;
      vec_q <= tile_vec_q[frame];
      x0_q <= coord_t'({col_q, 5'b0}) - 16'sd2 + coord_t'($signed({tile_vec_q[frame].dx, 1'b0}));
      y0_q <= coord_t'({row_q, 5'b0}) - 16'sd2 + coord_t'($signed({tile_vec_q[frame].dy, 1'b0}));
      pair_q         <= !last_col && (!align_q || (vec_now_valid_q && vec_now_q[frame] == tile_vec_q[frame])
                                      || frame == ref_q);
      reuse_q <= held_valid_q[frame] && (held_vec_q[frame] == tile_vec_q[frame]);
      pitch_offset_q <= (frame[0] ? 35'(frame_pitch_q) : '0)
                        + (frame[1] ? 35'({frame_pitch_q, 1'b0}) : '0)
                        + (frame[2] ? 35'({frame_pitch_q, 2'b0}) : '0);
    end
    if (state_q == StGeometry2) begin
      col_lo_q <= clamp(x0_q, '0, coord_t'(width_q) - 16'sd2);
      pair_hi_q <= (COORD_W - 1)'(clamp(x0_q + 16'sd35, 16'sd1, coord_t'(width_q) - 16'sd1) >>> 1);
      pair_hi_next_q <= (COORD_W - 1)'(clamp(
          x0_q + 16'sd67, 16'sd1, coord_t'(width_q) - 16'sd1
      ) >>> 1);
      row_lo_q <= clamp(y0_q, '0, coord_t'(height_q) - 16'sd2);
      row_hi_q <= clamp(y0_q + 16'sd35, 16'sd1, coord_t'(height_q) - 16'sd1);
      frame_base_q <= in_base_q + AXI_ADDR_W'(pitch_offset_q);
    end
    if (state_q == StGeometry3) begin
      first_beat_q <= BEAT_INDEX_W'((col_lo_q[COORD_W-1:1] + {col_lo_q[COORD_W-1:1], 1'b0}) >> 4);
      shift_q <= 4'(col_lo_q[COORD_W-1:1] + {col_lo_q[COORD_W-1:1], 1'b0});
      last_beat_q <= end_beat(pair_hi_q);
      last_beat_pair_q <= end_beat(pair_hi_next_q);
      rows_q <= SLOT_W'(row_hi_q - row_lo_q + 1'b1);
      // the select is made unsigned, because the synthesis front end keeps the sign of a
      // part-select of coord_t and would sign-extend rows 4096 and up
      row_offset_q <= 29'($unsigned(row_lo_q[HEIGHT_W-1:0])) * 29'(raw_stride_q);
    end
    if (state_q == StGeometry4 && window_room) begin
      burst_offset_q      <= read_first;
      burst_remaining_q   <= RunW'(read_last - read_first + 1'b1);
      row_first_q         <= read_first;
      row_beats_q         <= RunW'(read_last - read_first + 1'b1);
      window_seq_q        <= seq_q;
      window_reads_q      <= need_read;
      held_vec_q[frame_q] <= vec_q;
      if (need_read) begin
        held_last_q[frame_q] <= read_last;
      end
    end
    if (req_valid_o && req_ready_i) begin
      if (page_split) begin
        burst_offset_q    <= burst_offset_q + BEAT_INDEX_W'(page_left);
        burst_remaining_q <= burst_remaining_q - RunW'(page_left);
      end else begin
        burst_offset_q    <= row_first_q;
        burst_remaining_q <= row_beats_q;
      end
    end
  end

  // reset although every job loads them before use, because the synthesized load also reads
  // the old value and an unknown one then reaches the read and store addresses in gate-level
  // simulation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_addr_q <= '0;
      row_id_q   <= '0;
    end else if (state_q == StGeometry4 && window_room) begin
      row_addr_q <= frame_base_q + AXI_ADDR_W'(row_offset_q);
      row_id_q   <= ROW_ID_W'({frame_q, 5'b0}) + ROW_ID_W'({frame_q, 2'b0});
    end else if (req_valid_o && req_ready_i && !page_split) begin
      row_addr_q <= row_addr_q + AXI_ADDR_W'(raw_stride_q);
      row_id_q   <= row_id_q + 1'b1;
    end
  end

  assign busy_o = (state_q != StIdle) || (pending_q != '0);

endmodule
