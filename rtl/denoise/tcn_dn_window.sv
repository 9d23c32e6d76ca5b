module tcn_dn_window
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic job_start_i,
    input logic job_denoise_i,

    // issued slot and its merge pixel
    input logic         issue_i,
    input tcn_dn_slot_t slot_i,
    // the merge's last flag is only checked
    // verilator lint_off UNUSEDSIGNAL
    input tcn_px_beat_t px_i,
    // verilator lint_on UNUSEDSIGNAL

    // store data of the slot, two cycles after issue
    input tcn_dn_pair_t       [TAPS-2:0] line_data_i,
    input tcn_dn_thresholds_t            threshold_data_i,
    input tcn_dn_pair_t                  row_carry_data_i,
    input tcn_dn_pair_t                  column_carry_data_i,

    // input pair as it enters the window
    output logic         column_valid_o,
    output tcn_dn_slot_t column_slot_o,
    output tcn_dn_pair_t column_input_o,
    output logic         column_center_o,

    // taps of one complete window
    output logic                                                        taps_valid_o,
    output logic           [LANES-1:0][       NEIGHBORS-1:0][OUT_W-1:0] taps_o,
    output logic           [LANES-1:0][       NEIGHBORS-1:0]            included_o,
    output tcn_dn_values_t                                              center_o,
    output logic           [LANES-1:0][STRENGTH_INDEX_W-1:0]            strength_index_o,
    output logic                                                        last_o,
    output logic                                                        busy_o
);

  localparam int unsigned Center = TAPS / 2;
  localparam int unsigned Newest = TAPS - 1;
  localparam int unsigned SelectW = $clog2(TAPS);
  localparam int unsigned StrengthShift = 7;

  // clear on a flush or on the start of a denoised job
  logic clear;

  assign clear = flush_i || (job_start_i && job_denoise_i);

  // read and return stages
  logic         read_valid_q;
  logic         data_valid_q;
  logic         column_valid_q;
  tcn_dn_slot_t read_slot_q;
  tcn_dn_slot_t data_slot_q;
  tcn_dn_slot_t column_slot_q;
  tcn_dn_pair_t read_px_q;
  tcn_dn_pair_t data_px_q;
  tcn_dn_pair_t px_pair;
  logic         px_take;

  assign px_take = issue_i && (slot_i.source == SOURCE_MERGE);

  for (genvar l = 0; l < LANES; l++) begin : g_px
    assign px_pair[l].value = px_i.px[l];
    assign px_pair[l].wsum  = px_i.wsum[l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      data_valid_q   <= 1'b0;
      column_valid_q <= 1'b0;
    end else if (clear) begin
      read_valid_q   <= 1'b0;
      data_valid_q   <= 1'b0;
      column_valid_q <= 1'b0;
    end else begin
      read_valid_q   <= issue_i;
      data_valid_q   <= read_valid_q;
      column_valid_q <= data_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      read_slot_q <= slot_i;
    end
    if (px_take) begin
      read_px_q <= px_pair;
    end
    if (read_valid_q) begin
      data_slot_q <= read_slot_q;
    end
    if (read_valid_q && (read_slot_q.source == SOURCE_MERGE)) begin
      data_px_q <= read_px_q;
    end
    if (data_valid_q) begin
      column_slot_q <= data_slot_q;
    end
  end

  // input pair of the slot
  tcn_dn_pair_t input_pair;

  always_comb begin
    unique case (data_slot_q.source)
      SOURCE_ROW_CARRY:    input_pair = row_carry_data_i;
      SOURCE_COLUMN_CARRY: input_pair = column_carry_data_i;
      default:             input_pair = data_px_q;
    endcase
  end

  // a tap past a frame edge reads its mirror image inside the window
  function automatic logic [SelectW-1:0] row_source(int row, tcn_dn_edge_t top,
                                                    tcn_dn_edge_t bottom);
    int distance;
    if (top.mirror) begin
      distance = int'(top.distance);
      if (2 * row + distance < 4) return SelectW'(4 - distance - row);
    end
    if (bottom.mirror) begin
      distance = int'(bottom.distance);
      if (2 * row > 4 + distance) return SelectW'(4 + distance - row);
    end
    return SelectW'(row);
  endfunction

  function automatic logic [SelectW-1:0] column_source(int column, int lane, tcn_dn_edge_t left,
                                                       tcn_dn_edge_t right);
    int distance;
    if (left.mirror) begin
      distance = int'(left.distance);
      if (column + distance < 2) return SelectW'(4 - 2 * distance - lane - column);
    end
    if (right.mirror) begin
      distance = int'(right.distance);
      if (column > 2 + distance) return SelectW'(5 + 2 * distance - lane - column);
    end
    return SelectW'(column);
  endfunction

  logic [TAPS-1:0][SelectW-1:0] row_source_q;
  logic [LANES-1:0][TAPS-1:0][SelectW-1:0] column_source_q;

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      for (int i = 0; i < TAPS; i++) begin
        row_source_q[i] <= row_source(i, data_slot_q.edges.top, data_slot_q.edges.bottom);
        for (int l = 0; l < LANES; l++) begin
          column_source_q[l][i] <=
              column_source(i, l, data_slot_q.edges.left, data_slot_q.edges.right);
        end
      end
    end
  end

  // register window of five rows two apart by five pairs, whose center row also keeps weight
  // sums and thresholds, and whose newest input-row pair is the slot's input pair
  tcn_dn_values_t     [       TAPS-1:0][ Newest-1:0]             values_q;
  tcn_dn_values_t     [     Newest-1:0]                          line_q;
  tcn_dn_pair_t                                                  input_q;
  tcn_dn_values_t     [       TAPS-1:0][   TAPS-1:0]             window;
  logic               [  Newest:Center][  LANES-1:0][WSUM_W-1:0] center_wsum_q;
  tcn_dn_thresholds_t [Newest:Center+1]                          threshold_q;
  // elements of a packed array are unsigned, so each is read through $signed
  logic               [      LANES-1:0][BOUND_W-1:0]             lower_q;
  logic               [      LANES-1:0][BOUND_W-1:0]             upper_q;

  for (genvar i = 0; i < TAPS; i++) begin : g_rows
    for (genvar p = 0; p < TAPS; p++) begin : g_pairs
      if (p < Newest) begin : g_held
        assign window[i][p] = values_q[i][p];
      end else if (i < Newest) begin : g_line
        assign window[i][p] = line_q[i];
      end else begin : g_input
        for (genvar l = 0; l < LANES; l++) begin : g_lanes
          assign window[i][p][l] = input_q[l].value;
        end
      end
    end
  end

  // accepted range u - (16 t + 15) to u + 16 t + 15 of the next center, empty for t = -1
  logic [LANES-1:0][BOUND_W-1:0] next_center;
  logic [LANES-1:0][BOUND_W-1:0] reach;

  for (genvar l = 0; l < LANES; l++) begin : g_range
    assign next_center[l] = BOUND_W'(window[Center][Center+1][l]);
    assign reach[l]       = BOUND_W'($signed({threshold_q[Center+1][l], 4'hf}));
  end

  // the input pair loads in every slot, the rest of the window only in rows that emit
  logic window_shift;

  assign window_shift = data_valid_q && data_slot_q.window;

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      input_q <= input_pair;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_shift) begin
      for (int i = 0; i < TAPS; i++) begin
        for (int p = 0; p < Newest; p++) begin
          values_q[i][p] <= window[i][p+1];
        end
      end
      for (int i = 0; i < Newest; i++) begin
        for (int l = 0; l < LANES; l++) begin
          line_q[i][l] <= line_data_i[i][l].value;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        center_wsum_q[Newest][l] <= line_data_i[Center][l].wsum;
      end
      for (int p = Center; p < Newest; p++) begin
        center_wsum_q[p] <= center_wsum_q[p+1];
      end
      threshold_q[Newest] <= threshold_data_i;
      for (int p = Center + 1; p < Newest; p++) begin
        threshold_q[p] <= threshold_q[p+1];
      end
      for (int l = 0; l < LANES; l++) begin
        lower_q[l] <= next_center[l] - reach[l];
        upper_q[l] <= next_center[l] + reach[l];
      end
    end
  end

  assign column_valid_o  = column_valid_q;
  assign column_slot_o   = column_slot_q;
  assign column_center_o = column_valid_q && column_slot_q.center_next;

  assign column_input_o  = input_q;

  // taps with their mirrors, and the neighbor tests
  logic [LANES-1:0][NEIGHBORS-1:0][OUT_W-1:0] taps;
  logic [LANES-1:0][NEIGHBORS-1:0]            included;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      int n;
      n = 0;
      for (int i = 0; i < TAPS; i++) begin
        for (int p = 0; p < TAPS; p++) begin
          if (i != Center || p != Center) begin
            taps[l][n] = window[row_source_q[i]][column_source_q[l][p]][l];
            included[l][n] = ($signed({2'b00, taps[l][n]}) >= $signed(lower_q[l])) &&
                ($signed({2'b00, taps[l][n]}) <= $signed(upper_q[l]));
            n++;
          end
        end
      end
    end
  end

  logic                                                        taps_valid_q;
  logic           [LANES-1:0][       NEIGHBORS-1:0][OUT_W-1:0] taps_q;
  logic           [LANES-1:0][       NEIGHBORS-1:0]            included_q;
  tcn_dn_values_t                                              center_q;
  logic           [LANES-1:0][STRENGTH_INDEX_W-1:0]            strength_index_q;
  logic                                                        last_q;
  logic                                                        emit;

  assign emit = column_valid_q && column_slot_q.emit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_valid_q <= 1'b0;
    end else if (clear) begin
      taps_valid_q <= 1'b0;
    end else begin
      taps_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      for (int l = 0; l < LANES; l++) begin
        for (int n = 0; n < NEIGHBORS; n++) begin
          taps_q[l][n] <= included[l][n] ? taps[l][n] : '0;
        end
        included_q[l] <= included[l];
        center_q[l] <= window[Center][Center][l];
        strength_index_q[l] <= (center_wsum_q[Center][l] >> StrengthShift) >= WSUM_W'(STRENGTHS)
                             ? STRENGTH_INDEX_W'(STRENGTHS - 1)
                             : STRENGTH_INDEX_W'(center_wsum_q[Center][l] >> StrengthShift);
      end
      last_q <= column_slot_q.last;
    end
  end

  assign taps_valid_o     = taps_valid_q;
  assign taps_o           = taps_q;
  assign included_o       = included_q;
  assign center_o         = center_q;
  assign strength_index_o = strength_index_q;
  assign last_o           = last_q;
  assign busy_o           = read_valid_q || data_valid_q || column_valid_q || taps_valid_q;

endmodule
