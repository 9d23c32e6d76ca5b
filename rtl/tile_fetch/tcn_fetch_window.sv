module tcn_fetch_window
  import tcn_pkg::*;
  import tcn_fetch_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush_i,
    input logic                start_i,
    input logic [ WIDTH_W-1:0] width_i,
    input logic [HEIGHT_W-1:0] height_i,

    input  logic                        cmd_valid_i,
    output logic                        cmd_ready_o,
    input  tcn_fetch_win_t              cmd_i,
    input  logic           [ SEQ_W-1:0] drained_i,
    output logic                        done_o,
    output logic           [SLOT_W-1:0] free_slots_o,

    input logic                    store_we_i,
    input logic [STORE_ADDR_W-1:0] store_waddr_i,
    input logic [  AXI_DATA_W-1:0] store_wdata_i,

    output logic          win_valid_o,
    input  logic          win_ready_i,
    output tcn_win_beat_t win_o,

    output logic busy_o
);

  localparam int unsigned OutFifoDepth = 4;

  typedef logic signed [COORD_W-1:0] coord_t;

  typedef enum logic [1:0] {
    StIdle,
    StSetup,
    StPrime,
    StRead
  } state_e;

  state_e                                                                          state_q;
  logic           [                  WIDTH_W-1:0]                                  width_q;
  logic           [                 HEIGHT_W-1:0]                                  height_q;
  tcn_fetch_win_t                                                                  cmd_q;
  logic           [ROW_BEATS*WIN_PX_PER_BEAT-1:0][  WIN_COL_W-1:0]                 column_q;
  coord_t                                                                          row_offset_q;
  logic           [                    SEQ_W-1:0]                                  row_wait_q;
  logic           [                    SEQ_W-1:0]                                  needed_q;

  // row reads
  logic           [                   SLOT_W-1:0]                                  row_q;
  coord_t                                                                          y_q;
  logic           [              ROW_BEATS_W-1:0]                                  beat_q;
  logic           [                 ROW_ID_W-1:0]                                  row_id;
  coord_t                                                                          y_source;
  coord_t                                                                          next_source;
  logic           [                   SLOT_W-1:0]                                  slot_floor;
  logic           [                   SLOT_W-1:0]                                  free_slots_q;
  logic                                                                            read;
  logic                                                                            row_end;
  logic                                                                            window_end;
  logic                                                                            done_q;
  logic                                                                            data_ready;
  logic           [             STORE_ADDR_W-1:0]                                  store_raddr;
  logic           [               AXI_DATA_W-1:0]                                  store_rdata;

  logic                                                                            read_q;
  logic                                                                            read_buffer_q;
  logic           [              ROW_BEATS_W-1:0]                                  read_beat_q;

  // two row buffers
  logic           [                          1:0][  ROW_BEATS-1:0][AXI_DATA_W-1:0] buffer_q;
  logic           [                          1:0]                                  buffer_busy_q;
  logic           [                          1:0][ROW_BEATS_W-1:0]                 buffer_count_q;
  logic           [                          1:0]                                  buffer_full;
  logic           [                          1:0]                                  buffer_last_q;

  // beat output
  logic                                                                            out_buffer_q;
  logic                                                                            out_valid_q;
  logic           [              ROW_BEATS_W-1:0]                                  out_beat_q;
  logic                                                                            out_last_row_q;
  logic           [                      WIN-1:0][      PIX_W-1:0]                 pixels_q;
  logic           [     ROW_BEATS*AXI_DATA_W-1:0]                                  row_bits;
  logic           [                WIN*PIX_W-1:0]                                  aligned;
  logic                                                                            out_push;
  logic                                                                            out_fifo_ready;
  logic                                                                            take;
  tcn_win_beat_t                                                                   beat;
  logic           [          WIN_PX_PER_BEAT-1:0][  WIN_COL_W-1:0]                 lane_column;
  logic           [          WIN_PX_PER_BEAT-1:0]                                  lane_valid;
  logic                                                                            pipeline_empty;

  assign pipeline_empty = (buffer_busy_q == '0) && !out_valid_q && !read_q;
  assign cmd_ready_o    = (state_q == StIdle) && pipeline_empty;
  assign data_ready     = !cmd_q.reads || ($signed(drained_i - needed_q) >= 0);

  // the parity is masked rather than taken as y[0], because the synthesis front end sign-extends
  // a bit of a signed operand and would map row -1 to -1
  function automatic coord_t source_row(coord_t y);
    if (y < 0) begin
      return y & coord_t'(1);
    end
    if (y >= coord_t'(height_q)) begin
      return coord_t'(height_q) - 16'sd2 + (y & coord_t'(1));
    end
    return y;
  endfunction

  // frame row of the current window row, edges replicated by colour
  assign y_source = source_row(y_q);

  // store rows below the smaller slot of this row and the next are never read
  // again by the window, so the next tile of this frame may refill them.
  assign next_source = source_row(y_q + 16'sd1);
  assign slot_floor = SLOT_W'(((next_source < y_source) ? next_source : y_source) - cmd_q.row_lo);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_slots_q <= '0;
    end else if (flush_i || state_q != StRead) begin
      free_slots_q <= '0;
    end else begin
      free_slots_q <= slot_floor;
    end
  end

  assign free_slots_o = (state_q == StRead) ? free_slots_q : '0;

  assign row_id = ROW_ID_W'(y_source + row_offset_q);
  assign read = (state_q == StRead) && ((beat_q != '0) || (!buffer_busy_q[row_q[0]] && data_ready));
  assign row_end = read && (beat_q == cmd_q.beats);
  assign window_end = row_end && (row_q == SLOT_W'(WIN - 1));
  assign store_raddr = {row_id, RING_W'(cmd_q.ring + RING_W'(beat_q))};

  // done follows the last read by a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (flush_i) begin
      done_q <= 1'b0;
    end else begin
      done_q <= window_end;
    end
  end

  assign done_o = done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      row_q   <= '0;
      beat_q  <= '0;
    end else if (flush_i) begin
      state_q <= StIdle;
      row_q   <= '0;
      beat_q  <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (cmd_valid_i && cmd_ready_o) begin
            state_q <= StSetup;
          end
        end
        StSetup: state_q <= StPrime;
        StPrime: begin
          state_q <= StRead;
          row_q   <= '0;
          beat_q  <= '0;
        end
        StRead: begin
          if (read) begin
            beat_q <= row_end ? '0 : beat_q + 1'b1;
            if (row_end) begin
              row_q <= row_q + 1'b1;
            end
            if (window_end) begin
              state_q <= StIdle;
            end
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      width_q  <= width_i;
      height_q <= height_i;
    end
    if (cmd_valid_i && cmd_ready_o) begin
      cmd_q <= cmd_i;
    end
    if (state_q == StSetup) begin
      row_offset_q <= coord_t'({cmd_q.frame, 5'b0}) + coord_t'({cmd_q.frame, 2'b0}) - cmd_q.row_lo;
      row_wait_q   <= cmd_q.row_seq + 1'b1 - SEQ_W'(cmd_q.row_lo);
      y_q          <= cmd_q.y0;
      for (int c = 0; c < ROW_BEATS * WIN_PX_PER_BEAT; c++) begin
        column_q[c] <= (c < WIN) ?
            WIN_COL_W'(source_column(cmd_q.x0 + coord_t'(c)) - cmd_q.col_lo) : '0;
      end
    end
    if (state_q == StPrime) begin
      needed_q <= SEQ_W'(y_source) + row_wait_q;
    end
    if (row_end) begin
      y_q      <= y_q + 1'b1;
      needed_q <= SEQ_W'(next_source) + row_wait_q;
    end
  end

  function automatic coord_t source_column(coord_t x);
    if (x < 0) begin
      return x & coord_t'(1);
    end
    if (x >= coord_t'(width_q)) begin
      return coord_t'(width_q) - 16'sd2 + (x & coord_t'(1));
    end
    return x;
  endfunction

  // row store
  tcn_sram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(AXI_DATA_W),
      .READ_HOLD(1'b0)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (store_we_i),
      .wlane_i(1'b1),
      .waddr_i(store_waddr_i),
      .wdata_i(store_wdata_i),
      .re_i   (read),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  // collect row beats
  for (genvar i = 0; i < 2; i++) begin : g_full
    assign buffer_full[i] = buffer_busy_q[i] && (buffer_count_q[i] == cmd_q.beats + 1'b1);
  end

  assign take = buffer_full[out_buffer_q]
                && (!out_valid_q || (out_push && out_beat_q == ROW_BEATS_W'(ROW_BEATS - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q         <= 1'b0;
      buffer_busy_q  <= '0;
      buffer_count_q <= '0;
      out_buffer_q   <= 1'b0;
      out_valid_q    <= 1'b0;
      out_beat_q     <= '0;
    end else if (flush_i) begin
      read_q         <= 1'b0;
      buffer_busy_q  <= '0;
      buffer_count_q <= '0;
      out_buffer_q   <= 1'b0;
      out_valid_q    <= 1'b0;
      out_beat_q     <= '0;
    end else begin
      read_q <= read;
      if (read && beat_q == '0) begin
        buffer_busy_q[row_q[0]] <= 1'b1;
      end
      if (read_q) begin
        buffer_count_q[read_buffer_q] <= buffer_count_q[read_buffer_q] + 1'b1;
      end
      if (take) begin
        buffer_busy_q[out_buffer_q]  <= 1'b0;
        buffer_count_q[out_buffer_q] <= '0;
        out_buffer_q                 <= !out_buffer_q;
      end
      if (take) begin
        out_valid_q <= 1'b1;
        out_beat_q  <= '0;
      end else if (out_push) begin
        if (out_beat_q == ROW_BEATS_W'(ROW_BEATS - 1)) begin
          out_valid_q <= 1'b0;
        end
        out_beat_q <= out_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_buffer_q <= row_q[0];
      read_beat_q   <= beat_q;
    end
    if (read && beat_q == '0) begin
      buffer_last_q[row_q[0]] <= (row_q == SLOT_W'(WIN - 1));
    end
    if (read_q) begin
      buffer_q[read_buffer_q][read_beat_q] <= store_rdata;
    end
    if (take) begin
      pixels_q       <= aligned;
      out_last_row_q <= buffer_last_q[out_buffer_q];
    end
  end

  // byte align so that pixel k is the k-th 12-bit field
  assign row_bits = buffer_q[out_buffer_q];
  assign aligned  = row_bits[{3'b0, cmd_q.shift, 3'b0}+:WIN*PIX_W];

  // column select
  // the beat picks each lane's column index ahead of the pixel multiplexer, so that one
  // pixel multiplexer is built per lane rather than one per window column
  always_comb begin
    beat.frame = cmd_q.frame;
    beat.last  = out_last_row_q && (out_beat_q == ROW_BEATS_W'(ROW_BEATS - 1));
    for (int k = 0; k < WIN_PX_PER_BEAT; k++) begin
      lane_column[k] = '0;
      lane_valid[k]  = 1'b0;
      for (int b = 0; b < ROW_BEATS; b++) begin
        if (out_beat_q == ROW_BEATS_W'(b) && (b * WIN_PX_PER_BEAT + k) < WIN) begin
          lane_column[k] = column_q[b*WIN_PX_PER_BEAT+k];
          lane_valid[k]  = 1'b1;
        end
      end
      beat.px[k] = lane_valid[k] ? pixels_q[lane_column[k]] : '0;
    end
  end

  assign out_push = out_valid_q && out_fifo_ready;

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (tcn_win_beat_t),
      .DEPTH(OutFifoDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_push),
      .in_ready_o (out_fifo_ready),
      .in_data_i  (beat),
      .out_valid_o(win_valid_o),
      .out_ready_i(win_ready_i),
      .out_data_o (win_o),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign busy_o = (state_q != StIdle) || !pipeline_empty || win_valid_o;

endmodule
