module tcn_ltm_rd_addr
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::BURST_LEN_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic               start_i,
    input  tcn_ltm_rd_stream_t stream_i,
    output logic               used_o,
    output logic               active_o,

    output logic                   req_valid_o,
    input  logic                   req_ready_i,
    output logic [ AXI_ADDR_W-1:0] req_addr_o,
    output logic [BURST_LEN_W-1:0] req_len_o,
    output logic                   req_bottom_o,
    output logic                   req_chunk_end_o,
    output logic                   req_row_end_o,
    output logic                   req_frame_end_o
);

  localparam int unsigned RowBeatsW = 13;
  localparam int unsigned ChunkW = RowBeatsW - BURST_LEN_W;
  localparam int unsigned BeatCountW = BURST_LEN_W + 1;
  localparam int unsigned PageW = 12;
  localparam int unsigned StepW = STRIDE_W + 1;
  localparam int unsigned ChunkBytes = CHUNK_BEATS * BEAT_BYTES;

  // stream shape
  logic [RowBeatsW-1:0] start_row_beats;
  logic [RowBeatsW-1:0] start_row_last_beat;
  logic [LTM_HEIGHT_W-1:0] start_groups;
  logic start_used;

  assign start_row_beats = RowBeatsW'(({1'b0, stream_i.row_bytes} + 17'd15) >> 4);
  assign start_row_last_beat = start_row_beats - 1'b1;
  assign start_groups = stream_i.chunked ? (stream_i.rows >> 1) : stream_i.rows;
  assign start_used = stream_i.enable && (start_groups != '0) && (stream_i.row_bytes != '0);

  logic                    active_q;
  logic                    chunked_q;
  logic [       StepW-1:0] step_q;
  logic [      ChunkW-1:0] last_chunk_q;
  logic [  BeatCountW-1:0] last_beats_q;
  logic [LTM_HEIGHT_W-1:0] groups_left_q;

  // position in the stream
  logic                    bottom_q;
  logic [      ChunkW-1:0] chunk_q;
  logic                    split_q;
  logic [  AXI_ADDR_W-1:0] split_addr_q;
  logic [  BeatCountW-1:0] split_beats_q;
  logic [  AXI_ADDR_W-1:0] top_row_q;
  logic [  AXI_ADDR_W-1:0] bottom_row_q;
  logic [  AXI_ADDR_W-1:0] top_addr_q;
  logic [  AXI_ADDR_W-1:0] bottom_addr_q;

  // next burst
  logic                    slot_free;
  logic                    advance;
  logic                    chunk_final;
  logic [  BeatCountW-1:0] chunk_beats;
  logic [  AXI_ADDR_W-1:0] burst_addr;
  logic [  BeatCountW-1:0] want_beats;
  logic [             8:0] page_beats;
  logic                    cut;
  logic [  BeatCountW-1:0] burst_beats;
  logic                    chunk_done;
  logic                    group_end;
  logic                    stream_end;
  logic [  AXI_ADDR_W-1:0] next_top_row;
  logic [  AXI_ADDR_W-1:0] next_bottom_row;

  assign slot_free       = !req_valid_o || req_ready_i;
  assign advance         = active_q && slot_free;
  assign chunk_final     = (chunk_q == last_chunk_q);
  assign chunk_beats     = chunk_final ? last_beats_q : BeatCountW'(CHUNK_BEATS);
  assign burst_addr      = split_q ? split_addr_q : (bottom_q ? bottom_addr_q : top_addr_q);
  assign want_beats      = split_q ? split_beats_q : chunk_beats;
  assign page_beats      = beats_to_page(burst_addr[PageW-1:0]);
  assign cut             = (page_beats < 9'(want_beats));
  assign burst_beats     = cut ? BeatCountW'(page_beats) : want_beats;
  assign chunk_done      = !cut;
  assign group_end       = chunk_done && chunk_final && (bottom_q || !chunked_q);
  assign stream_end      = group_end && (groups_left_q == LTM_HEIGHT_W'(1));

  assign next_top_row    = top_row_q + AXI_ADDR_W'(step_q);
  assign next_bottom_row = bottom_row_q + AXI_ADDR_W'(step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= start_used;
    end else if (advance && stream_end) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      chunked_q    <= stream_i.chunked;
      step_q       <= stream_i.chunked ? {stream_i.stride, 1'b0} : StepW'(stream_i.stride);
      last_chunk_q <= start_row_last_beat[RowBeatsW-1:BURST_LEN_W];
      last_beats_q <= {1'b0, start_row_last_beat[BURST_LEN_W-1:0]} + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bottom_q      <= 1'b0;
      chunk_q       <= '0;
      split_q       <= 1'b0;
      groups_left_q <= '0;
    end else if (flush_i) begin
      bottom_q      <= 1'b0;
      chunk_q       <= '0;
      split_q       <= 1'b0;
      groups_left_q <= '0;
    end else if (start_i) begin
      bottom_q      <= 1'b0;
      chunk_q       <= '0;
      split_q       <= 1'b0;
      groups_left_q <= start_groups;
    end else if (advance) begin
      split_q <= cut;
      if (group_end) begin
        groups_left_q <= groups_left_q - 1'b1;
      end
      if (chunk_done) begin
        bottom_q <= chunked_q && !bottom_q;
        if (!chunked_q || bottom_q) begin
          chunk_q <= chunk_final ? '0 : chunk_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      top_row_q     <= stream_i.base;
      bottom_row_q  <= stream_i.base + AXI_ADDR_W'(stream_i.stride);
      top_addr_q    <= stream_i.base;
      bottom_addr_q <= stream_i.base + AXI_ADDR_W'(stream_i.stride);
    end else if (advance) begin
      if (cut) begin
        split_addr_q  <= {burst_addr[AXI_ADDR_W-1:PageW] + 1'b1, PageW'(0)};
        split_beats_q <= want_beats - BeatCountW'(page_beats);
      end
      if (group_end) begin
        top_row_q     <= next_top_row;
        bottom_row_q  <= next_bottom_row;
        top_addr_q    <= next_top_row;
        bottom_addr_q <= next_bottom_row;
      end else if (chunk_done && (!chunked_q || bottom_q)) begin
        top_addr_q    <= top_addr_q + AXI_ADDR_W'(ChunkBytes);
        bottom_addr_q <= bottom_addr_q + AXI_ADDR_W'(ChunkBytes);
      end
    end
  end

  // burst register
  logic                   req_valid_q;
  logic [ AXI_ADDR_W-1:0] req_addr_q;
  logic [BURST_LEN_W-1:0] req_len_q;
  logic                   req_bottom_q;
  logic                   req_chunk_end_q;
  logic                   req_row_end_q;
  logic                   req_frame_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (flush_i) begin
      req_valid_q <= 1'b0;
    end else if (slot_free) begin
      req_valid_q <= active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      req_addr_q      <= burst_addr;
      req_len_q       <= BURST_LEN_W'(burst_beats - 1'b1);
      req_bottom_q    <= bottom_q;
      req_chunk_end_q <= chunk_done;
      req_row_end_q   <= group_end;
      req_frame_end_q <= stream_end;
    end
  end

  assign used_o          = start_used;
  assign active_o        = active_q || req_valid_q;
  assign req_valid_o     = req_valid_q;
  assign req_addr_o      = req_addr_q;
  assign req_len_o       = req_len_q;
  assign req_bottom_o    = req_bottom_q;
  assign req_chunk_end_o = req_chunk_end_q;
  assign req_row_end_o   = req_row_end_q;
  assign req_frame_end_o = req_frame_end_q;

endmodule
