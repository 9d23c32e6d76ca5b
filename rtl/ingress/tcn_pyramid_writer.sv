module tcn_pyramid_writer
  import tcn_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 32,
    parameter int unsigned REQ_DEPTH = 8,
    parameter int unsigned DATA_MARGIN = 8,
    parameter int unsigned REQ_MARGIN = 4,
    parameter int unsigned SLOTS = 2,
    localparam int unsigned SlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    flush_i,
    input  logic                                    in_valid_i,
    input  logic      [ GRAY_W-1:0]                 in_pixel_i,
    input  logic      [WIDTH_W-1:0]                 in_col_i,
    input  logic                                    in_col_last_i,
    input  logic                                    in_row_first_i,
    input  logic                                    in_row_last_i,
    input  logic      [  SlotW-1:0]                 in_slot_i,
    input  logic      [  SLOTS-1:0][AXI_ADDR_W-1:0] slot_base_i,
    input  logic      [  SLOTS-1:0][          15:0] slot_stride_i,
    input  logic      [  SLOTS-1:0][     TAG_W-1:0] slot_tag_i,
    output logic                                    req_valid_o,
    input  logic                                    req_ready_i,
    output tcn_wreq_t                               req_o,
    output logic      [  SlotW-1:0]                 req_slot_o,
    output logic                                    req_frame_last_o,
    output logic                                    dat_valid_o,
    input  logic                                    dat_ready_i,
    output tcn_wdat_t                               dat_o,
    output logic                                    space_o,
    output logic                                    busy_o
);

  localparam int unsigned Lanes = BEAT_BYTES / 2;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned PageShift = $clog2(PAGE_BYTES);
  localparam int unsigned BeatCountW = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned DataCountW = $clog2(DATA_DEPTH + 1);
  localparam int unsigned ReqCountW = $clog2(REQ_DEPTH + 1);
  localparam logic [DataCountW-1:0] DataLimit = DataCountW'(DATA_DEPTH - DATA_MARGIN);
  localparam logic [ReqCountW-1:0] ReqLimit = ReqCountW'(REQ_DEPTH - REQ_MARGIN);

  typedef struct packed {
    tcn_wreq_t        req;
    logic [SlotW-1:0] slot;
    logic             frame_last;
  } burst_t;

  logic      [     Lanes-1:0][GRAY_W-1:0] lane_q;
  logic      [     LaneW-1:0]             lane;
  logic                                   row_start;
  logic                                   beat_done;
  logic      [AXI_ADDR_W-1:0]             row_start_address;
  logic      [AXI_ADDR_W-1:0]             row_address_q;
  logic      [AXI_ADDR_W-1:0]             beat_address_q;
  logic      [AXI_ADDR_W-1:0]             burst_address_q;
  logic      [BeatCountW-1:0]             burst_beats_q;
  logic                                   page_end;
  logic                                   burst_close;

  tcn_wdat_t                              beat;
  burst_t                                 burst;
  burst_t                                 burst_out;

  logic                                   data_fifo_ready;
  logic      [DataCountW-1:0]             data_count;
  logic                                   req_fifo_ready;
  logic      [ ReqCountW-1:0]             req_count;
  logic                                   space_q;

  // beat assembly
  assign lane      = in_col_i[LaneW-1:0];
  assign row_start = in_valid_i && (in_col_i == '0);
  assign beat_done = in_valid_i && ((lane == LaneW'(Lanes - 1)) || in_col_last_i);

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      lane_q[lane] <= in_pixel_i;
    end
  end

  always_comb begin
    beat.data = '0;
    beat.strb = '0;
    for (int k = 0; k < Lanes; k++) begin
      if (k == int'(lane)) begin
        beat.data[k*GRAY_W+:GRAY_W] = in_pixel_i;
      end else if (k < int'(lane)) begin
        beat.data[k*GRAY_W+:GRAY_W] = lane_q[k];
      end
      if (k <= int'(lane)) begin
        beat.strb[2*k+:2] = 2'b11;
      end
    end
    beat.last = burst_close;
  end

  // row and beat addresses
  assign row_start_address = in_row_first_i ? slot_base_i[in_slot_i]
                                            : row_address_q + AXI_ADDR_W'(slot_stride_i[in_slot_i]);

  always_ff @(posedge clk_i) begin
    if (row_start) begin
      row_address_q  <= row_start_address;
      beat_address_q <= row_start_address;
    end else if (beat_done) begin
      beat_address_q <= beat_address_q + AXI_ADDR_W'(BEAT_BYTES);
    end
  end

  // burst split at row end, 16 beats and 4 KB
  assign page_end = (beat_address_q[PageShift-1:BeatShift] == '1);
  assign burst_close = beat_done && (in_col_last_i || page_end ||
                                     (burst_beats_q == BeatCountW'(AXI_MAX_BEATS - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_beats_q <= '0;
    end else if (flush_i) begin
      burst_beats_q <= '0;
    end else if (beat_done) begin
      burst_beats_q <= burst_close ? '0 : burst_beats_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_done && (burst_beats_q == '0)) begin
      burst_address_q <= beat_address_q;
    end
  end

  assign burst.req.addr   = (burst_beats_q == '0) ? beat_address_q : burst_address_q;
  assign burst.req.len    = BURST_LEN_W'(burst_beats_q);
  assign burst.req.tag    = slot_tag_i[in_slot_i];
  assign burst.slot       = in_slot_i;
  assign burst.frame_last = in_col_last_i && in_row_last_i;

  // buffers
  tcn_fifo_ram #(
      .T    (tcn_wdat_t),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (beat_done),
      .in_ready_o (data_fifo_ready),
      .in_data_i  (beat),
      .out_valid_o(dat_valid_o),
      .out_ready_i(dat_ready_i),
      .out_data_o (dat_o),
      .count_o    (data_count)
  );

  tcn_fifo #(
      .T    (burst_t),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (burst_close),
      .in_ready_o (req_fifo_ready),
      .in_data_i  (burst),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_data_o (burst_out),
      .count_o    (req_count)
  );

  assign req_o            = burst_out.req;
  assign req_slot_o       = burst_out.slot;
  assign req_frame_last_o = burst_out.frame_last;

  // the margins cover beats still in the level pipelines when the input stops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q <= 1'b1;
    end else if (flush_i) begin
      space_q <= 1'b1;
    end else begin
      space_q <= data_fifo_ready && req_fifo_ready && (data_count <= DataLimit) &&
          (req_count <= ReqLimit);
    end
  end

  assign space_o = space_q;
  assign busy_o  = (data_count != '0) || (req_count != '0);

endmodule
