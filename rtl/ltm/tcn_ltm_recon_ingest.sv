module tcn_ltm_recon_ingest
  import tcn_pkg::AXI_DATA_W;
  import tcn_ltm_pkg::*;
  import tcn_ltm_recon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic start_i,
    input logic run_i,

    input logic                                   base_mode_i,
    input logic [COARSE_COUNT_W-1:0]              coarse_width_i,
    input logic [   ROW_COUNT_W-1:0]              coarse_height_i,
    input logic [   BASE_POINTS-1:0][POINT_W-1:0] base_i,

    // the row ends follow from the width, so only the beat data is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             coarse_valid_i,
    output logic             coarse_ready_o,
    input  tcn_ltm_rd_beat_t coarse_beat_i,
    input  logic             coarse_e_valid_i,
    output logic             coarse_e_ready_o,
    input  tcn_ltm_rd_beat_t coarse_e_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // fine rows whose ring reads are all issued
    input logic [ROW_COUNT_W-1:0] feed_rows_i,

    output logic                                     ring_write_o,
    output logic                  [ RING_SLOT_W-1:0] ring_slot_o,
    output logic                  [COARSE_COL_W-1:0] ring_col_o,
    output tcn_ltm_recon_coarse_t                    ring_data_o,
    output logic                  [ ROW_COUNT_W-1:0] rows_written_o
);

  localparam int unsigned Stages = 4;
  localparam int unsigned GPerBeat = AXI_DATA_W / G_W;
  localparam int unsigned EPerBeat = AXI_DATA_W / E_WORD_W;
  localparam int unsigned GLaneW = $clog2(GPerBeat);
  localparam int unsigned ELaneW = $clog2(EPerBeat);
  localparam int unsigned SegmentW = G_W - G_FRAC;
  localparam int unsigned SlopeW = POINT_W + 1;
  localparam int unsigned RiseW = SlopeW + G_FRAC;
  localparam int unsigned CurveW = POINT_W + 2;
  localparam int unsigned GainShift = E_FRAC - G_FRAC;
  localparam logic signed [RiseW-1:0] RiseHalf = RiseW'(1 << (G_FRAC - 1));

  typedef struct packed {
    logic [RING_SLOT_W-1:0] slot;
    logic [COARSE_COL_W-1:0] col;
    logic row_end;
    logic [G_W-1:0] g;
    logic [E_W-1:0] e;
  } column_t;

  // column position in the coarse plane
  logic [ROW_COUNT_W-1:0] row_q;
  logic [COARSE_COL_W-1:0] col_q;
  logic [RING_SLOT_W-1:0] slot_q;
  logic [COARSE_COL_W-1:0] last_col_q;
  logic rows_done_q;
  logic slot_free_q;
  logic [ROW_COUNT_W-1:0] next_row;
  logic row_end;
  logic step;

  assign row_end = (col_q == last_col_q);
  assign step = run_i && !rows_done_q && coarse_valid_i && (base_mode_i || coarse_e_valid_i) &&
      slot_free_q;
  assign next_row = (step && row_end) ? row_q + 1'b1 : row_q;

  assign coarse_ready_o = step && (row_end || (col_q[GLaneW-1:0] == '1));
  assign coarse_e_ready_o = step && !base_mode_i && (row_end || (col_q[ELaneW-1:0] == '1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q       <= '0;
      col_q       <= '0;
      slot_q      <= '0;
      rows_done_q <= 1'b0;
    end else if (flush_i || start_i) begin
      row_q       <= '0;
      col_q       <= '0;
      slot_q      <= '0;
      rows_done_q <= 1'b0;
    end else if (step) begin
      if (row_end) begin
        row_q       <= next_row;
        col_q       <= '0;
        slot_q      <= (slot_q == RING_SLOT_W'(RING_SLOTS - 1)) ? '0 : slot_q + 1'b1;
        rows_done_q <= (next_row == coarse_height_i);
      end else begin
        col_q <= col_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      last_col_q <= COARSE_COL_W'(coarse_width_i - 1'b1);
    end
  end

  // a row may replace the one six rows up once the fine rows reading it are done; the fine
  // row count is a cycle old here, which only delays a row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= 1'b0;
    end else if (flush_i || start_i) begin
      slot_free_q <= 1'b1;
    end else begin
      slot_free_q <= (next_row < ROW_COUNT_W'(RING_SLOTS)) ||
          ({1'b0, feed_rows_i} + (ROW_COUNT_W + 1)'(2 * RING_SLOTS - 2 * TAP_REACH - 1) >=
           {next_row, 1'b0});
    end
  end

  // stage valids
  logic [Stages:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i || start_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], step};
    end
  end

  // unpack
  column_t column_s1;

  always_ff @(posedge clk_i) begin
    if (step) begin
      column_s1.slot    <= slot_q;
      column_s1.col     <= col_q;
      column_s1.row_end <= row_end;
      column_s1.g       <= coarse_beat_i.data[col_q[GLaneW-1:0]*G_W+:G_W];
      column_s1.e       <= coarse_e_beat_i.data[col_q[ELaneW-1:0]*E_WORD_W+:E_W];
    end
  end

  // base curve segment
  logic [ SegmentW:0] segment;
  logic [POINT_W-1:0] low;
  logic [POINT_W-1:0] high;

  assign segment = {1'b0, column_s1.g[G_W-1-:SegmentW]};
  assign low = base_i[segment];
  assign high = base_i[segment+1'b1];

  column_t column_s2;
  logic [POINT_W-1:0] low_s2;
  logic signed [SlopeW-1:0] slope_s2;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      column_s2 <= column_s1;
      low_s2    <= low;
      slope_s2  <= $signed({1'b0, high}) - $signed({1'b0, low});
    end
  end

  column_t column_s3;
  logic signed [CurveW-1:0] offset_s3;
  logic signed [RiseW-1:0] rise_s3;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      column_s3 <= column_s2;
      offset_s3 <= $signed({2'b00, low_s2}) - $signed({2'b00, column_s2.g});
      rise_s3   <= slope_s2 * $signed({1'b0, column_s2.g[G_FRAC-1:0]});
    end
  end

  // base gain (B(G) - G) << 5, or the E plane value
  logic signed [CurveW-1:0] gain;

  assign gain = offset_s3 + CurveW'((rise_s3 + RiseHalf) >>> G_FRAC);

  column_t column_s4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      column_s4 <= column_s3;
      if (base_mode_i) begin
        column_s4.e <= E_W'(gain) <<< GainShift;
      end
    end
  end

  assign ring_write_o = valid_q[4];
  assign ring_slot_o = column_s4.slot;
  assign ring_col_o = column_s4.col;
  assign ring_data_o.g = column_s4.g;
  assign ring_data_o.e = column_s4.e;

  // complete rows in the ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_written_o <= '0;
    end else if (flush_i || start_i) begin
      rows_written_o <= '0;
    end else if (valid_q[4] && column_s4.row_end) begin
      rows_written_o <= rows_written_o + 1'b1;
    end
  end

endmodule
