module tcn_ingress_pack
  import tcn_pkg::*;
  import tcn_ingress_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    input  logic                             px_valid_i,
    output logic                             px_ready_o,
    input  tcn_in_px_beat_t                  px_i,
    input  logic            [AXI_ADDR_W-1:0] region_base_i,
    input  logic            [          15:0] raw_stride_i,
    input  logic            [     TAG_W-1:0] tag_i,
    input  logic                             job_last_i,
    output logic                             req_valid_o,
    input  logic                             req_ready_i,
    output tcn_in_raw_req_t                  req_o,
    output logic                             dat_valid_o,
    input  logic                             dat_ready_i,
    output tcn_wdat_t                        dat_o,
    output logic                             idle_o
);

  localparam int unsigned DataDepth = 32;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned PairBytes = 3;
  localparam int unsigned PosW = $clog2(BEAT_BYTES) + 1;
  localparam int unsigned SpillBytes = PairBytes;
  localparam int unsigned MergedW = AXI_DATA_W + 8 * SpillBytes;
  localparam int unsigned PageBeatW = $clog2(PAGE_BYTES / BEAT_BYTES);
  localparam int unsigned BeatOffsetW = $clog2(BEAT_BYTES);

  // row and burst position
  logic            [         AXI_ADDR_W-1:0] row_addr_q;
  logic            [         AXI_ADDR_W-1:0] beat_addr_q;
  logic            [         AXI_ADDR_W-1:0] burst_addr_q;
  logic            [        BURST_LEN_W-1:0] burst_beats_q;
  logic            [                   15:0] stride_q;
  logic            [              TAG_W-1:0] tag_q;
  logic                                      job_last_q;

  // byte staging
  logic            [         AXI_DATA_W-1:0] stage_q;
  logic            [               PosW-1:0] pos_q;
  logic                                      tail_valid_q;
  logic            [       8*SpillBytes-1:0] tail_data_q;
  logic            [         SpillBytes-1:0] tail_strb_q;
  logic                                      tail_frame_last_q;

  logic                                      px_take;
  logic            [        8*PairBytes-1:0] pair_bytes;
  logic            [            MergedW-1:0] merged;
  logic            [               PosW-1:0] next_pos;
  logic                                      beat_full;
  logic                                      pair_emits;
  logic                                      tail_needed;

  logic                                      emit;
  logic            [         AXI_DATA_W-1:0] emit_data;
  logic            [         AXI_STRB_W-1:0] emit_strb;
  logic                                      emit_row_last;
  logic                                      emit_frame_last;
  logic                                      emit_burst_last;
  logic            [         AXI_ADDR_W-1:0] emit_burst_addr;
  logic            [         AXI_ADDR_W-1:0] next_row_addr;

  logic                                      dat_ready_in;
  logic                                      req_ready_in;
  logic                                      req_push;
  tcn_in_raw_req_t                           req_entry;
  tcn_wdat_t                                 dat_entry;
  logic            [$clog2(DataDepth+1)-1:0] dat_count;
  logic            [ $clog2(ReqDepth+1)-1:0] req_count;

  assign pair_bytes  = {px_i.px[1], px_i.px[0]};
  assign merged      = {{(8 * SpillBytes) {1'b0}}, stage_q} | (MergedW'(pair_bytes) << (8 * pos_q));
  assign next_pos    = pos_q + PosW'(PairBytes);
  assign beat_full   = (next_pos >= PosW'(BEAT_BYTES));
  assign pair_emits  = beat_full || px_i.row_last;
  assign tail_needed = px_i.row_last && (next_pos > PosW'(BEAT_BYTES));

  // the last pair of a row can fill one beat and start another, so the partial beat leaves a
  // cycle later from the tail register. The pair taken beside it opens the next row and never
  // emits, because every row has at least MIN_SIZE / 2 pairs, so ready needs no look at the pair.
  assign px_ready_o  = dat_ready_in && req_ready_in;
  assign px_take     = px_valid_i && px_ready_o;

  // beat emission
  always_comb begin
    emit            = 1'b0;
    emit_data       = '0;
    emit_strb       = '0;
    emit_row_last   = 1'b0;
    emit_frame_last = 1'b0;
    if (tail_valid_q) begin
      emit            = dat_ready_in && req_ready_in;
      emit_data       = AXI_DATA_W'(tail_data_q);
      emit_strb       = AXI_STRB_W'(tail_strb_q);
      emit_row_last   = 1'b1;
      emit_frame_last = tail_frame_last_q;
    end else if (px_take && pair_emits) begin
      emit      = 1'b1;
      emit_data = merged[AXI_DATA_W-1:0];
      if (beat_full) begin
        emit_strb       = '1;
        emit_row_last   = px_i.row_last && !tail_needed;
        emit_frame_last = px_i.frame_last && !tail_needed;
      end else begin
        emit_strb       = AXI_STRB_W'((1 << next_pos) - 1);
        emit_row_last   = 1'b1;
        emit_frame_last = px_i.frame_last;
      end
    end
  end

  assign emit_burst_addr = (burst_beats_q == '0) ? beat_addr_q : burst_addr_q;
  assign emit_burst_last = (burst_beats_q == '1) || emit_row_last ||
                           (beat_addr_q[BeatOffsetW+:PageBeatW] == '1);
  assign next_row_addr = (px_i.frame_first) ? region_base_i : row_addr_q + AXI_ADDR_W'(stride_q);

  assign dat_entry.data = emit_data;
  assign dat_entry.strb = emit_strb;
  assign dat_entry.last = emit_burst_last;
  assign req_push = emit && emit_burst_last;
  assign req_entry.req.addr = emit_burst_addr;
  assign req_entry.req.len = burst_beats_q;
  assign req_entry.req.tag = tag_q;
  assign req_entry.job_end = emit_frame_last && job_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q         <= '0;
      stage_q       <= '0;
      tail_valid_q  <= 1'b0;
      burst_beats_q <= '0;
      row_addr_q    <= '0;
      beat_addr_q   <= '0;
      burst_addr_q  <= '0;
      stride_q      <= '0;
      tag_q         <= '0;
      job_last_q    <= 1'b0;
    end else if (flush_i) begin
      pos_q         <= '0;
      stage_q       <= '0;
      tail_valid_q  <= 1'b0;
      burst_beats_q <= '0;
      row_addr_q    <= '0;
      beat_addr_q   <= '0;
      burst_addr_q  <= '0;
      stride_q      <= '0;
      tag_q         <= '0;
      job_last_q    <= 1'b0;
    end else begin
      if (emit) begin
        burst_beats_q <= emit_burst_last ? '0 : burst_beats_q + 1'b1;
        burst_addr_q  <= emit_burst_addr;
        beat_addr_q   <= beat_addr_q + AXI_ADDR_W'(BEAT_BYTES);
      end
      if (tail_valid_q && emit) begin
        tail_valid_q <= 1'b0;
      end
      if (px_take) begin
        if (px_i.frame_first) begin
          stride_q   <= raw_stride_i;
          tag_q      <= tag_i;
          job_last_q <= job_last_i;
        end
        if (px_i.row_first) begin
          row_addr_q  <= next_row_addr;
          beat_addr_q <= next_row_addr;
        end
        if (px_i.row_last) begin
          pos_q   <= '0;
          stage_q <= '0;
        end else if (beat_full) begin
          pos_q   <= next_pos - PosW'(BEAT_BYTES);
          stage_q <= AXI_DATA_W'(merged[MergedW-1:AXI_DATA_W]);
        end else begin
          pos_q   <= next_pos;
          stage_q <= merged[AXI_DATA_W-1:0];
        end
        if (tail_needed) begin
          tail_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (px_take && tail_needed) begin
      tail_data_q       <= merged[MergedW-1:AXI_DATA_W];
      tail_frame_last_q <= px_i.frame_last;
      tail_strb_q       <= SpillBytes'((1 << (next_pos - PosW'(BEAT_BYTES))) - 1);
    end
  end

  // burst buffers
  tcn_fifo_ram #(
      .T    (tcn_wdat_t),
      .DEPTH(DataDepth)
  ) u_dat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (emit),
      .in_ready_o (dat_ready_in),
      .in_data_i  (dat_entry),
      .out_valid_o(dat_valid_o),
      .out_ready_i(dat_ready_i),
      .out_data_o (dat_o),
      .count_o    (dat_count)
  );

  tcn_fifo #(
      .T    (tcn_in_raw_req_t),
      .DEPTH(ReqDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (req_push),
      .in_ready_o (req_ready_in),
      .in_data_i  (req_entry),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_data_o (req_o),
      .count_o    (req_count)
  );

  assign idle_o = !tail_valid_q && (pos_q == '0) && (dat_count == '0) && (req_count == '0);

endmodule
