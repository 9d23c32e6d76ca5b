module tcn_dn_rect
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [ WIDTH_W-1:0] frame_width_i,
    input logic [HEIGHT_W-1:0] frame_height_i,

    // merge tile header, taken when its fill starts
    input logic      capture_i,
    input logic      capture_buffer_i,
    input tcn_rect_t tile_i,

    // scan of a filled buffer
    input  logic               start_i,
    input  logic               buffer_i,
    input  logic         [1:0] carry_buffer_i,
    output tcn_rect_t          rect_o,
    input  logic               issue_i,
    output logic               active_o,
    output logic               done_o,
    output tcn_dn_read_t       read_o
);

  // rectangle of a merge tile
  tcn_dn_geom_t                  geometry;
  tcn_dn_geom_t [           1:0] geometry_q;
  logic                          first_row;
  logic                          first_column;
  logic                          last_row;
  logic                          last_column;
  logic         [TILE_DIM_W-1:0] half_width;

  assign first_row    = (tile_i.y == '0);
  assign first_column = (tile_i.x == '0);
  assign last_row     = (HEIGHT_W'(tile_i.y + HEIGHT_W'(tile_i.height)) == frame_height_i);
  assign last_column  = (WIDTH_W'(tile_i.x + WIDTH_W'(tile_i.width)) == frame_width_i);
  assign half_width   = tile_i.width >> 1;

  always_comb begin
    geometry.row_first = first_row ? LOCAL_ROW_W'(TOP_ROWS) : LOCAL_ROW_W'(2);
    geometry.row_last    = last_row ? LOCAL_ROW_W'(TOP_ROWS - 1 + tile_i.height)
                                    : LOCAL_ROW_W'(TOP_ROWS + TILE - 5);
    geometry.pair_first = first_column ? LOCAL_PAIR_W'(LEFT_PAIRS) : LOCAL_PAIR_W'(1);
    geometry.pair_last   = last_column ? LOCAL_PAIR_W'(LEFT_PAIRS - 1 + half_width)
                                       : LOCAL_PAIR_W'(TILE_PAIRS);
    geometry.y_base = COORD_W'(tile_i.y) - COORD_W'(TOP_ROWS);
    geometry.x_base = COORD_W'(tile_i.x) - COORD_W'(2 * LEFT_PAIRS);
    geometry.rect.x = first_column ? '0 : tile_i.x - WIDTH_W'(8);
    geometry.rect.y = first_row ? '0 : tile_i.y - HEIGHT_W'(4);
    geometry.rect.width = RECT_DIM_W'({geometry.pair_last - geometry.pair_first + 1'b1, 1'b0});
    geometry.rect.height = RECT_DIM_W'(geometry.row_last - geometry.row_first + 1'b1);
    geometry.rect.last = tile_i.last;
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      geometry_q[capture_buffer_i] <= geometry;
    end
  end

  assign rect_o = geometry_q[buffer_i].rect;

  // raster scan of the rectangle, one pair per issue
  logic                           active_q;
  logic                           buffer_q;
  logic        [             1:0] carry_buffer_q;
  logic        [ LOCAL_ROW_W-1:0] row_q;
  logic        [LOCAL_PAIR_W-1:0] pair_q;
  logic        [ LOCAL_ROW_W-1:0] row_last_q;
  logic        [LOCAL_PAIR_W-1:0] pair_first_q;
  logic        [LOCAL_PAIR_W-1:0] pair_last_q;
  logic signed [     COORD_W-1:0] y_base_q;
  logic signed [     COORD_W-1:0] x_base_q;
  logic                           row_end;
  logic                           scan_end;
  logic                           issue;

  assign issue    = active_q && issue_i;
  assign row_end  = (pair_q == pair_last_q);
  assign scan_end = row_end && (row_q == row_last_q);
  assign active_o = active_q;
  assign done_o   = issue && scan_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (issue && scan_end) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      row_last_q     <= geometry_q[buffer_i].row_last;
      pair_first_q   <= geometry_q[buffer_i].pair_first;
      pair_last_q    <= geometry_q[buffer_i].pair_last;
      y_base_q       <= geometry_q[buffer_i].y_base;
      x_base_q       <= geometry_q[buffer_i].x_base;
      buffer_q       <= buffer_i;
      carry_buffer_q <= carry_buffer_i;
      row_q          <= geometry_q[buffer_i].row_first;
      pair_q         <= geometry_q[buffer_i].pair_first;
    end else if (issue) begin
      if (row_end) begin
        pair_q <= pair_first_q;
        row_q  <= row_q + 1'b1;
      end else begin
        pair_q <= pair_q + 1'b1;
      end
    end
  end

  // frame position of the pair for the edge mirrors
  logic signed [COORD_W-1:0] frame_row;
  logic signed [COORD_W-1:0] frame_column;
  logic signed [COORD_W-1:0] height;
  logic signed [COORD_W-1:0] width;

  assign frame_row    = y_base_q + COORD_W'(row_q);
  assign frame_column = x_base_q + COORD_W'({pair_q, 1'b0});
  assign height       = COORD_W'(frame_height_i);
  assign width        = COORD_W'(frame_width_i);

  always_comb begin
    read_o                    = '0;
    read_o.row                = row_q;
    read_o.pair               = pair_q;
    read_o.buffer             = buffer_q;
    read_o.carry_buffer       = carry_buffer_q;
    read_o.side.top_first     = (frame_row == 0);
    read_o.side.top_second    = (frame_row == 1);
    read_o.side.bottom_last   = (frame_row == height - 1);
    read_o.side.bottom_second = (frame_row == height - 2);
    read_o.side.left_edge     = (frame_column == 0);
    read_o.side.right_edge    = (frame_column == width - 2);
    read_o.side.odd_row       = frame_row[0];
    read_o.side.last          = scan_end;
  end

endmodule
