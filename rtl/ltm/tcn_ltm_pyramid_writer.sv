module tcn_ltm_pyramid_writer
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_MAX_BEATS;
  import tcn_pkg::BURST_LEN_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [    AXI_ADDR_W-1:0] base_i,
    input logic [PLANE_STRIDE_W-1:0] stride_i,

    input logic            in_valid_i,
    input logic [ G_W-1:0] in_sample_i,
    input logic [QX_W-1:0] in_col_i,
    input logic [QY_W-1:0] in_row_i,
    input logic            in_col_last_i,
    input logic            in_row_last_i,

    output logic            burst_valid_o,
    input  logic            burst_pop_i,
    output tcn_ltm_wburst_t burst_o,
    output logic            burst_last_o,

    output logic           beat_valid_o,
    input  logic           beat_pop_i,
    output tcn_ltm_wbeat_t beat_o,

    output logic space_o,
    output logic busy_o
);

  localparam int unsigned Lanes = BEAT_BYTES / 2;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned PageShift = 12;
  localparam int unsigned BeatDepth = 2 * AXI_MAX_BEATS;
  localparam int unsigned BurstDepth = 8;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);
  localparam int unsigned BurstCountW = $clog2(BurstDepth + 1);

  // room kept for what the level pipelines still hold when the input stops
  localparam logic [BeatCountW-1:0] BeatLimit = BeatCountW'(BeatDepth - AXI_MAX_BEATS);
  localparam logic [BurstCountW-1:0] BurstLimit = BurstCountW'(BurstDepth / 2);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [LaneW-1:0]      last_lane;
  } stored_beat_t;

  typedef struct packed {
    tcn_ltm_wburst_t burst;
    logic            last;
  } stored_burst_t;

  // beat assembly
  logic         [Lanes-2:0][G_W-1:0] lane_q;
  logic         [LaneW-1:0]          lane;
  logic                              beat_done;
  stored_beat_t                      beat;

  assign lane      = in_col_i[LaneW-1:0];
  assign beat_done = in_valid_i && ((lane == LaneW'(Lanes - 1)) || in_col_last_i);

  always_ff @(posedge clk_i) begin
    if (in_valid_i && (lane != LaneW'(Lanes - 1))) begin
      lane_q[lane] <= in_sample_i;
    end
  end

  always_comb begin
    beat.data = '0;
    for (int k = 0; k < Lanes; k++) begin
      if (k == int'(lane)) begin
        beat.data[k*G_W+:G_W] = in_sample_i;
      end else if (k < int'(lane)) begin
        beat.data[k*G_W+:G_W] = lane_q[k];
      end
    end
    beat.last_lane = lane;
  end

  // row and beat addresses
  logic                  row_start;
  logic [AXI_ADDR_W-1:0] row_addr_q;
  logic [AXI_ADDR_W-1:0] beat_addr_q;
  logic [AXI_ADDR_W-1:0] row_start_addr;
  logic [AXI_ADDR_W-1:0] beat_addr;

  assign row_start      = in_valid_i && (in_col_i == '0);
  assign row_start_addr = (in_row_i == '0) ? base_i : row_addr_q + AXI_ADDR_W'(stride_i);
  assign beat_addr      = row_start ? row_start_addr : beat_addr_q;

  always_ff @(posedge clk_i) begin
    if (row_start) begin
      row_addr_q <= row_start_addr;
    end
    if (beat_done) begin
      beat_addr_q <= beat_addr + AXI_ADDR_W'(BEAT_BYTES);
    end else if (row_start) begin
      beat_addr_q <= row_start_addr;
    end
  end

  // bursts end at a row end, at 16 beats and at a 4 KB page end
  logic          [BURST_LEN_W-1:0] burst_beats_q;
  logic          [ AXI_ADDR_W-1:0] burst_addr_q;
  logic                            page_end;
  logic                            burst_close;
  stored_burst_t                   burst;

  assign page_end = (beat_addr[PageShift-1:BeatShift] == '1);
  assign burst_close = beat_done && (in_col_last_i || page_end ||
                                     (burst_beats_q == BURST_LEN_W'(AXI_MAX_BEATS - 1)));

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
      burst_addr_q <= beat_addr;
    end
  end

  assign burst.burst.addr = (burst_beats_q == '0) ? beat_addr : burst_addr_q;
  assign burst.burst.len  = burst_beats_q;
  assign burst.last       = in_col_last_i && in_row_last_i;

  // buffers; a burst is listed only once all its beats are in. the input stops on space_o early
  // enough that neither fills.
  logic          [ BeatCountW-1:0] beat_count;
  logic          [BurstCountW-1:0] burst_count;
  stored_beat_t                    beat_head;
  stored_burst_t                   burst_head;
  logic                            space_q;

  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo_ram #(
      .T    (stored_beat_t),
      .DEPTH(BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (beat_done),
      .in_ready_o (),
      .in_data_i  (beat),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_pop_i),
      .out_data_o (beat_head),
      .count_o    (beat_count)
  );

  tcn_fifo #(
      .T    (stored_burst_t),
      .DEPTH(BurstDepth)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (burst_close),
      .in_ready_o (),
      .in_data_i  (burst),
      .out_valid_o(burst_valid_o),
      .out_ready_i(burst_pop_i),
      .out_data_o (burst_head),
      .count_o    (burst_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q <= 1'b1;
    end else if (flush_i) begin
      space_q <= 1'b1;
    end else begin
      space_q <= (beat_count <= BeatLimit) && (burst_count <= BurstLimit);
    end
  end

  always_comb begin
    beat_o.data = beat_head.data;
    for (int k = 0; k < Lanes; k++) begin
      beat_o.strb[2*k+:2] = (k <= int'(beat_head.last_lane)) ? 2'b11 : 2'b00;
    end
  end

  assign burst_o      = burst_head.burst;
  assign burst_last_o = burst_head.last;
  assign space_o      = space_q;
  assign busy_o       = (beat_count != '0) || (burst_count != '0) || (burst_beats_q != '0);

endmodule
