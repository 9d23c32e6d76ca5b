module tcn_ltm_hist
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_MAX_BEATS;
  import tcn_pkg::BURST_LEN_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                    clear_i,
    input logic                    enable_i,
    input logic [         G_W-1:0] low_i,
    input logic [HIST_SHIFT_W-1:0] shift_i,
    input logic [  AXI_ADDR_W-1:0] base_i,

    input logic           in_valid_i,
    input logic [G_W-1:0] in_g0_i,
    input logic           in_clip_i,
    input logic           in_last_i,

    output logic            wr_beat_valid_o,
    input  logic            wr_beat_ready_i,
    output tcn_ltm_wbeat_t  wr_beat_o,
    output logic            wr_burst_valid_o,
    input  logic            wr_burst_ready_i,
    output tcn_ltm_wburst_t wr_burst_o,

    output logic done_o
);

  localparam int unsigned DiffW = G_W + 1;
  localparam int unsigned WordsPerBeat = BEAT_BYTES / 4;
  localparam int unsigned BeatIndexW = $clog2(HIST_RECORD_BEATS + 1);
  localparam int unsigned BurstBeatsW = BURST_LEN_W + 1;
  localparam int unsigned PageW = 12;
  localparam int unsigned ClipWord = HIST_BINS;
  localparam logic [HIST_COUNT_W-1:0] CountMax = '1;

  typedef enum logic [2:0] {
    RECORD_IDLE,
    RECORD_PLAN,
    RECORD_BEATS,
    RECORD_BURST,
    RECORD_DONE
  } record_state_e;

  // bin
  logic signed [     DiffW-1:0] offset;
  logic signed [     DiffW-1:0] scaled;
  logic        [HIST_BIN_W-1:0] bin;

  assign offset = $signed({1'b0, in_g0_i}) - $signed({1'b0, low_i});
  assign scaled = offset >>> shift_i;

  always_comb begin
    if (scaled < 0) begin
      bin = '0;
    end else if (scaled > DiffW'(HIST_BINS - 1)) begin
      bin = HIST_BIN_W'(HIST_BINS - 1);
    end else begin
      bin = HIST_BIN_W'(scaled);
    end
  end

  logic                  count_valid_s1;
  logic [HIST_BIN_W-1:0] bin_s1;
  logic                  clip_s1;
  logic                  last_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_s1 <= 1'b0;
    end else if (flush_i) begin
      count_valid_s1 <= 1'b0;
    end else begin
      count_valid_s1 <= in_valid_i && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && enable_i) begin
      bin_s1  <= bin;
      clip_s1 <= in_clip_i;
      last_s1 <= in_last_i;
    end
  end

  // counts; a read, increment and write in one cycle, so back-to-back quads of a bin both count
  logic [   HIST_BINS-1:0][HIST_COUNT_W-1:0] count_q;
  logic [HIST_COUNT_W-1:0]                   clip_count_q;
  logic [HIST_COUNT_W-1:0]                   bin_count;

  assign bin_count = count_q[bin_s1];

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      count_q <= '0;
    end else if (count_valid_s1 && (bin_count != CountMax)) begin
      count_q[bin_s1] <= bin_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      clip_count_q <= '0;
    end else if (count_valid_s1 && clip_s1 && (clip_count_q != CountMax)) begin
      clip_count_q <= clip_count_q + 1'b1;
    end
  end

  // record
  record_state_e                   state_q;
  logic          [ AXI_ADDR_W-1:0] burst_addr_q;
  logic          [BURST_LEN_W-1:0] burst_len_q;
  logic          [BURST_LEN_W-1:0] beats_left_q;
  logic          [ BeatIndexW-1:0] beat_index_q;

  logic          [ BeatIndexW-1:0] record_left;
  logic          [            8:0] page_beats;
  logic          [BurstBeatsW-1:0] plan_beats;
  logic                            beat_take;
  logic                            burst_take;

  assign record_left = BeatIndexW'(HIST_RECORD_BEATS) - beat_index_q;
  assign page_beats  = beats_to_page(burst_addr_q[PageW-1:0]);

  always_comb begin
    plan_beats = BurstBeatsW'(AXI_MAX_BEATS);
    if (page_beats < 9'(plan_beats)) begin
      plan_beats = BurstBeatsW'(page_beats);
    end
    if (32'(record_left) < 32'(plan_beats)) begin
      plan_beats = BurstBeatsW'(record_left);
    end
  end

  assign beat_take  = wr_beat_valid_o && wr_beat_ready_i;
  assign burst_take = wr_burst_valid_o && wr_burst_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RECORD_IDLE;
    end else if (flush_i || clear_i) begin
      state_q <= RECORD_IDLE;
    end else begin
      unique case (state_q)
        RECORD_IDLE: begin
          if (count_valid_s1 && last_s1) begin
            state_q <= RECORD_PLAN;
          end
        end
        RECORD_PLAN: state_q <= RECORD_BEATS;
        RECORD_BEATS: begin
          if (beat_take && (beats_left_q == '0)) begin
            state_q <= RECORD_BURST;
          end
        end
        RECORD_BURST: begin
          if (burst_take) begin
            state_q <= (beat_index_q == BeatIndexW'(HIST_RECORD_BEATS)) ? RECORD_DONE : RECORD_PLAN;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RECORD_IDLE) begin
      burst_addr_q <= base_i;
      beat_index_q <= '0;
    end else if (state_q == RECORD_PLAN) begin
      burst_len_q  <= BURST_LEN_W'(plan_beats - 1'b1);
      beats_left_q <= BURST_LEN_W'(plan_beats - 1'b1);
    end else if (beat_take) begin
      beat_index_q <= beat_index_q + 1'b1;
      beats_left_q <= beats_left_q - 1'b1;
    end else if (burst_take) begin
      burst_addr_q <= burst_addr_q + AXI_ADDR_W'({burst_len_q, 4'b0} + BEAT_BYTES);
    end
  end

  // record words: the bins, the clip count, then zeros
  always_comb begin
    wr_beat_o.data = '0;
    for (int w = 0; w < WordsPerBeat; w++) begin
      int unsigned word;
      word = 32'(beat_index_q) * WordsPerBeat + w;
      if (word < HIST_BINS) begin
        wr_beat_o.data[w*HIST_COUNT_W+:HIST_COUNT_W] = count_q[HIST_BIN_W'(word)];
      end else if (word == ClipWord) begin
        wr_beat_o.data[w*HIST_COUNT_W+:HIST_COUNT_W] = clip_count_q;
      end
    end
  end

  assign wr_beat_o.strb = '1;
  assign wr_beat_valid_o = (state_q == RECORD_BEATS);
  assign wr_burst_valid_o = (state_q == RECORD_BURST);
  assign wr_burst_o.addr = burst_addr_q;
  assign wr_burst_o.len = burst_len_q;

  assign done_o = (state_q == RECORD_DONE);

endmodule
