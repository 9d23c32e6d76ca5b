module tcn_ltm_apply_taps
  import tcn_ltm_pkg::*;
  import tcn_ltm_apply_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                     start_i,
    input logic                     active_i,
    input logic [ QUAD_COUNT_W-1:0] quad_width_i,
    input logic [PLANE_COUNT_W-1:0] plane_width_i,

    input  logic          quad_valid_i,
    output logic          quad_ready_o,
    // the position is counted here, so only the row parity is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_ltm_quad_t quad_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic               col_valid_i,
    output logic               col_ready_o,
    input  tcn_ltm_apply_col_t col_i,

    // room for one more quad past the upsample
    input logic credit_i,

    output logic                            up_valid_o,
    output logic        [ G_W-1:0]          up_fine_g_o,
    output logic        [TAPS-1:0]          up_tap_valid_o,
    output logic        [TAPS-1:0][G_W-1:0] up_tap_g_o,
    output logic signed [TAPS-1:0][E_W-1:0] up_tap_e_o,

    output logic                side_valid_o,
    output tcn_ltm_apply_side_t side_o
);

  localparam int unsigned ShiftW = PLANE_COUNT_W + 1;

  // window columns of each tap column, for an even and an odd quad column
  localparam int unsigned EvenColumn[TAP_COLS] = '{0, 2, 4};
  localparam int unsigned OddColumn[TAP_COLS] = '{1, 4, 4};

  tcn_ltm_apply_col_t [WINDOW_COLS-1:0] window_q;
  logic               [     ShiftW-1:0] shifts_q;
  logic               [       QX_W-1:0] x_q;
  logic               [     ShiftW-1:0] shifts_needed;
  logic                                 shift_needed;
  logic                                 shift_from_fifo;
  logic                                 shift;
  logic                                 issue;
  logic                                 row_end;

  // the window holds coarse columns a - 2 to a + 2 of the next quad after a + 3 shifts in its
  // row. The first shift fills it with column 0 and shifts past the last column repeat the edge,
  // which clamps the taps to the plane.
  assign shifts_needed   = ShiftW'(x_q >> 1) + ShiftW'(3);
  assign shift_needed    = (shifts_q != shifts_needed);
  assign shift_from_fifo = (shifts_q < ShiftW'(plane_width_i));
  assign col_ready_o     = active_i && shift_needed && shift_from_fifo;
  assign shift           = active_i && shift_needed && (col_valid_i || !shift_from_fifo);

  assign quad_ready_o    = active_i && !shift_needed && credit_i;
  assign issue           = quad_valid_i && quad_ready_o;
  assign row_end         = (QUAD_COUNT_W'(x_q) == quad_width_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifts_q <= '0;
      x_q      <= '0;
    end else if (flush_i || start_i) begin
      shifts_q <= '0;
      x_q      <= '0;
    end else if (issue) begin
      x_q <= row_end ? '0 : x_q + 1'b1;
      if (row_end) begin
        shifts_q <= '0;
      end
    end else if (shift) begin
      shifts_q <= shifts_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      if (shifts_q == '0) begin
        window_q <= {WINDOW_COLS{col_i}};
      end else if (shift_from_fifo) begin
        window_q <= {col_i, window_q[WINDOW_COLS-1:1]};
      end else begin
        window_q <= {window_q[WINDOW_COLS-1], window_q[WINDOW_COLS-1:1]};
      end
    end
  end

  // taps, row major; an odd quad row uses two tap rows and an odd quad column two tap columns
  logic [TAPS-1:0]          tap_valid;
  logic [TAPS-1:0][G_W-1:0] tap_g;
  logic [TAPS-1:0][E_W-1:0] tap_e;

  always_comb begin
    for (int r = 0; r < TAP_ROWS; r++) begin
      for (int c = 0; c < TAP_COLS; c++) begin
        tcn_ltm_apply_sample_t sample;
        sample = window_q[x_q[0]?OddColumn[c] : EvenColumn[c]][r];
        tap_valid[TAP_COLS*r+c] = !((r == TAP_ROWS - 1) && quad_i.y[0])
                               && !((c == TAP_COLS - 1) && x_q[0]);
        tap_g[TAP_COLS*r+c] = sample.g1;
        tap_e[TAP_COLS*r+c] = E_W'(sample.e1);
      end
    end
  end

  logic up_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_valid_q <= 1'b0;
    end else if (flush_i) begin
      up_valid_q <= 1'b0;
    end else begin
      up_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      up_fine_g_o    <= quad_i.g0;
      up_tap_valid_o <= tap_valid;
      up_tap_g_o     <= tap_g;
      up_tap_e_o     <= tap_e;
    end
  end

  assign up_valid_o        = up_valid_q;

  // the rest of the quad waits in the result FIFO, pushed at issue so the credit counts it
  assign side_valid_o      = issue;
  assign side_o.px         = quad_i.px;
  assign side_o.x          = x_q;
  assign side_o.chunk_last = quad_i.chunk_last;
  assign side_o.x_last     = quad_i.x_last;
  assign side_o.y_last     = quad_i.y_last;

endmodule
