module tcn_ltm_apply_ring
  import tcn_pkg::AXI_DATA_W;
  import tcn_ltm_pkg::*;
  import tcn_ltm_apply_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // the pass start is decoded here, so the start flops take it from the port
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              pass_start_i,
    input tcn_ltm_pass_t                     pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              active_i,
    input logic                              plane_i,
    input logic          [PLANE_COUNT_W-1:0] plane_width_i,
    input logic          [  PLANE_ROW_W-1:0] plane_height_i,
    input logic          [  QUAD_ROWS_W-1:0] quad_height_i,

    input  logic             plane_valid_i,
    output logic             plane_ready_o,
    // only the data and the frame end of a beat are used; rows are counted here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_ltm_rd_beat_t plane_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic               col_valid_o,
    input  logic               col_ready_i,
    output tcn_ltm_apply_col_t col_o
);

  localparam int unsigned WordsPerBeat = AXI_DATA_W / PLANE_WORD_W;
  localparam int unsigned WordW = $clog2(WordsPerBeat);
  localparam int unsigned RamWidth = RING_ROWS * PLANE_WORD_W;
  localparam int unsigned ColDepth = 4;
  localparam int unsigned ColCountW = $clog2(ColDepth + 1);
  localparam int unsigned LimitW = PLANE_ROW_W + 1;
  localparam int unsigned OffsetW = 3;
  localparam int unsigned SlotSumW = RING_SLOT_W + 2;

  typedef logic signed [OffsetW-1:0] offset_t;

  // tap rows of an even quad row (b - 2, b, b + 2) and of an odd one (b - 1, b + 2)
  localparam offset_t EvenOffset[TAP_ROWS] = '{-3'sd2, 3'sd0, 3'sd2};
  localparam offset_t OddOffset[TAP_ROWS] = '{-3'sd1, 3'sd2, 3'sd2};

  function automatic logic [RING_SLOT_W-1:0] next_slot(logic [RING_SLOT_W-1:0] slot);
    return (slot == RING_SLOT_W'(RING_ROWS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // writer
  logic               [  AXI_DATA_W-1:0]                  beat_q;
  logic                                                   beat_valid_q;
  logic               [       WordW-1:0]                  word_q;
  logic               [ PLANE_COL_W-1:0]                  write_col_q;
  logic               [ PLANE_ROW_W-1:0]                  write_row_q;
  logic               [PLANE_WORD_W-1:0][  RING_ROWS-1:0] write_lane_q;
  logic               [    RamWidth-1:0]                  write_mask;
  logic               [    RamWidth-1:0]                  write_data;
  logic               [      LimitW-1:0]                  write_limit;
  logic                                                   write_allowed;
  logic                                                   write;
  logic                                                   write_row_end;
  logic                                                   write_beat_end;
  logic               [PLANE_WORD_W-1:0]                  write_word;

  // reader
  logic               [ QUAD_ROWS_W-1:0]                  read_row_q;
  logic               [ PLANE_COL_W-1:0]                  read_col_q;
  logic               [ RING_SLOT_W-1:0]                  base_slot_q;
  logic                                                   read_pending_q;
  logic                                                   read_zero_q;
  logic               [    TAP_ROWS-1:0][RING_SLOT_W-1:0] read_slot_q;
  logic               [ PLANE_ROW_W-1:0]                  base_row;
  logic               [      LimitW-1:0]                  needed_row;
  logic                                                   rows_ready;
  logic                                                   read_credit;
  logic                                                   read;
  logic                                                   read_row_end;
  logic               [    TAP_ROWS-1:0][RING_SLOT_W-1:0] read_slot;
  logic               [    RamWidth-1:0]                  ram_rdata;
  tcn_ltm_apply_col_t                                     read_col;
  logic               [   ColCountW-1:0]                  col_count;

  logic                                                   start;
  logic                                                   open_q;

  assign start = pass_start_i && ((pass_i.kind == PASS_APPLY) || (pass_i.kind == PASS_FUSED));

  // the plane is taken from the pass start up to its last beat, so the ready comes from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (flush_i) begin
      open_q <= 1'b0;
    end else if (start) begin
      open_q <= pass_i.gain_in;
    end else if (plane_valid_i && plane_ready_o && plane_beat_i.frame_last) begin
      open_q <= 1'b0;
    end
  end

  // plane beats, one word written per cycle
  assign plane_ready_o  = open_q && !beat_valid_q;

  // row r replaces row r - 6, which quad row 2r - 8 reads last, so it waits for quad row 2r - 6
  assign write_limit    = LimitW'(read_row_q >> 1) + LimitW'(RING_ROWS - 2);
  assign write_allowed  = beat_valid_q && (LimitW'(write_row_q) < write_limit);
  assign write_row_end  = (PLANE_COUNT_W'(write_col_q) == plane_width_i - 1'b1);
  assign write_beat_end = (word_q == WordW'(WordsPerBeat - 1)) || write_row_end;
  assign write_word     = beat_q[word_q*PLANE_WORD_W+:PLANE_WORD_W];

  // the RAM leaves a read of the word being written undefined, so the write waits a cycle
  assign write          = write_allowed && !(read && plane_i && (read_col_q == write_col_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      word_q       <= '0;
      write_col_q  <= '0;
      write_row_q  <= '0;
    end else if (flush_i || start) begin
      beat_valid_q <= 1'b0;
      word_q       <= '0;
      write_col_q  <= '0;
      write_row_q  <= '0;
    end else begin
      if (plane_valid_i && plane_ready_o) begin
        beat_valid_q <= 1'b1;
        word_q       <= '0;
      end else if (write) begin
        word_q <= word_q + 1'b1;
        if (write_beat_end) begin
          beat_valid_q <= 1'b0;
        end
      end
      if (write) begin
        write_col_q <= write_row_end ? '0 : write_col_q + 1'b1;
        if (write_row_end) begin
          write_row_q <= write_row_q + 1'b1;
        end
      end
    end
  end

  // The ring slot being written is held one-hot in one rotating copy per bit of a word, so
  // every write mask pin of the RAM comes from its own flop with a fanout of one per macro
  // row. The copies never see each other's outputs, so synthesis cannot merge them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_lane_q <= {PLANE_WORD_W{RING_ROWS'(1)}};
    end else if (flush_i || start) begin
      write_lane_q <= {PLANE_WORD_W{RING_ROWS'(1)}};
    end else if (write && write_row_end) begin
      for (int b = 0; b < PLANE_WORD_W; b++) begin
        write_lane_q[b] <= {write_lane_q[b][RING_ROWS-2:0], write_lane_q[b][RING_ROWS-1]};
      end
    end
  end

  // Lanes that are not written get zero data. Each lane's copy of the word then has its own
  // gate, which drives one pin per macro row instead of one per lane and macro row.
  always_comb begin
    for (int lane = 0; lane < RING_ROWS; lane++) begin
      for (int b = 0; b < PLANE_WORD_W; b++) begin
        write_mask[lane*PLANE_WORD_W+b] = write_lane_q[b][lane];
        write_data[lane*PLANE_WORD_W+b] = write_word[b] && write_lane_q[b][lane];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (plane_valid_i && plane_ready_o) begin
      beat_q <= plane_beat_i.data;
    end
  end

  // tap rows of the quad row being read, clamped to the plane
  assign base_row = PLANE_ROW_W'(read_row_q >> 1);
  assign needed_row = (LimitW'(base_row) + LimitW'(2) < LimitW'(plane_height_i))
                    ? LimitW'(base_row) + LimitW'(2) : LimitW'(plane_height_i) - 1'b1;
  assign rows_ready = !plane_i || (LimitW'(write_row_q) > needed_row);

  always_comb begin
    for (int r = 0; r < TAP_ROWS; r++) begin
      offset_t                offset;
      logic    [SlotSumW-1:0] slot;
      offset = read_row_q[0] ? OddOffset[r] : EvenOffset[r];
      if ((offset < 0) && (LimitW'(base_row) < LimitW'(-offset))) begin
        offset = -offset_t'(base_row);
      end else if ((offset > 0)
                   && (LimitW'(base_row) + LimitW'(offset) >= LimitW'(plane_height_i))) begin
        offset = offset_t'(plane_height_i - 1'b1 - base_row);
      end
      slot = SlotSumW'(base_slot_q) + SlotSumW'(RING_ROWS) + SlotSumW'(offset);
      if (slot >= SlotSumW'(2 * RING_ROWS)) begin
        slot = slot - SlotSumW'(2 * RING_ROWS);
      end else if (slot >= SlotSumW'(RING_ROWS)) begin
        slot = slot - SlotSumW'(RING_ROWS);
      end
      read_slot[r] = RING_SLOT_W'(slot);
    end
  end

  // column reads, one per coarse column of each quad row, kept within the column FIFO
  assign read_credit  = (32'(col_count) + 32'(read_pending_q)) < ColDepth;
  assign read_row_end = (PLANE_COUNT_W'(read_col_q) == plane_width_i - 1'b1);
  assign read         = active_i && (read_row_q < quad_height_i) && rows_ready && read_credit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q     <= '0;
      read_col_q     <= '0;
      base_slot_q    <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i || start) begin
      read_row_q     <= '0;
      read_col_q     <= '0;
      base_slot_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read;
      if (read) begin
        read_col_q <= read_row_end ? '0 : read_col_q + 1'b1;
        if (read_row_end) begin
          read_row_q <= read_row_q + 1'b1;
          if (read_row_q[0]) begin
            base_slot_q <= next_slot(base_slot_q);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_slot_q <= read_slot;
      read_zero_q <= !plane_i;
    end
  end

  // ring: one word per coarse column, one lane per ring row
  tcn_sram_1r1w #(
      .DEPTH(PLANE_MAX_WIDTH),
      .WIDTH(RamWidth),
      .LANES(RamWidth)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (write),
      .wlane_i(write_mask),
      .waddr_i(write_col_q),
      .wdata_i(write_data),
      .re_i   (read && plane_i),
      .raddr_i(read_col_q),
      .rdata_o(ram_rdata)
  );

  // without a plane every sample reads as zero
  always_comb begin
    for (int r = 0; r < TAP_ROWS; r++) begin
      read_col[r] = read_zero_q ? '0 : ram_rdata[read_slot_q[r]*PLANE_WORD_W+:PLANE_WORD_W];
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  tcn_fifo #(
      .T    (tcn_ltm_apply_col_t),
      .DEPTH(ColDepth)
  ) u_cols (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (),
      .in_data_i  (read_col),
      .out_valid_o(col_valid_o),
      .out_ready_i(col_ready_i),
      .out_data_o (col_o),
      .count_o    (col_count)
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
