module tcn_ingress_pyramid
  import tcn_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                                  px_valid_i,
    output logic                                  px_ready_o,
    input  logic           [      1:0][PIX_W-1:0] px_i,
    input  logic                                  px_first_i,
    input  logic                                  px_last_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the tag, sizes, arithmetic settings and the pyramid part of the layout are used
    input  tcn_pyr_frame_t                        frame_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                  py_req_valid_o,
    input  logic                                  py_req_ready_i,
    output tcn_wreq_t                             py_req_o,
    output logic                                  py_dat_valid_o,
    input  logic                                  py_dat_ready_i,
    output tcn_wdat_t                             py_dat_o,
    output logic                                  py_frame_written_o,
    output logic           [TAG_W-1:0]            py_frame_written_tag_o,
    output logic                                  py_idle_o
);

  localparam int unsigned Levels = 3;
  localparam int unsigned LevelW = 2;
  localparam int unsigned Slots = 2;
  localparam int unsigned SlotW = 1;
  localparam int unsigned BeatW = WIDTH_W - 1;
  localparam int unsigned LinePack = 4;
  localparam int unsigned LaneW = $clog2(LinePack);
  localparam int unsigned LineDepth = MAX_WIDTH / 2 / LinePack;
  localparam int unsigned LineAddrW = $clog2(LineDepth);
  localparam int unsigned PairW = PIX_W + 2;
  localparam int unsigned Sum4W = PIX_W + 3;
  localparam int unsigned ProductW = Sum4W + GAIN_W + 1;
  localparam int unsigned G1Shift = 10;
  localparam int unsigned G1ShiftedW = ProductW - G1Shift;
  localparam logic signed [ProductW-1:0] G1Round = ProductW'(1 << (G1Shift - 1));
  localparam int unsigned G2MaxWidth = MAX_WIDTH / 8;
  localparam int unsigned G3MaxWidth = MAX_WIDTH / 32;
  localparam logic [Levels-1:0] AllLevels = '1;

  typedef struct packed {
    logic [TAG_W-1:0]                  tag;
    logic [GAIN_W-1:0]                 gain;
    logic [PIX_W-1:0]                  pedestal;
    logic [CEIL_W-1:0]                 ceiling;
    logic [Levels-1:0][AXI_ADDR_W-1:0] base;
    logic [Levels-1:0][15:0]           stride;
  } slot_context_t;

  typedef struct packed {
    logic [BeatW-1:0]    col;
    logic                col_last;
    logic [HEIGHT_W-1:0] row;
    logic                row_last;
    logic [SlotW-1:0]    slot;
  } position_t;

  typedef enum logic [1:0] {
    ArbIdle,
    ArbRequest,
    ArbData
  } arbiter_state_e;

  // clock gate
  logic                                                          gate_enable;
  logic                                                          clk_gated;
  logic                                                          idle;

  // frame intake
  logic                                                          in_frame_q;
  logic           [     SlotW-1:0]                               alloc_slot_q;
  logic           [     SlotW-1:0]                               frame_slot_q;
  logic           [     Slots-1:0]                               slot_busy_q;
  logic           [     BeatW-1:0]                               col_q;
  logic           [  HEIGHT_W-1:0]                               row_q;
  logic           [     BeatW-1:0]                               last_col_q;
  logic           [  HEIGHT_W-1:0]                               last_row_q;
  slot_context_t                                                 context_q             [Slots];
  slot_context_t                                                 incoming;

  logic                                                          writers_have_space;
  logic                                                          accept;
  logic                                                          take;
  logic                                                          frame_start;
  logic           [     BeatW-1:0]                               col_now;
  logic           [     BeatW-1:0]                               last_col_now;
  logic           [  HEIGHT_W-1:0]                               row_now;
  logic           [  HEIGHT_W-1:0]                               last_row_now;
  logic           [     SlotW-1:0]                               slot_now;

  // quad sum and gain
  logic                                                          line_read;
  logic                                                          line_write;
  logic           [ LineAddrW-1:0]                               line_waddr;
  logic           [  LinePack-1:0][   PairW-1:0]                 line_wdata;
  logic           [  LinePack-1:0][   PairW-1:0]                 line_rdata;
  logic           [  LinePack-1:0][   PairW-1:0]                 line_word_q;
  logic           [     LaneW-1:0]                               write_lane;

  logic                                                          valid_s1;
  logic           [           1:0][   PIX_W-1:0]                 px_s1;
  position_t                                                     position_s1;

  logic                                                          valid_s2;
  logic                                                          odd_s2;
  logic signed    [     PairW-1:0]                               pair_s2;
  logic           [  LinePack-1:0][   PairW-1:0]                 stored_s2;
  position_t                                                     position_s2;

  logic                                                          valid_s3;
  logic signed    [     Sum4W-1:0]                               sum4_s3;
  logic           [    GAIN_W-1:0]                               gain_s3;
  position_t                                                     position_s3;

  logic                                                          valid_s4;
  logic signed    [  ProductW-1:0]                               product_s4;
  position_t                                                     position_s4;
  logic signed    [G1ShiftedW-1:0]                               shifted_s4;
  logic           [    CEIL_W-1:0]                               ceiling_s4;

  logic                                                          valid_s5;
  logic           [    GRAY_W-1:0]                               g1_s5;
  position_t                                                     position_s5;

  // levels
  logic           [    Levels-1:0]                               level_valid;
  logic           [    Levels-1:0][  GRAY_W-1:0]                 level_pixel;
  logic           [    Levels-1:0][ WIDTH_W-1:0]                 level_col;
  logic           [    Levels-1:0]                               level_col_last;
  logic           [    Levels-1:0][HEIGHT_W-1:0]                 level_row;
  logic           [    Levels-1:0]                               level_row_last;
  logic           [    Levels-1:0][   SlotW-1:0]                 level_slot;
  logic           [    Levels-2:0]                               filter_busy;

  // writers
  logic           [    Levels-1:0][   Slots-1:0][AXI_ADDR_W-1:0] writer_base;
  logic           [    Levels-1:0][   Slots-1:0][          15:0] writer_stride;
  logic           [     Slots-1:0][   TAG_W-1:0]                 slot_tag;
  logic           [    Levels-1:0]                               writer_req_valid;
  logic           [    Levels-1:0]                               writer_req_ready;
  tcn_wreq_t      [    Levels-1:0]                               writer_req;
  logic           [    Levels-1:0][   SlotW-1:0]                 writer_req_slot;
  logic           [    Levels-1:0]                               writer_req_frame_last;
  logic           [    Levels-1:0]                               writer_dat_valid;
  logic           [    Levels-1:0]                               writer_dat_ready;
  tcn_wdat_t      [    Levels-1:0]                               writer_dat;
  logic           [    Levels-1:0]                               writer_space;
  logic           [    Levels-1:0]                               writer_busy;

  // arbiter
  arbiter_state_e                                                state_q;
  logic           [    LevelW-1:0]                               grant_q;
  logic           [    LevelW-1:0]                               pick;
  logic                                                          pick_valid;
  tcn_wreq_t                                                     req_q;
  logic           [     SlotW-1:0]                               req_slot_q;
  logic                                                          req_frame_last_q;
  logic                                                          burst_end;
  logic           [     Slots-1:0][  Levels-1:0]                 level_done_q;
  logic           [    Levels-1:0]                               level_done_next;
  logic                                                          frame_done;
  logic                                                          written_q;
  logic           [     TAG_W-1:0]                               written_tag_q;

  // an offered beat opens the gate in its own cycle, so the first beat after a gap is taken
  // without a wait
  assign gate_enable = flush_i || px_valid_i || !idle;

  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  // intake control
  // a beat taken in a flush cycle is dropped with the rest of the builder's state
  assign px_ready_o = writers_have_space && (in_frame_q || !slot_busy_q[alloc_slot_q]);
  assign accept = px_valid_i && px_ready_o;
  assign frame_start = accept && px_first_i;
  assign take = accept && (px_first_i || in_frame_q);

  assign col_now = px_first_i ? '0 : col_q;
  assign row_now = px_first_i ? '0 : row_q;
  assign last_col_now = px_first_i ? BeatW'((frame_i.width >> 1) - 1'b1) : last_col_q;
  assign last_row_now = px_first_i ? frame_i.height - 1'b1 : last_row_q;
  assign slot_now = px_first_i ? alloc_slot_q : frame_slot_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q   <= 1'b0;
      alloc_slot_q <= '0;
      frame_slot_q <= '0;
      col_q        <= '0;
      row_q        <= '0;
      last_col_q   <= '0;
      last_row_q   <= '0;
    end else if (flush_i) begin
      in_frame_q   <= 1'b0;
      alloc_slot_q <= '0;
      frame_slot_q <= '0;
      col_q        <= '0;
      row_q        <= '0;
      last_col_q   <= '0;
      last_row_q   <= '0;
    end else begin
      if (take) begin
        in_frame_q <= !px_last_i;
        if (col_now == last_col_now) begin
          col_q <= '0;
          row_q <= row_now + 1'b1;
        end else begin
          col_q <= col_now + 1'b1;
          row_q <= row_now;
        end
      end
      if (frame_start) begin
        alloc_slot_q <= alloc_slot_q + 1'b1;
        frame_slot_q <= alloc_slot_q;
        last_col_q   <= last_col_now;
        last_row_q   <= last_row_now;
      end
    end
  end

  // a slot holds a frame context until every burst of the frame is out
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else if (flush_i) begin
      slot_busy_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (frame_start && (alloc_slot_q == SlotW'(s))) begin
          slot_busy_q[s] <= 1'b1;
        end else if (frame_done && (req_slot_q == SlotW'(s))) begin
          slot_busy_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    incoming.tag       = frame_i.tag;
    incoming.gain      = frame_i.gain;
    incoming.pedestal  = frame_i.pedestal;
    incoming.ceiling   = frame_i.ceiling;
    incoming.base[0]   = frame_i.region_base + AXI_ADDR_W'(frame_i.layout.g1_offset);
    incoming.base[1]   = frame_i.region_base + AXI_ADDR_W'(frame_i.layout.g2_offset);
    incoming.base[2]   = frame_i.region_base + AXI_ADDR_W'(frame_i.layout.g3_offset);
    incoming.stride[0] = frame_i.layout.g1_stride;
    incoming.stride[1] = frame_i.layout.g2_stride;
    incoming.stride[2] = frame_i.layout.g3_stride;
  end

  always_ff @(posedge clk_gated) begin
    if (frame_start) begin
      context_q[alloc_slot_q] <= incoming;
    end
  end

  // quad sum pipeline valids
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else if (flush_i) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= take;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2 && odd_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // input beat
  always_ff @(posedge clk_gated) begin
    if (take) begin
      px_s1                <= px_i;
      position_s1.col      <= col_now;
      position_s1.col_last <= (col_now == last_col_now);
      position_s1.row      <= row_now;
      position_s1.row_last <= (row_now == last_row_now);
      position_s1.slot     <= slot_now;
    end
  end

  // even rows park their pair sums four to a word, odd rows read them back
  assign line_read  = take && row_now[0] && (col_now[LaneW-1:0] == '0);
  assign write_lane = position_s2.col[LaneW-1:0];
  assign line_write = valid_s2 && !odd_s2 && ((write_lane == '1) || position_s2.col_last);
  assign line_waddr = LineAddrW'(position_s2.col >> LaneW);

  always_comb begin
    for (int k = 0; k < LinePack; k++) begin
      line_wdata[k] = (k == int'(write_lane)) ? pair_s2 : line_word_q[k];
    end
  end

  always_ff @(posedge clk_gated) begin
    if (valid_s2 && !odd_s2) begin
      line_word_q[write_lane] <= pair_s2;
    end
  end

  tcn_sram_1r1w #(
      .DEPTH(LineDepth),
      .WIDTH(LinePack * PairW),
      .READ_HOLD(1'b0)
  ) u_line_ram (
      .clk_i  (clk_gated),
      .we_i   (line_write),
      .wlane_i(1'b1),
      .waddr_i(line_waddr),
      .wdata_i(line_wdata),
      .re_i   (line_read),
      .raddr_i(LineAddrW'(col_now >> LaneW)),
      .rdata_o(line_rdata)
  );

  always_ff @(posedge clk_gated) begin
    if (valid_s1) begin
      pair_s2 <= PairW'(px_s1[0]) + PairW'(px_s1[1]) -
          (PairW'(context_q[position_s1.slot].pedestal) << 1);
      odd_s2 <= position_s1.row[0];
      position_s2.col <= position_s1.col;
      position_s2.col_last <= position_s1.col_last;
      position_s2.row <= position_s1.row >> 1;
      position_s2.row_last <= position_s1.row_last;
      position_s2.slot <= position_s1.slot;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (valid_s1 && position_s1.row[0] && (position_s1.col[LaneW-1:0] == '0)) begin
      stored_s2 <= line_rdata;
    end
  end

  // quad sum
  always_ff @(posedge clk_gated) begin
    if (valid_s2 && odd_s2) begin
      sum4_s3     <= Sum4W'($signed(stored_s2[position_s2.col[LaneW-1:0]])) + Sum4W'(pair_s2);
      gain_s3     <= context_q[position_s2.slot].gain;
      position_s3 <= position_s2;
    end
  end

  // gain multiply
  always_ff @(posedge clk_gated) begin
    if (valid_s3) begin
      product_s4  <= sum4_s3 * $signed({1'b0, gain_s3});
      position_s4 <= position_s3;
    end
  end

  // round and clamp
  assign shifted_s4 = G1ShiftedW'((product_s4 + G1Round) >>> G1Shift);
  assign ceiling_s4 = context_q[position_s4.slot].ceiling;

  always_ff @(posedge clk_gated) begin
    if (valid_s4) begin
      if (shifted_s4 < 0) begin
        g1_s5 <= '0;
      end else if (shifted_s4 > G1ShiftedW'($signed({1'b0, ceiling_s4}))) begin
        g1_s5 <= ceiling_s4;
      end else begin
        g1_s5 <= GRAY_W'(shifted_s4);
      end
      position_s5 <= position_s4;
    end
  end

  assign level_valid[0]    = valid_s5;
  assign level_pixel[0]    = g1_s5;
  assign level_col[0]      = WIDTH_W'(position_s5.col);
  assign level_col_last[0] = position_s5.col_last;
  assign level_row[0]      = position_s5.row;
  assign level_row_last[0] = position_s5.row_last;
  assign level_slot[0]     = position_s5.slot;

  // gaussian levels
  tcn_pyramid_level #(
      .MAX_OUT_WIDTH(G2MaxWidth),
      .SLOT_W       (SlotW)
  ) u_level_g2 (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .in_valid_i    (level_valid[0]),
      .in_pixel_i    (level_pixel[0]),
      .in_col_i      (level_col[0]),
      .in_col_last_i (level_col_last[0]),
      .in_row_i      (level_row[0]),
      .in_row_last_i (level_row_last[0]),
      .in_slot_i     (level_slot[0]),
      .out_valid_o   (level_valid[1]),
      .out_pixel_o   (level_pixel[1]),
      .out_col_o     (level_col[1]),
      .out_col_last_o(level_col_last[1]),
      .out_row_o     (level_row[1]),
      .out_row_last_o(level_row_last[1]),
      .out_slot_o    (level_slot[1]),
      .busy_o        (filter_busy[0])
  );

  tcn_pyramid_level #(
      .MAX_OUT_WIDTH(G3MaxWidth),
      .SLOT_W       (SlotW)
  ) u_level_g3 (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .in_valid_i    (level_valid[1]),
      .in_pixel_i    (level_pixel[1]),
      .in_col_i      (level_col[1]),
      .in_col_last_i (level_col_last[1]),
      .in_row_i      (level_row[1]),
      .in_row_last_i (level_row_last[1]),
      .in_slot_i     (level_slot[1]),
      .out_valid_o   (level_valid[2]),
      .out_pixel_o   (level_pixel[2]),
      .out_col_o     (level_col[2]),
      .out_col_last_o(level_col_last[2]),
      .out_row_o     (level_row[2]),
      .out_row_last_o(level_row_last[2]),
      .out_slot_o    (level_slot[2]),
      .busy_o        (filter_busy[1])
  );

  // burst writers
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_tag[s] = context_q[s].tag;
      for (int l = 0; l < Levels; l++) begin
        writer_base[l][s]   = context_q[s].base[l];
        writer_stride[l][s] = context_q[s].stride[l];
      end
    end
  end

  for (genvar l = 0; l < Levels; l++) begin : g_writer
    tcn_pyramid_writer #(
        .DATA_DEPTH(l == 0 ? 32 : 24),
        .REQ_DEPTH (8),
        .SLOTS     (Slots)
    ) u_writer (
        .clk_i           (clk_gated),
        .rst_ni          (rst_ni),
        .flush_i         (flush_i),
        .in_valid_i      (level_valid[l]),
        .in_pixel_i      (level_pixel[l]),
        .in_col_i        (level_col[l]),
        .in_col_last_i   (level_col_last[l]),
        .in_row_first_i  (level_row[l] == '0),
        .in_row_last_i   (level_row_last[l]),
        .in_slot_i       (level_slot[l]),
        .slot_base_i     (writer_base[l]),
        .slot_stride_i   (writer_stride[l]),
        .slot_tag_i      (slot_tag),
        .req_valid_o     (writer_req_valid[l]),
        .req_ready_i     (writer_req_ready[l]),
        .req_o           (writer_req[l]),
        .req_slot_o      (writer_req_slot[l]),
        .req_frame_last_o(writer_req_frame_last[l]),
        .dat_valid_o     (writer_dat_valid[l]),
        .dat_ready_i     (writer_dat_ready[l]),
        .dat_o           (writer_dat[l]),
        .space_o         (writer_space[l]),
        .busy_o          (writer_busy[l])
    );
  end

  assign writers_have_space = &writer_space;

  // round robin over the levels, starting after the last grant
  always_comb begin
    int candidate;
    pick       = '0;
    pick_valid = 1'b0;
    for (int offset = Levels; offset >= 1; offset--) begin
      candidate = int'(grant_q) + offset;
      if (candidate >= Levels) begin
        candidate = candidate - Levels;
      end
      if (writer_req_valid[candidate]) begin
        pick       = LevelW'(candidate);
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    writer_req_ready = '0;
    writer_dat_ready = '0;
    if ((state_q == ArbIdle) && pick_valid) begin
      writer_req_ready[pick] = 1'b1;
    end
    if (state_q == ArbData) begin
      writer_dat_ready[grant_q] = py_dat_ready_i;
    end
  end

  assign burst_end = py_dat_valid_o && py_dat_ready_i && py_dat_o.last;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ArbIdle;
      grant_q <= LevelW'(Levels - 1);
    end else if (flush_i) begin
      state_q <= ArbIdle;
      grant_q <= LevelW'(Levels - 1);
    end else begin
      unique case (state_q)
        ArbIdle: begin
          if (pick_valid) begin
            state_q <= ArbRequest;
            grant_q <= pick;
          end
        end
        ArbRequest: begin
          if (py_req_ready_i) begin
            state_q <= ArbData;
          end
        end
        ArbData: begin
          if (burst_end) begin
            state_q <= ArbIdle;
          end
        end
        default: state_q <= ArbIdle;
      endcase
    end
  end

  always_ff @(posedge clk_gated) begin
    if ((state_q == ArbIdle) && pick_valid) begin
      req_q            <= writer_req[pick];
      req_slot_q       <= writer_req_slot[pick];
      req_frame_last_q <= writer_req_frame_last[pick];
    end
  end

  assign py_req_valid_o = (state_q == ArbRequest);
  assign py_req_o       = req_q;
  assign py_dat_valid_o = (state_q == ArbData) && writer_dat_valid[grant_q];
  assign py_dat_o       = writer_dat[grant_q];

  // frame completion
  always_comb begin
    level_done_next = level_done_q[req_slot_q];
    level_done_next[grant_q] = 1'b1;
  end

  assign frame_done = burst_end && req_frame_last_q && (level_done_next == AllLevels);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      level_done_q <= '0;
      written_q    <= 1'b0;
    end else if (flush_i) begin
      level_done_q <= '0;
      written_q    <= 1'b0;
    end else begin
      written_q <= frame_done;
      if (burst_end && req_frame_last_q) begin
        level_done_q[req_slot_q] <= frame_done ? '0 : level_done_next;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (frame_done) begin
      written_tag_q <= context_q[req_slot_q].tag;
    end
  end

  assign py_frame_written_o = written_q;
  assign py_frame_written_tag_o = written_tag_q;

  assign idle = !(valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5) && !(|filter_busy) &&
      !(|writer_busy) && (state_q == ArbIdle) && !written_q;
  assign py_idle_o = idle;

endmodule
