module tcn_ltm_recon_feed
  import tcn_pkg::AXI_DATA_W;
  import tcn_ltm_pkg::*;
  import tcn_ltm_recon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic start_i,
    input logic run_i,

    input logic [  FINE_COUNT_W-1:0] fine_width_i,
    input logic [   ROW_COUNT_W-1:0] fine_height_i,
    input logic [COARSE_COUNT_W-1:0] coarse_width_i,
    input logic [   ROW_COUNT_W-1:0] coarse_height_i,

    // ring rows
    input  logic [ROW_COUNT_W-1:0] rows_written_i,
    output logic [ROW_COUNT_W-1:0] feed_rows_o,

    output logic                                                     read_o,
    output logic                 [COARSE_COL_W-1:0]                  read_col_o,
    output logic                 [  ENTRY_ROWS-1:0][RING_SLOT_W-1:0] read_slot_o,
    input  logic                                                     entry_valid_i,
    input  tcn_ltm_recon_entry_t                                     entry_i,

    // the row ends follow from the width, so only the beat data is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             fine_valid_i,
    output logic             fine_ready_o,
    input  tcn_ltm_rd_beat_t fine_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                  credit_i,
    output logic                  out_valid_o,
    output tcn_ltm_recon_sample_t out_sample_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned DepthW = $clog2(Depth + 1);
  localparam int unsigned GPerBeat = AXI_DATA_W / G_W;
  localparam int unsigned GLaneW = $clog2(GPerBeat);
  localparam int unsigned PrimeEntries = 3;
  localparam int unsigned PrimeW = $clog2(PrimeEntries + 1);
  localparam int unsigned DeltaW = RING_SLOT_W + 1;
  localparam int unsigned Reach = TAP_REACH;

  function automatic logic [RING_SLOT_W-1:0] slot_at(logic [RING_SLOT_W-1:0] slot,
                                                     logic signed [DeltaW-1:0] delta);
    logic signed [DeltaW:0] sum;
    sum = $signed({2'b00, slot}) + delta;
    if (sum < 0) begin
      sum = sum + (DeltaW + 1)'(RING_SLOTS);
    end else if (sum >= (DeltaW + 1)'(RING_SLOTS)) begin
      sum = sum - (DeltaW + 1)'(RING_SLOTS);
    end
    return RING_SLOT_W'(sum);
  endfunction

  // ring reads; the rows and slots of each fine row are set up in a cycle of their own
  logic [ROW_COUNT_W-1:0] read_row_q;
  logic [COARSE_COUNT_W-1:0] read_step_q;
  logic [RING_SLOT_W-1:0] read_slot_a_q;
  logic setup_q;
  logic [ROW_COUNT_W-1:0] need_q;
  logic [ENTRY_ROWS-1:0][RING_SLOT_W-1:0] slot_q;
  logic [COARSE_COL_W-1:0] last_col_q;
  logic [COARSE_COUNT_W-1:0] end_step_q;
  logic [ROW_COUNT_W-1:0] coarse_row;
  logic [ROW_COUNT_W-1:0] rows_below;
  logic signed [DeltaW-1:0] delta_top;
  logic signed [DeltaW-1:0] delta_bottom;
  logic signed [DeltaW-1:0] delta_plain;
  logic read_row_end;
  logic [DepthW-1:0] column_count;
  logic space;

  assign coarse_row = read_row_q >> 1;
  assign rows_below = coarse_height_i - 1'b1 - coarse_row;

  always_comb begin
    if (read_row_q[0]) begin
      delta_top   = (coarse_row >= ROW_COUNT_W'(Reach - 1)) ? -DeltaW'(Reach - 1) : '0;
      delta_plain = (rows_below != '0) ? DeltaW'(1) : '0;
    end else begin
      delta_top = (coarse_row >= ROW_COUNT_W'(Reach)) ? -DeltaW'(Reach) :
          -$signed(DeltaW'(coarse_row));
      delta_plain = '0;
    end
    delta_bottom = (rows_below >= ROW_COUNT_W'(Reach)) ? DeltaW'(Reach) : DeltaW'(rows_below);
  end

  always_ff @(posedge clk_i) begin
    if (setup_q) begin
      need_q    <= coarse_row + ROW_COUNT_W'(delta_bottom);
      slot_q[0] <= slot_at(read_slot_a_q, delta_top);
      slot_q[1] <= read_slot_a_q;
      slot_q[2] <= slot_at(read_slot_a_q, delta_bottom);
      slot_q[3] <= slot_at(read_slot_a_q, delta_plain);
    end
    if (start_i) begin
      last_col_q <= COARSE_COL_W'(coarse_width_i - 1'b1);
      end_step_q <= coarse_width_i + 1'b1;
    end
  end

  assign space = (column_count + DepthW'(entry_valid_i)) < DepthW'(Depth);
  assign read_o = run_i && !setup_q && (read_row_q != fine_height_i) && (rows_written_i > need_q) &&
      space;
  assign read_row_end = (read_step_q == end_step_q);
  assign read_col_o = (read_step_q > COARSE_COUNT_W'(last_col_q)) ? last_col_q :
      COARSE_COL_W'(read_step_q);
  assign read_slot_o = slot_q;
  assign feed_rows_o = read_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q    <= '0;
      read_step_q   <= '0;
      read_slot_a_q <= '0;
      setup_q       <= 1'b0;
    end else if (flush_i || start_i) begin
      read_row_q    <= '0;
      read_step_q   <= '0;
      read_slot_a_q <= '0;
      setup_q       <= 1'b1;
    end else if (setup_q) begin
      setup_q <= 1'b0;
    end else if (read_o) begin
      if (read_row_end) begin
        read_row_q  <= read_row_q + 1'b1;
        read_step_q <= '0;
        setup_q     <= 1'b1;
        if (read_row_q[0]) begin
          read_slot_a_q <= slot_at(read_slot_a_q, DeltaW'(1));
        end
      end else begin
        read_step_q <= read_step_q + 1'b1;
      end
    end
  end

  // columns in order: 0 to the last, then the last twice more
  logic column_valid;
  logic column_pop;
  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic column_space;
  /* verilator lint_on UNUSEDSIGNAL */
  tcn_ltm_recon_entry_t column;

  tcn_fifo #(
      .T    (tcn_ltm_recon_entry_t),
      .DEPTH(Depth)
  ) u_columns (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || start_i),
      .in_valid_i (entry_valid_i),
      .in_ready_o (column_space),
      .in_data_i  (entry_i),
      .out_valid_o(column_valid),
      .out_ready_i(column_pop),
      .out_data_o (column),
      .count_o    (column_count)
  );

  // window of coarse columns a - 2 to a + 2 around the fine sample
  tcn_ltm_recon_entry_t [WINDOW_COLS-1:0] window_q;
  logic [PrimeW-1:0] prime_q;
  logic [FINE_COUNT_W-1:0] x_q;
  logic [ROW_COUNT_W-1:0] y_q;
  logic [FINE_COUNT_W-1:0] last_x_q;
  logic [ROW_COUNT_W-1:0] last_y_q;
  logic priming;
  logic x_last;
  logic y_last;
  logic shift;
  logic emit;

  assign priming = run_i && (y_q != fine_height_i) && (prime_q != PrimeW'(PrimeEntries));
  assign x_last = (x_q == last_x_q);
  assign y_last = (y_q == last_y_q);
  assign shift = x_q[0] && !x_last;
  assign emit = run_i && (y_q != fine_height_i) && (prime_q == PrimeW'(PrimeEntries)) &&
      fine_valid_i && credit_i && (!shift || column_valid);
  assign column_pop = (priming && column_valid) || (emit && shift);
  assign fine_ready_o = emit && (x_last || (x_q[GLaneW-1:0] == '1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_q <= '0;
      x_q     <= '0;
      y_q     <= '0;
    end else if (flush_i || start_i) begin
      prime_q <= '0;
      x_q     <= '0;
      y_q     <= '0;
    end else if (priming && column_valid) begin
      prime_q <= prime_q + 1'b1;
    end else if (emit) begin
      if (x_last) begin
        prime_q <= '0;
        x_q     <= '0;
        y_q     <= y_q + 1'b1;
      end else begin
        x_q <= x_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      last_x_q <= fine_width_i - 1'b1;
      last_y_q <= fine_height_i - 1'b1;
    end
  end

  // the first column stands for a - 2 to a, so it fills three places
  always_ff @(posedge clk_i) begin
    if (column_pop) begin
      if (priming) begin
        case (prime_q)
          PrimeW'(0): begin
            window_q[0] <= column;
            window_q[1] <= column;
            window_q[2] <= column;
          end
          PrimeW'(1): window_q[3] <= column;
          default: window_q[4] <= column;
        endcase
      end else begin
        window_q <= {column, window_q[WINDOW_COLS-1:1]};
      end
    end
  end

  // taps: rows a - 2, a, a + 2 or a - 1, a + 2 and columns likewise
  tcn_ltm_recon_sample_t sample;

  always_comb begin
    tcn_ltm_recon_entry_t [TAP_ROWS-1:0] cols;
    tcn_ltm_recon_entry_t plain_col;
    logic [TAP_ROWS-1:0] row_used;
    logic [TAP_ROWS-1:0] col_used;

    cols[0]   = x_q[0] ? window_q[1] : window_q[0];
    cols[1]   = window_q[2];
    cols[2]   = window_q[4];
    plain_col = x_q[0] ? window_q[3] : window_q[2];
    row_used  = {1'b1, !y_q[0], 1'b1};
    col_used  = {1'b1, !x_q[0], 1'b1};

    for (int r = 0; r < TAP_ROWS; r++) begin
      for (int c = 0; c < TAP_ROWS; c++) begin
        sample.tap_valid[TAP_ROWS*r+c] = row_used[r] && col_used[c];
        sample.tap_g[TAP_ROWS*r+c] = cols[c].tap[r].g;
        sample.tap_e[TAP_ROWS*r+c] = cols[c].tap[r].e;
      end
    end

    sample.plain_g[0] = window_q[2].tap[1].g;
    sample.plain_g[1] = plain_col.tap[1].g;
    sample.plain_g[2] = window_q[2].plain_g;
    sample.plain_g[3] = plain_col.plain_g;
    sample.side.fine_g = fine_beat_i.data[x_q[GLaneW-1:0]*G_W+:G_W];
    sample.side.row_last = x_last;
    sample.side.frame_last = x_last && y_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else if (flush_i || start_i) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_sample_o <= sample;
    end
  end

endmodule
