module tcn_ltm_recon_write
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_STRB_W;
  import tcn_pkg::AXI_MAX_BEATS;
  import tcn_pkg::BURST_LEN_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_ltm_pkg::*;
  import tcn_ltm_recon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic start_i,
    input logic run_i,

    input logic                      level_one_i,
    input logic [  FINE_COUNT_W-1:0] fine_width_i,
    input logic [   ROW_COUNT_W-1:0] fine_height_i,
    input logic [    AXI_ADDR_W-1:0] base_i,
    input logic [PLANE_STRIDE_W-1:0] stride_i,

    // samples entering the pipeline and leaving the upsample
    input  logic                          enter_i,
    output logic                          credit_o,
    input  logic                          in_valid_i,
    input  logic signed         [E_W-1:0] in_value_i,
    input  tcn_ltm_recon_corr_t           in_corr_i,

    output logic            wr_beat_valid_o,
    input  logic            wr_beat_ready_i,
    output tcn_ltm_wbeat_t  wr_beat_o,
    output logic            wr_burst_valid_o,
    input  logic            wr_burst_ready_i,
    output tcn_ltm_wburst_t wr_burst_o,

    output logic done_o
);

  localparam int unsigned WordDepth = 40;
  localparam int unsigned WordCountW = $clog2(WordDepth + 1);
  localparam int unsigned Margin = 2;
  localparam int unsigned WordsPerBeat = AXI_DATA_W / E_WORD_W;
  localparam int unsigned LaneW = $clog2(WordsPerBeat);
  localparam int unsigned WordBytes = E_WORD_W / 8;
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned SumW = CORR_W + 1;
  localparam int unsigned RowBeatsW = FINE_COUNT_W - LaneW + 1;
  localparam int unsigned PageBeatsW = 9;
  localparam int unsigned ShortW = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned RoundShift = E_FRAC - E1_FRAC;
  localparam logic signed [SumW-1:0] EMax = SumW'((1 << (E_W - 1)) - 1);
  localparam logic signed [SumW-1:0] EMin = -SumW'(1 << (E_W - 1));
  localparam logic signed [E_W:0] E1Max = (E_W + 1)'((1 << (E1_W - 1)) - 1);
  localparam logic signed [E_W:0] E1Min = -(E_W + 1)'(1 << (E1_W - 1));
  localparam logic signed [E_W:0] RoundHalf = (E_W + 1)'(1 << (RoundShift - 1));

  typedef struct packed {
    logic row_last;
    logic frame_last;
    logic [E_WORD_W-1:0] word;
  } word_t;

  typedef struct packed {
    logic frame_last;
    tcn_ltm_wbeat_t beat;
  } beat_t;

  // E(k) = sat(U + (M - D) << 3)
  logic signed [SumW-1:0] sum;
  logic signed [ E_W-1:0] gain;

  always_comb begin
    sum = SumW'(in_value_i) + SumW'($signed(in_corr_i.corr));
    if (sum > EMax) begin
      gain = EMax[E_W-1:0];
    end else if (sum < EMin) begin
      gain = EMin[E_W-1:0];
    end else begin
      gain = E_W'(sum);
    end
  end

  logic valid_s1;
  logic valid_s2;
  tcn_ltm_recon_side_t side_s1;
  logic signed [E_W-1:0] gain_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (flush_i || start_i) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid_i;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      side_s1 <= in_corr_i.side;
      gain_s1 <= gain;
    end
  end

  // plane word: E, or E rounded to Q4.11 beside G(1)
  logic signed [E_W:0] rounded;
  logic [E1_W-1:0] gain_q411;

  always_comb begin
    rounded = ((E_W + 1)'(gain_s1) + RoundHalf) >>> RoundShift;
    if (rounded > E1Max) begin
      gain_q411 = E1Max[E1_W-1:0];
    end else if (rounded < E1Min) begin
      gain_q411 = E1Min[E1_W-1:0];
    end else begin
      gain_q411 = E1_W'(rounded);
    end
  end

  word_t word_s2;

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      word_s2.row_last   <= side_s1.row_last;
      word_s2.frame_last <= side_s1.frame_last;
      word_s2.word       <= level_one_i ? {gain_q411, side_s1.fine_g} : E_WORD_W'(gain_s1);
    end
  end

  // words; the credit keeps room for every sample in flight
  logic word_valid;
  logic word_pop;
  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic word_space;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t word;
  logic [WordCountW-1:0] reserved_q;

  tcn_fifo #(
      .T    (word_t),
      .DEPTH(WordDepth)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || start_i),
      .in_valid_i (valid_s2),
      .in_ready_o (word_space),
      .in_data_i  (word_s2),
      .out_valid_o(word_valid),
      .out_ready_i(word_pop),
      .out_data_o (word),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (flush_i || start_i) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + WordCountW'(enter_i) - WordCountW'(word_pop);
    end
  end

  assign credit_o = (reserved_q < WordCountW'(WordDepth - Margin));

  // beats, the last one of a row with the strobes of its words only
  logic [LaneW-1:0] lane_q;
  logic [WordsPerBeat-1:0][E_WORD_W-1:0] data_q;
  logic beat_in_ready;
  logic complete;
  beat_t beat;

  assign complete = (lane_q == LaneW'(WordsPerBeat - 1)) || word.row_last;
  assign word_pop = word_valid && (!complete || beat_in_ready);

  always_comb begin
    beat.frame_last = word.frame_last;
    beat.beat.data = data_q;
    beat.beat.data[lane_q*E_WORD_W+:E_WORD_W] = word.word;
    for (int l = 0; l < WordsPerBeat; l++) begin
      beat.beat.strb[l*WordBytes+:WordBytes] = {WordBytes{LaneW'(l) <= lane_q}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else if (flush_i || start_i) begin
      lane_q <= '0;
    end else if (word_pop) begin
      lane_q <= complete ? '0 : lane_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_pop) begin
      data_q[lane_q] <= word.word;
    end
  end

  logic  beat_out_valid;
  beat_t beat_out;

  tcn_fifo #(
      .T    (beat_t),
      .DEPTH(2)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || start_i),
      .in_valid_i (word_valid && complete),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat),
      .out_valid_o(beat_out_valid),
      .out_ready_i(wr_beat_ready_i),
      .out_data_o (beat_out),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign wr_beat_valid_o = beat_out_valid;
  assign wr_beat_o = beat_out.beat;

  // bursts along each row, split at 4 KB, each sized in one cycle and issued in the next
  logic [ROW_COUNT_W-1:0] burst_row_q;
  logic [AXI_ADDR_W-1:0] row_addr_q;
  logic [AXI_ADDR_W-1:0] addr_q;
  logic [RowBeatsW-1:0] remaining_q;
  logic [RowBeatsW-1:0] row_beats_q;
  logic sized_q;
  logic [ShortW-1:0] size_q;
  logic size_row_end_q;
  logic burst_valid_q;
  logic bursts_done;
  logic size;
  logic issue;
  logic [PageBeatsW-1:0] page_beats;
  logic [ShortW-1:0] burst_beats;

  assign bursts_done = (burst_row_q == fine_height_i);
  assign size = run_i && !bursts_done && !sized_q;
  assign issue = sized_q && (!burst_valid_q || wr_burst_ready_i);
  assign page_beats = beats_to_page(addr_q[11:0]);

  always_comb begin
    burst_beats = ShortW'(AXI_MAX_BEATS);
    if (remaining_q < RowBeatsW'(burst_beats)) begin
      burst_beats = ShortW'(remaining_q);
    end
    if (page_beats < PageBeatsW'(burst_beats)) begin
      burst_beats = ShortW'(page_beats);
    end
  end

  always_ff @(posedge clk_i) begin
    if (size) begin
      size_q         <= burst_beats;
      size_row_end_q <= (RowBeatsW'(burst_beats) == remaining_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_row_q   <= '0;
      row_addr_q    <= '0;
      addr_q        <= '0;
      remaining_q   <= '0;
      row_beats_q   <= '0;
      sized_q       <= 1'b0;
      burst_valid_q <= 1'b0;
    end else if (flush_i) begin
      burst_row_q   <= '0;
      row_addr_q    <= '0;
      addr_q        <= '0;
      remaining_q   <= '0;
      row_beats_q   <= '0;
      sized_q       <= 1'b0;
      burst_valid_q <= 1'b0;
    end else if (start_i) begin
      burst_row_q   <= '0;
      row_addr_q    <= base_i;
      addr_q        <= base_i;
      remaining_q   <= RowBeatsW'((fine_width_i + FINE_COUNT_W'(WordsPerBeat - 1)) >> LaneW);
      row_beats_q   <= RowBeatsW'((fine_width_i + FINE_COUNT_W'(WordsPerBeat - 1)) >> LaneW);
      sized_q       <= 1'b0;
      burst_valid_q <= 1'b0;
    end else begin
      if (size) begin
        sized_q <= 1'b1;
      end else if (issue) begin
        sized_q <= 1'b0;
        if (size_row_end_q) begin
          burst_row_q <= burst_row_q + 1'b1;
          row_addr_q  <= row_addr_q + AXI_ADDR_W'(stride_i);
          addr_q      <= row_addr_q + AXI_ADDR_W'(stride_i);
          remaining_q <= row_beats_q;
        end else begin
          addr_q      <= addr_q + (AXI_ADDR_W'(size_q) << BeatShift);
          remaining_q <= remaining_q - RowBeatsW'(size_q);
        end
      end
      if (issue) begin
        burst_valid_q <= 1'b1;
      end else if (wr_burst_ready_i) begin
        burst_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      wr_burst_o.addr <= addr_q;
      wr_burst_o.len  <= BURST_LEN_W'(size_q - 1'b1);
    end
  end

  assign wr_burst_valid_o = burst_valid_q;

  // the level is done once its last beat and its last burst are pushed. the pulse leaves from a
  // flop a cycle later, so the run input does not reach the output.
  logic beats_done_q;
  logic done_q;
  logic finish;
  logic finish_q;

  assign finish = run_i && !done_q && beats_done_q && bursts_done && !sized_q && !burst_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_done_q <= 1'b0;
      done_q       <= 1'b0;
      finish_q     <= 1'b0;
    end else if (flush_i || start_i) begin
      beats_done_q <= 1'b0;
      done_q       <= 1'b0;
      finish_q     <= 1'b0;
    end else begin
      if (beat_out_valid && wr_beat_ready_i && beat_out.frame_last) begin
        beats_done_q <= 1'b1;
      end
      if (finish) begin
        done_q <= 1'b1;
      end
      finish_q <= finish;
    end
  end

  assign done_o = finish_q;

endmodule
