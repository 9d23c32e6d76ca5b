module tcn_dn_window
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // tile body, rows 6 to 37 and pairs 5 to 20
    input logic                           body_write_i,
    input logic                           body_buffer_i,
    input logic         [TILE_LINE_W-1:0] body_row_i,
    input logic         [TILE_PAIR_W-1:0] body_pair_i,
    input tcn_dn_pair_t                   body_data_i,

    // rows above the tile, replayed from the row carry
    input logic                            top_write_i,
    input logic                            top_buffer_i,
    input logic         [CARRY_SLOT_W-1:0] top_row_i,
    input logic         [ TILE_PAIR_W-1:0] top_pair_i,
    input tcn_dn_pair_t                    top_data_i,

    // columns left of the tile, below and above its first row
    input logic                            left_write_i,
    input logic         [             1:0] left_buffer_i,
    input logic         [ TILE_LINE_W-1:0] left_row_i,
    input logic         [             2:0] left_pair_i,
    input tcn_dn_pair_t                    left_data_i,
    input logic                            corner_write_i,
    input logic         [             1:0] corner_buffer_i,
    input logic         [CARRY_SLOT_W-1:0] corner_row_i,
    input logic         [             2:0] corner_pair_i,
    input tcn_dn_pair_t                    corner_data_i,

    // one output pair per read
    input  logic                                            read_i,
    input  tcn_dn_read_t                                    read_request_i,
    output logic                                            taps_valid_o,
    output logic         [LANES-1:0][ OUT_W-1:0]            centre_o,
    output logic         [LANES-1:0][WSUM_W-1:0]            wsum_o,
    output logic         [LANES-1:0][       7:0][OUT_W-1:0] neighbour_o,
    output logic                                            odd_row_o,
    output logic                                            last_o
);

  localparam int unsigned BodyRowW = TILE_LINE_W;
  localparam int unsigned TopRowW = 4;
  localparam int unsigned BodyPairW = 4;
  localparam int unsigned LeftPairW = 3;

  // tap positions and their regions
  logic [TAPS-1:0][ LOCAL_ROW_W-1:0] tap_row;
  logic [TAPS-1:0][LOCAL_PAIR_W-1:0] tap_pair;
  logic [TAPS-1:0]                   tap_top;
  logic [TAPS-1:0]                   tap_left;
  logic [TAPS-1:0][    BodyRowW-1:0] body_row;
  logic [TAPS-1:0][     TopRowW-1:0] top_row;
  logic [TAPS-1:0][   BodyPairW-1:0] body_pair;
  logic [TAPS-1:0][   LeftPairW-1:0] left_pair;

  for (genvar a = 0; a < TAPS; a++) begin : g_taps
    assign tap_row[a]   = read_request_i.row + LOCAL_ROW_W'(2 * a) - LOCAL_ROW_W'(2);
    assign tap_pair[a]  = read_request_i.pair + LOCAL_PAIR_W'(a) - LOCAL_PAIR_W'(1);
    assign tap_top[a]   = (tap_row[a] < LOCAL_ROW_W'(TOP_ROWS));
    assign tap_left[a]  = (tap_pair[a] < LOCAL_PAIR_W'(LEFT_PAIRS));
    assign body_row[a]  = BodyRowW'(tap_row[a] - LOCAL_ROW_W'(TOP_ROWS));
    assign top_row[a]   = TopRowW'(tap_row[a]);
    assign body_pair[a] = BodyPairW'(tap_pair[a] - LOCAL_PAIR_W'(LEFT_PAIRS));
    assign left_pair[a] = LeftPairW'(tap_pair[a]);
  end

  // region stores
  tcn_dn_pair_t [TAPS-1:0][TAPS-1:0] body_data;
  tcn_dn_pair_t [TAPS-1:0][TAPS-1:0] top_data;
  tcn_dn_pair_t [TAPS-1:0][TAPS-1:0] left_data;
  tcn_dn_pair_t [TAPS-1:0][TAPS-1:0] corner_data;

  tcn_dn_store #(
      .ROW_HIGH_W (2),
      .PAIR_HIGH_W(2),
      .BUFFERS    (2)
  ) u_body (
      .clk_i         (clk_i),
      .write_i       (body_write_i),
      .write_buffer_i(body_buffer_i),
      .write_row_i   (body_row_i),
      .write_pair_i  (body_pair_i),
      .write_data_i  (body_data_i),
      .read_i        (read_i),
      .read_buffer_i (read_request_i.buffer),
      .read_row_i    (body_row),
      .read_pair_i   (body_pair),
      .read_data_o   (body_data)
  );

  tcn_dn_store #(
      .ROW_HIGH_W (1),
      .PAIR_HIGH_W(2),
      .BUFFERS    (2)
  ) u_top (
      .clk_i         (clk_i),
      .write_i       (top_write_i),
      .write_buffer_i(top_buffer_i),
      .write_row_i   (TopRowW'(top_row_i)),
      .write_pair_i  (top_pair_i),
      .write_data_i  (top_data_i),
      .read_i        (read_i),
      .read_buffer_i (read_request_i.buffer),
      .read_row_i    (top_row),
      .read_pair_i   (body_pair),
      .read_data_o   (top_data)
  );

  tcn_dn_store #(
      .ROW_HIGH_W (2),
      .PAIR_HIGH_W(1),
      .BUFFERS    (3)
  ) u_left (
      .clk_i         (clk_i),
      .write_i       (left_write_i),
      .write_buffer_i(left_buffer_i),
      .write_row_i   (left_row_i),
      .write_pair_i  (left_pair_i),
      .write_data_i  (left_data_i),
      .read_i        (read_i),
      .read_buffer_i (read_request_i.carry_buffer),
      .read_row_i    (body_row),
      .read_pair_i   (left_pair),
      .read_data_o   (left_data)
  );

  tcn_dn_store #(
      .ROW_HIGH_W (1),
      .PAIR_HIGH_W(1),
      .BUFFERS    (3)
  ) u_corner (
      .clk_i         (clk_i),
      .write_i       (corner_write_i),
      .write_buffer_i(corner_buffer_i),
      .write_row_i   (TopRowW'(corner_row_i)),
      .write_pair_i  (corner_pair_i),
      .write_data_i  (corner_data_i),
      .read_i        (read_i),
      .read_buffer_i (read_request_i.carry_buffer),
      .read_row_i    (top_row),
      .read_pair_i   (left_pair),
      .read_data_o   (corner_data)
  );

  // read stage
  logic                    read_q;
  logic         [TAPS-1:0] top_q;
  logic         [TAPS-1:0] left_q;
  tcn_dn_side_t            read_side_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      top_q       <= tap_top;
      left_q      <= tap_left;
      read_side_q <= read_request_i.side;
    end
  end

  // selected words, registered before any arithmetic
  logic                              window_q;
  tcn_dn_pair_t [TAPS-1:0][TAPS-1:0] window_data_q;
  tcn_dn_side_t                      window_side_q;

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      for (int a = 0; a < TAPS; a++) begin
        for (int b = 0; b < TAPS; b++) begin
          unique case ({
            top_q[a], left_q[b]
          })
            2'b00:   window_data_q[a][b] <= body_data[a][b];
            2'b01:   window_data_q[a][b] <= left_data[a][b];
            2'b10:   window_data_q[a][b] <= top_data[a][b];
            default: window_data_q[a][b] <= corner_data[a][b];
          endcase
        end
      end
      window_side_q <= read_side_q;
    end
  end

  // edge mirrors: a tap past the edge is the centre or the opposite tap
  logic                                    taps_q;
  logic [ TAPS-1:0][2*TAPS-1:0][OUT_W-1:0] value;
  logic [ TAPS-1:0][       1:0]            row_source;
  logic [LANES-1:0][  TAPS-1:0][      2:0] column_source;

  for (genvar a = 0; a < TAPS; a++) begin : g_window_rows
    for (genvar b = 0; b < TAPS; b++) begin : g_window_pairs
      for (genvar l = 0; l < LANES; l++) begin : g_window_lanes
        assign value[a][2*b+l] = window_data_q[a][b][l].value;
      end
    end
  end

  always_comb begin
    row_source[0] = window_side_q.top_first ? 2'd2 : window_side_q.top_second ? 2'd1 : 2'd0;
    row_source[1] = 2'd1;
    row_source[2] = window_side_q.bottom_last ? 2'd0 : window_side_q.bottom_second ? 2'd1 : 2'd2;
    column_source[0][0] = window_side_q.left_edge ? 3'd4 : 3'd0;
    column_source[0][1] = 3'd2;
    column_source[0][2] = window_side_q.right_edge ? 3'd2 : 3'd4;
    column_source[1][0] = window_side_q.left_edge ? 3'd3 : 3'd1;
    column_source[1][1] = 3'd3;
    column_source[1][2] = window_side_q.right_edge ? 3'd1 : 3'd5;
  end

  always_ff @(posedge clk_i) begin
    if (window_q) begin
      for (int l = 0; l < LANES; l++) begin
        automatic int n = 0;
        for (int a = 0; a < TAPS; a++) begin
          for (int b = 0; b < TAPS; b++) begin
            if (a == 1 && b == 1) begin
              centre_o[l] <= value[1][column_source[l][1]];
            end else begin
              neighbour_o[l][n] <= value[row_source[a]][column_source[l][b]];
              n++;
            end
          end
        end
        wsum_o[l] <= window_data_q[1][1][l].wsum;
      end
      odd_row_o <= window_side_q.odd_row;
      last_o    <= window_side_q.last;
    end
  end

  // valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      window_q <= 1'b0;
      taps_q   <= 1'b0;
    end else if (flush_i) begin
      read_q   <= 1'b0;
      window_q <= 1'b0;
      taps_q   <= 1'b0;
    end else begin
      read_q   <= read_i;
      window_q <= read_q;
      taps_q   <= window_q;
    end
  end

  assign taps_valid_o = taps_q;

endmodule
