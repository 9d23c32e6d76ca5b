module tcn_ltm_luma
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::BURST_LEN_W;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // the shape, pedestal, clip, weights and histogram fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_ltm_job_t  job_i,
    input  logic          pass_start_i,
    input  tcn_ltm_pass_t pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          done_o,

    input  logic             in_valid_i,
    output logic             in_ready_o,
    // the row of a beat follows from the stream order, so its bottom flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_ltm_rd_beat_t in_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        pyramid_valid_o,
    input  logic        pyramid_ready_i,
    output tcn_ltm_g0_t pyramid_g0_o,

    output logic          apply_valid_o,
    input  logic          apply_ready_i,
    output tcn_ltm_quad_t apply_quad_o,

    output logic            wr_beat_valid_o,
    input  logic            wr_beat_ready_i,
    output tcn_ltm_wbeat_t  wr_beat_o,
    output logic            wr_burst_valid_o,
    input  logic            wr_burst_ready_i,
    output tcn_ltm_wburst_t wr_burst_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned BufferDepth = Banks * CHUNK_BEATS;
  localparam int unsigned BufferAddrW = $clog2(BufferDepth);
  localparam int unsigned BottomDepth = 4;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned QuadSlotW = 2;
  localparam int unsigned QuadCountW = QuadSlotW + 1;
  localparam int unsigned Quads32 = AXI_DATA_W / 32 / 2;
  localparam int unsigned Quads16 = AXI_DATA_W / 16 / 2;
  localparam int unsigned ChunkShift32 = $clog2(CHUNK_QUADS_32);
  localparam int unsigned ChunkShift16 = $clog2(CHUNK_QUADS_16);

  typedef struct packed {
    logic [AXI_DATA_W-1:0]  data;
    logic                   bank;
    logic [BURST_LEN_W-1:0] index;
    logic [QX_W-1:0]        x;
    logic                   chunk_last;
  } bottom_t;

  typedef struct packed {
    logic [3:0][RAW_W-1:0] px;
    logic [QX_W-1:0]       x;
    logic [QY_W-1:0]       y;
    logic                  chunk_last;
    logic                  x_last;
    logic                  y_last;
  } waiting_t;

  // clock gate
  logic active_q;
  logic gate_enable;
  logic clk_gated;

  assign gate_enable = active_q || pass_start_i || flush_i;

  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  // pass
  logic start;
  logic to_pyramid_q;
  logic to_apply_q;
  logic hist_q;
  logic quads_done_q;
  logic record_done;
  logic finish;

  assign start  = pass_start_i && (pass_i.kind != PASS_RECON);
  assign finish = active_q && quads_done_q && (!hist_q || record_done);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      to_pyramid_q <= 1'b0;
      to_apply_q   <= 1'b0;
      hist_q       <= 1'b0;
    end else if (flush_i) begin
      active_q     <= 1'b0;
      to_pyramid_q <= 1'b0;
      to_apply_q   <= 1'b0;
      hist_q       <= 1'b0;
    end else if (pass_start_i) begin
      active_q     <= start;
      to_pyramid_q <= start && (pass_i.kind != PASS_APPLY);
      to_apply_q   <= start && (pass_i.kind != PASS_PYRAMID);
      hist_q       <= start && (pass_i.kind != PASS_APPLY) && pass_i.hist;
    end else if (finish) begin
      active_q <= 1'b0;
    end
  end

  // the done pulse leaves from a flop on the free-running clock, because the unit's clock
  // stops in the cycle after the finish
  logic done_q;
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finish && !flush_i;
    end
  end

  assign done_o = done_q;

  // the histogram clears a cycle after the pass start, long before its first quad
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else if (flush_i) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= start;
    end
  end

  // frame shape
  logic            in_16;
  logic [QX_W-1:0] last_x;
  logic [QY_W-1:0] last_y;
  logic [QX_W-1:0] beat_quads;

  // the frame shape is taken at the pass start, so the G0 stage sees it from flops
  always_ff @(posedge clk_gated) begin
    if (start) begin
      in_16  <= job_i.desc.ctrl.in_16;
      last_x <= QX_W'(job_i.layout.width[0] - 1'b1);
      last_y <= QY_W'(job_i.layout.height[0] - 1'b1);
    end
  end

  assign beat_quads = in_16 ? QX_W'(Quads16) : QX_W'(Quads32);

  // intake: a top chunk fills one bank, and the bottom beats of that chunk queue up to pair with it
  logic                      side_q;
  logic                      input_done_q;
  logic                      write_bank_q;
  logic    [BURST_LEN_W-1:0] top_index_q;
  logic    [      Banks-1:0] bank_full_q;
  logic                      bottom_bank_q;
  logic    [BURST_LEN_W-1:0] bottom_index_q;
  logic    [       QX_W-1:0] bottom_x_q;

  logic                      top_room;
  logic                      bottom_room;
  logic                      accept;
  logic                      top_take;
  logic                      bottom_take;
  bottom_t                   bottom_entry;
  logic                      release_bank;
  logic                      release_bank_index;

  assign top_room    = (top_index_q != '0) || !bank_full_q[write_bank_q];
  assign in_ready_o  = active_q && !input_done_q && (side_q ? bottom_room : top_room);
  assign accept      = in_valid_i && in_ready_o;
  assign top_take    = accept && !side_q;
  assign bottom_take = accept && side_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q         <= 1'b0;
      input_done_q   <= 1'b0;
      write_bank_q   <= 1'b0;
      top_index_q    <= '0;
      bottom_bank_q  <= 1'b0;
      bottom_index_q <= '0;
      bottom_x_q     <= '0;
    end else if (flush_i || start) begin
      side_q         <= 1'b0;
      input_done_q   <= 1'b0;
      write_bank_q   <= 1'b0;
      top_index_q    <= '0;
      bottom_bank_q  <= 1'b0;
      bottom_index_q <= '0;
      bottom_x_q     <= '0;
    end else begin
      if (top_take) begin
        top_index_q <= in_beat_i.chunk_last ? '0 : top_index_q + 1'b1;
        if (in_beat_i.chunk_last) begin
          side_q       <= 1'b1;
          write_bank_q <= !write_bank_q;
        end
      end
      if (bottom_take) begin
        bottom_index_q <= in_beat_i.chunk_last ? '0 : bottom_index_q + 1'b1;
        bottom_x_q     <= in_beat_i.row_last ? '0 : bottom_x_q + beat_quads;
        if (in_beat_i.chunk_last) begin
          side_q        <= 1'b0;
          bottom_bank_q <= !bottom_bank_q;
        end
        if (in_beat_i.frame_last) begin
          input_done_q <= 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_full_q[b] <= 1'b0;
      end else if (flush_i || start) begin
        bank_full_q[b] <= 1'b0;
      end else if (top_take && in_beat_i.chunk_last && (write_bank_q == 1'(b))) begin
        bank_full_q[b] <= 1'b1;
      end else if (release_bank && (release_bank_index == 1'(b))) begin
        bank_full_q[b] <= 1'b0;
      end
    end
  end

  assign bottom_entry.data       = in_beat_i.data;
  assign bottom_entry.bank       = bottom_bank_q;
  assign bottom_entry.index      = bottom_index_q;
  assign bottom_entry.x          = bottom_x_q;
  assign bottom_entry.chunk_last = in_beat_i.chunk_last;

  logic    bottom_valid;
  logic    bottom_pop;
  bottom_t bottom_head;

  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (bottom_t),
      .DEPTH(BottomDepth)
  ) u_bottom_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (bottom_take),
      .in_ready_o (bottom_room),
      .in_data_i  (bottom_entry),
      .out_valid_o(bottom_valid),
      .out_ready_i(bottom_pop),
      .out_data_o (bottom_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // top chunks, read once per bottom beat. the pairing uses the read word for up to four quads,
  // so it is held until the next read; the 4 kbit array maps to flops, where the hold is free.
  logic [AXI_DATA_W-1:0] top_beat;

  tcn_sram_1r1w #(
      .DEPTH    (BufferDepth),
      .WIDTH    (AXI_DATA_W),
      .READ_HOLD(1'b1)
  ) u_chunk_ram (
      .clk_i  (clk_gated),
      .we_i   (top_take),
      .wlane_i(1'b1),
      .waddr_i({write_bank_q, top_index_q}),
      .wdata_i(in_beat_i.data),
      .re_i   (bottom_pop),
      .raddr_i(BufferAddrW'({bottom_head.bank, bottom_head.index})),
      .rdata_o(top_beat)
  );

  // pairing: one quad per cycle from the current beat pair
  logic                   pair_valid_q;
  logic [ AXI_DATA_W-1:0] pair_bottom_q;
  logic [       QX_W-1:0] pair_x_q;
  logic [ QuadCountW-1:0] pair_count_q;
  logic [  QuadSlotW-1:0] pair_slot_q;
  logic [       QY_W-1:0] quad_y_q;

  logic [QueueCountW-1:0] reserved_q;
  logic                   credit;
  logic                   issue;
  logic                   pair_final;
  logic [         QX_W:0] head_room;
  logic [ QuadCountW-1:0] head_count;
  logic                   queue_pop;

  assign credit = (reserved_q < QueueCountW'(QueueDepth));
  assign issue = pair_valid_q && credit;
  assign pair_final = issue && (pair_slot_q == QuadSlotW'(pair_count_q - 1'b1));
  assign bottom_pop = bottom_valid && (!pair_valid_q || pair_final);

  // beats past the row end carry fewer quads, or none
  assign head_room = (bottom_head.x > last_x) ? '0 : {1'b0, last_x} - {1'b0, bottom_head.x} + 1'b1;
  assign head_count = (head_room < {1'b0, beat_quads}) ? QuadCountW'(head_room) :
      QuadCountW'(beat_quads);

  assign release_bank = bottom_pop && bottom_head.chunk_last;
  assign release_bank_index = bottom_head.bank;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else if (flush_i || start) begin
      pair_valid_q <= 1'b0;
    end else if (bottom_pop) begin
      pair_valid_q <= (head_count != '0);
    end else if (pair_final) begin
      pair_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (bottom_pop) begin
      pair_bottom_q <= bottom_head.data;
      pair_x_q      <= bottom_head.x;
      pair_count_q  <= head_count;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_slot_q <= '0;
    end else if (flush_i || start || bottom_pop) begin
      pair_slot_q <= '0;
    end else if (issue) begin
      pair_slot_q <= pair_slot_q + 1'b1;
    end
  end

  // quad at the current slot
  waiting_t issue_quad;
  logic     issue_last;

  always_comb begin
    for (int row = 0; row < 2; row++) begin
      for (int column = 0; column < 2; column++) begin
        logic        [AXI_DATA_W-1:0] beat;
        int unsigned                  pixel;
        beat  = (row == 0) ? top_beat : pair_bottom_q;
        pixel = 2 * 32'(pair_slot_q) + 32'(column);
        if (in_16) begin
          issue_quad.px[2*row+column] = RAW_W'(beat[16*pixel+:16]);
        end else begin
          issue_quad.px[2*row+column] = beat[32*(pixel%4)+:RAW_W];
        end
      end
    end
    issue_quad.x = pair_x_q + QX_W'(pair_slot_q);
    issue_quad.y = quad_y_q;
    issue_quad.x_last = (issue_quad.x == last_x);
    issue_quad.y_last = (quad_y_q == last_y);
    issue_quad.chunk_last = issue_quad.x_last ||
        (in_16 ? (issue_quad.x[ChunkShift16-1:0] == '1) : (issue_quad.x[ChunkShift32-1:0] == '1));
  end

  assign issue_last = issue_quad.x_last && issue_quad.y_last;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_y_q <= '0;
    end else if (flush_i || start) begin
      quad_y_q <= '0;
    end else if (issue && issue_quad.x_last) begin
      quad_y_q <= quad_y_q + 1'b1;
    end
  end

  // every issued quad holds a queue slot until both consumers have taken it
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (flush_i) begin
      reserved_q <= '0;
    end else if (issue != queue_pop) begin
      reserved_q <= issue ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  // g0
  logic           g0_valid;
  logic [G_W-1:0] g0_value;
  logic           g0_clip;
  logic           g0_last;

  tcn_ltm_luma_g0 u_g0 (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .bayer_i     (job_i.desc.ctrl.bayer),
      .weight_i    (job_i.desc.weight),
      .pedestal_i  (job_i.desc.in_pedestal),
      .clip_level_i(job_i.desc.in_clip),
      .in_valid_i  (issue),
      .in_px_i     (issue_quad.px),
      .in_last_i   (issue_last),
      .out_valid_o (g0_valid),
      .out_g0_o    (g0_value),
      .out_clip_o  (g0_clip),
      .out_last_o  (g0_last)
  );

  // histogram and record
  tcn_ltm_hist u_hist (
      .clk_i           (clk_gated),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .clear_i         (clear_q),
      .enable_i        (hist_q),
      .low_i           (job_i.desc.hist_low),
      .shift_i         (job_i.desc.hist_shift),
      .base_i          (job_i.desc.hist_base),
      .in_valid_i      (g0_valid),
      .in_g0_i         (g0_value),
      .in_clip_i       (g0_clip),
      .in_last_i       (g0_last),
      .wr_beat_valid_o (wr_beat_valid_o),
      .wr_beat_ready_i (wr_beat_ready_i),
      .wr_beat_o       (wr_beat_o),
      .wr_burst_valid_o(wr_burst_valid_o),
      .wr_burst_ready_i(wr_burst_ready_i),
      .wr_burst_o      (wr_burst_o),
      .done_o          (record_done)
  );

  // output queues; a quad waits from its issue, its g0 from the end of the pipeline. the issue
  // credit keeps both from filling.
  logic               waiting_valid;
  waiting_t           waiting_head;
  logic               g0_head_valid;
  logic               head_valid;
  logic     [G_W-1:0] head_g0;

  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (waiting_t),
      .DEPTH(QueueDepth)
  ) u_quad_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (issue),
      .in_ready_o (),
      .in_data_i  (issue_quad),
      .out_valid_o(waiting_valid),
      .out_ready_i(queue_pop),
      .out_data_o (waiting_head),
      .count_o    ()
  );

  tcn_fifo #(
      .T    (logic [G_W-1:0]),
      .DEPTH(QueueDepth)
  ) u_g0_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (g0_valid),
      .in_ready_o (),
      .in_data_i  (g0_value),
      .out_valid_o(g0_head_valid),
      .out_ready_i(queue_pop),
      .out_data_o (head_g0),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_valid = g0_head_valid && waiting_valid;

  // fork: each consumer takes the head once, and the head leaves when both have it
  logic pyramid_taken_q;
  logic apply_taken_q;
  logic pyramid_take;
  logic apply_take;
  logic pyramid_clear;
  logic apply_clear;

  assign pyramid_valid_o = head_valid && to_pyramid_q && !pyramid_taken_q;
  assign apply_valid_o   = head_valid && to_apply_q && !apply_taken_q;
  assign pyramid_take    = pyramid_valid_o && pyramid_ready_i;
  assign apply_take      = apply_valid_o && apply_ready_i;
  assign pyramid_clear   = !to_pyramid_q || pyramid_taken_q || pyramid_take;
  assign apply_clear     = !to_apply_q || apply_taken_q || apply_take;
  assign queue_pop       = head_valid && pyramid_clear && apply_clear;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pyramid_taken_q <= 1'b0;
      apply_taken_q   <= 1'b0;
    end else if (flush_i || queue_pop) begin
      pyramid_taken_q <= 1'b0;
      apply_taken_q   <= 1'b0;
    end else begin
      pyramid_taken_q <= pyramid_taken_q || pyramid_take;
      apply_taken_q   <= apply_taken_q || apply_take;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      quads_done_q <= 1'b0;
    end else if (flush_i || start) begin
      quads_done_q <= 1'b0;
    end else if (queue_pop && waiting_head.x_last && waiting_head.y_last) begin
      quads_done_q <= 1'b1;
    end
  end

  assign pyramid_g0_o.g0         = head_g0;
  assign pyramid_g0_o.x          = waiting_head.x;
  assign pyramid_g0_o.y          = waiting_head.y;
  assign pyramid_g0_o.x_last     = waiting_head.x_last;
  assign pyramid_g0_o.y_last     = waiting_head.y_last;

  assign apply_quad_o.px         = waiting_head.px;
  assign apply_quad_o.g0         = head_g0;
  assign apply_quad_o.x          = waiting_head.x;
  assign apply_quad_o.y          = waiting_head.y;
  assign apply_quad_o.chunk_last = waiting_head.chunk_last;
  assign apply_quad_o.x_last     = waiting_head.x_last;
  assign apply_quad_o.y_last     = waiting_head.y_last;

endmodule
