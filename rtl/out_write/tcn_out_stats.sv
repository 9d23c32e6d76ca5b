module tcn_out_stats
  import tcn_pkg::*;
#(
    parameter int unsigned RECORDS = 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic [AXI_ADDR_W-1:0] stats_base_i,
    input  logic [   COUNT_W-1:0] alternates_i,
    input  logic                  rect_done_i,
    output logic                  credit_high_o,

    input  logic       stats_valid_i,
    output logic       stats_ready_o,
    input  tcn_stats_t stats_i,

    output logic                   req_valid_o,
    input  logic                   req_ready_i,
    output logic [ AXI_ADDR_W-1:0] req_addr_o,
    output logic [BURST_LEN_W-1:0] req_len_o,
    output logic                   req_job_last_o,
    output logic                   beat_valid_o,
    input  logic                   beat_ready_i,
    output logic [ AXI_DATA_W-1:0] beat_data_o,
    output logic [ AXI_STRB_W-1:0] beat_strb_o
);

  localparam int unsigned CreditW = 5;
  localparam int unsigned RecordWords = 8;
  localparam int unsigned WordW = 32;
  localparam int unsigned WordsPerBeat = AXI_DATA_W / WordW;
  localparam int unsigned ClippedFieldW = 16;
  localparam int unsigned ClippedPadW = ClippedFieldW - CLIP_COUNT_W;
  localparam int unsigned WeightPadW = WordW - WEIGHT_W - 2 * VEC_W;
  localparam int unsigned RecordBeats = 2;
  localparam int unsigned RecordShift = $clog2(RecordWords * WordW / 8);

  logic                                    record_valid;
  tcn_stats_t                              record;
  logic                                    record_pop;
  logic       [    CreditW-1:0]            credit_q;
  logic                                    sending_q;
  logic                                    second_beat_q;
  logic                                    req_take;
  logic                                    beat_take;
  logic       [RecordWords-1:0][WordW-1:0] words;

  tcn_fifo #(
      .T    (tcn_stats_t),
      .DEPTH(RECORDS)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (stats_valid_i),
      .in_ready_o (stats_ready_o),
      .in_data_i  (stats_i),
      .out_valid_o(record_valid),
      .out_ready_i(record_pop),
      .out_data_o (record),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // a record waits until its tile's rows have been handed over
  assign req_valid_o    = record_valid && !sending_q && (credit_q != '0);
  assign req_take       = req_valid_o && req_ready_i;
  assign req_addr_o     = stats_base_i + AXI_ADDR_W'({record.index, {RecordShift{1'b0}}});
  assign req_len_o      = BURST_LEN_W'(RecordBeats - 1);
  assign req_job_last_o = record.last;

  // rectangles run ahead of their records by at most what the writer still holds
  // once headers are refused, so the counter cannot wrap
  assign credit_high_o  = credit_q[CreditW-1];

  assign beat_valid_o   = sending_q;
  assign beat_take      = beat_valid_o && beat_ready_i;
  assign record_pop     = beat_take && second_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q      <= '0;
      sending_q     <= 1'b0;
      second_beat_q <= 1'b0;
    end else if (flush_i) begin
      credit_q      <= '0;
      sending_q     <= 1'b0;
      second_beat_q <= 1'b0;
    end else begin
      if (rect_done_i != req_take) begin
        credit_q <= rect_done_i ? credit_q + 1'b1 : credit_q - 1'b1;
      end
      if (req_take || record_pop) begin
        sending_q <= req_take;
      end
      if (beat_take) begin
        second_beat_q <= !second_beat_q;
      end
    end
  end

  // record words, slots past the job's alternates read zero
  always_comb begin
    words    = '0;
    words[0] = {record.row, record.col, ClippedPadW'(0), record.ref_clipped};
    for (int slot = 0; slot < MAX_ALTS; slot++) begin
      if (COUNT_W'(slot) < alternates_i) begin
        words[slot+1] = {
          WeightPadW'(0), record.mean_weight[slot], record.vec[slot].dy, record.vec[slot].dx
        };
      end
    end
  end

  assign beat_data_o = second_beat_q ? words[2*WordsPerBeat-1:WordsPerBeat]
                                     : words[WordsPerBeat-1:0];
  assign beat_strb_o = '1;

endmodule
