module tcn_ltm_pyramid
  import tcn_pkg::BURST_LEN_W;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // the level count and the level plane layout are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_ltm_job_t  job_i,
    input  logic          pass_start_i,
    input  tcn_ltm_pass_t pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          done_o,

    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  tcn_ltm_g0_t in_g0_i,

    output logic            wr_beat_valid_o,
    input  logic            wr_beat_ready_i,
    output tcn_ltm_wbeat_t  wr_beat_o,
    output logic            wr_burst_valid_o,
    input  logic            wr_burst_ready_i,
    output tcn_ltm_wburst_t wr_burst_o
);

  localparam int unsigned LevelIndexW = $clog2(MAX_LEVELS);

  typedef enum logic [1:0] {
    PUSH_IDLE,
    PUSH_BEATS,
    PUSH_BURST
  } push_state_e;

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
  logic                  start;
  logic                  input_done_q;
  logic [MAX_LEVELS-1:0] level_used;
  logic [MAX_LEVELS-1:0] level_done_q;
  logic                  finish;
  logic                  space;
  logic                  take;
  logic [MAX_LEVELS-1:0] level_busy;
  logic [MAX_LEVELS-1:0] writer_busy;

  assign start = pass_start_i && ((pass_i.kind == PASS_PYRAMID) || (pass_i.kind == PASS_FUSED));

  for (genvar k = 0; k < MAX_LEVELS; k++) begin : g_used
    assign level_used[k] = (k < int'(job_i.desc.ctrl.levels));
  end

  assign finish = active_q && ((level_done_q | ~level_used) == '1) && (level_busy == '0) &&
      (writer_busy == '0);
  assign in_ready_o = active_q && !input_done_q && space;
  assign take = in_valid_i && in_ready_o;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      input_done_q <= 1'b0;
    end else if (flush_i) begin
      active_q     <= 1'b0;
      input_done_q <= 1'b0;
    end else if (pass_start_i) begin
      active_q     <= start;
      input_done_q <= 1'b0;
    end else begin
      if (finish) begin
        active_q <= 1'b0;
      end
      if (take && in_g0_i.x_last && in_g0_i.y_last) begin
        input_done_q <= 1'b1;
      end
    end
  end

  // the done pulse and the level start leave from flops; the done flop runs on the free clock,
  // because the unit's clock stops in the cycle after the finish
  logic done_q;
  logic level_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finish && !flush_i;
    end
  end

  assign done_o = done_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      level_start_q <= 1'b0;
    end else if (flush_i) begin
      level_start_q <= 1'b0;
    end else begin
      level_start_q <= start;
    end
  end

  // the level enables come from flops, so that the input valid of every level is a plain wire
  // from the unit input or from the level above
  logic [MAX_LEVELS-1:0] level_used_q;
  logic [MAX_LEVELS-1:0] level_enable;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      level_used_q <= '0;
    end else if (flush_i) begin
      level_used_q <= '0;
    end else if (start) begin
      level_used_q <= level_used;
    end
  end

  assign level_enable[0] = in_ready_o && level_used_q[0];

  for (genvar k = 1; k < MAX_LEVELS; k++) begin : g_enable
    assign level_enable[k] = level_used_q[k];
  end

  // levels, each fed by the one above
  logic [MAX_LEVELS:0]           level_valid;
  logic [MAX_LEVELS:0][ G_W-1:0] level_sample;
  logic [MAX_LEVELS:0][QX_W-1:0] level_col;
  logic [MAX_LEVELS:0][QY_W-1:0] level_row;
  logic [MAX_LEVELS:0]           level_col_last;
  logic [MAX_LEVELS:0]           level_row_last;

  assign level_valid[0]    = in_valid_i;
  assign level_sample[0]   = in_g0_i.g0;
  assign level_col[0]      = in_g0_i.x;
  assign level_row[0]      = in_g0_i.y;
  assign level_col_last[0] = in_g0_i.x_last;
  assign level_row_last[0] = in_g0_i.y_last;

  // level writers
  logic            [MAX_LEVELS-1:0] burst_valid;
  logic            [MAX_LEVELS-1:0] burst_pop;
  tcn_ltm_wburst_t [MAX_LEVELS-1:0] burst_head;
  logic            [MAX_LEVELS-1:0] burst_last;
  logic            [MAX_LEVELS-1:0] beat_valid;
  logic            [MAX_LEVELS-1:0] beat_pop;
  tcn_ltm_wbeat_t  [MAX_LEVELS-1:0] beat_head;
  logic            [MAX_LEVELS-1:0] writer_space;
  logic                             space_q;

  for (genvar k = 0; k < MAX_LEVELS; k++) begin : g_level
    tcn_ltm_pyramid_level #(
        .MAX_OUT_WIDTH(QUAD_MAX_WIDTH >> (k + 1))
    ) u_level (
        .clk_i         (clk_gated),
        .rst_ni        (rst_ni),
        .flush_i       (flush_i),
        .start_i       (level_start_q),
        .in_valid_i    (level_valid[k]),
        .in_enable_i   (level_enable[k]),
        .in_sample_i   (level_sample[k]),
        .in_col_i      (level_col[k]),
        .in_row_i      (level_row[k]),
        .in_col_last_i (level_col_last[k]),
        .in_row_last_i (level_row_last[k]),
        .drain_ready_i (space_q),
        .out_valid_o   (level_valid[k+1]),
        .out_sample_o  (level_sample[k+1]),
        .out_col_o     (level_col[k+1]),
        .out_row_o     (level_row[k+1]),
        .out_col_last_o(level_col_last[k+1]),
        .out_row_last_o(level_row_last[k+1]),
        .busy_o        (level_busy[k])
    );

    tcn_ltm_pyramid_writer u_writer (
        .clk_i        (clk_gated),
        .rst_ni       (rst_ni),
        .flush_i      (flush_i),
        .base_i       (job_i.layout.g_base[k+1]),
        .stride_i     (job_i.layout.g_stride[k+1]),
        .in_valid_i   (level_valid[k+1]),
        .in_sample_i  (level_sample[k+1]),
        .in_col_i     (level_col[k+1]),
        .in_row_i     (level_row[k+1]),
        .in_col_last_i(level_col_last[k+1]),
        .in_row_last_i(level_row_last[k+1]),
        .burst_valid_o(burst_valid[k]),
        .burst_pop_i  (burst_pop[k]),
        .burst_o      (burst_head[k]),
        .burst_last_o (burst_last[k]),
        .beat_valid_o (beat_valid[k]),
        .beat_pop_i   (beat_pop[k]),
        .beat_o       (beat_head[k]),
        .space_o      (writer_space[k]),
        .busy_o       (writer_busy[k])
    );
  end

  // the input stops while any writer is short of room
  assign space = space_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q <= 1'b1;
    end else if (flush_i) begin
      space_q <= 1'b1;
    end else begin
      space_q <= (writer_space == '1);
    end
  end

  // bursts leave whole, one level at a time, in round-robin order
  push_state_e                   push_state_q;
  logic        [LevelIndexW-1:0] grant_q;
  logic        [BURST_LEN_W-1:0] beats_left_q;
  logic                          pick_found;
  logic        [LevelIndexW-1:0] pick;
  logic                          beat_take;
  logic                          burst_take;

  always_comb begin
    pick_found = 1'b0;
    pick       = '0;
    for (int offset = MAX_LEVELS; offset >= 1; offset--) begin
      logic [LevelIndexW-1:0] candidate;
      candidate = LevelIndexW'((32'(grant_q) + 32'(offset)) % MAX_LEVELS);
      if (burst_valid[candidate]) begin
        pick_found = 1'b1;
        pick       = candidate;
      end
    end
  end

  assign wr_beat_valid_o  = (push_state_q == PUSH_BEATS) && beat_valid[grant_q];
  assign wr_beat_o        = beat_head[grant_q];
  assign wr_burst_valid_o = (push_state_q == PUSH_BURST);
  assign wr_burst_o       = burst_head[grant_q];
  assign beat_take        = wr_beat_valid_o && wr_beat_ready_i;
  assign burst_take       = wr_burst_valid_o && wr_burst_ready_i;

  always_comb begin
    beat_pop = '0;
    burst_pop = '0;
    beat_pop[grant_q] = beat_take;
    burst_pop[grant_q] = burst_take;
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      push_state_q <= PUSH_IDLE;
      grant_q      <= '0;
      beats_left_q <= '0;
    end else if (flush_i) begin
      push_state_q <= PUSH_IDLE;
      grant_q      <= '0;
      beats_left_q <= '0;
    end else begin
      unique case (push_state_q)
        PUSH_IDLE: begin
          if (pick_found) begin
            push_state_q <= PUSH_BEATS;
            grant_q      <= pick;
            beats_left_q <= burst_head[pick].len;
          end
        end
        PUSH_BEATS: begin
          if (beat_take) begin
            beats_left_q <= beats_left_q - 1'b1;
            if (beats_left_q == '0) begin
              push_state_q <= PUSH_BURST;
            end
          end
        end
        PUSH_BURST: begin
          if (burst_take) begin
            push_state_q <= PUSH_IDLE;
          end
        end
        default: push_state_q <= PUSH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      level_done_q <= '0;
    end else if (flush_i || start) begin
      level_done_q <= '0;
    end else if (burst_take && burst_last[grant_q]) begin
      level_done_q[grant_q] <= 1'b1;
    end
  end

endmodule
