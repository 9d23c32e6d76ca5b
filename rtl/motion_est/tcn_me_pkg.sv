package tcn_me_pkg;

  import tcn_pkg::*;

  localparam int unsigned LANES = 16;
  localparam int unsigned HALF_LANES = LANES / 2;
  localparam int unsigned WIN_COLS = 20;
  localparam int unsigned ROW_W = 5;
  localparam int unsigned COL_W = 5;
  localparam int unsigned COORD_W = 16;
  localparam int unsigned SAD_W = 24;
  localparam int unsigned N_W = 9;
  localparam int unsigned LEFT_W = SAD_W + 2;
  localparam int unsigned CAND_W = 7;
  localparam int unsigned MAX_CANDS = 81;
  localparam logic signed [COORD_W-1:0] G1_LIMIT = 16'sd64;
  localparam int unsigned ROW_BEATS_MAX = 4;
  localparam int unsigned BEAT_PX = BEAT_BYTES / 2;
  localparam int unsigned GRID_W = TILE_ROW_W + 1;
  localparam int unsigned SEEDS = 3;

  typedef enum logic [1:0] {
    LEVEL_G3 = 2'd0,
    LEVEL_G2 = 2'd1,
    LEVEL_G1 = 2'd2
  } tcn_me_level_e;

  typedef logic [WIN_COLS-1:0][GRAY_W-1:0] tcn_me_row_t;

  // window load toward the reader
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [15:0] stride;
    logic signed [COORD_W-1:0] row_start;
    logic signed [COORD_W-1:0] col_start;
    logic [ROW_W-1:0] rows;
    logic [COL_W-1:0] cols;
    logic [WIDTH_W-1:0] level_width;
    logic [HEIGHT_W-1:0] level_height;
    logic to_ref;
    logic bank;
    logic [FRAME_W-1:0] frame;
    logic wide;
    tcn_me_level_e level;
    logic [1:0] slot;
    logic keep;
    logic reuse;
  } tcn_me_load_t;

  // one search segment, around one prediction
  typedef struct packed {
    logic first;
    logic last;
    logic bank;
    logic ref_bank;
    logic wide;
    logic limit;
    logic [2:0] radius;
    logic [4:0] rows_in;
    logic [4:0] cols_in;
    logic [N_W-1:0] pixels;
    logic signed [COORD_W-1:0] pred_x;
    logic signed [COORD_W-1:0] pred_y;
    logic left_in_window;
    logic signed [3:0] left_dx;
    logic signed [3:0] left_dy;
    logic [MARGIN_W-1:0] margin;
    logic [CEIL_W-1:0] ceiling;
  } tcn_me_search_t;

  // best candidate of the block, valid with the last segment
  typedef struct packed {
    logic best_valid;
    logic signed [COORD_W-1:0] best_x;
    logic signed [COORD_W-1:0] best_y;
    logic left_kept;
  } tcn_me_result_t;

  typedef logic [MAX_CANDS-1:0][7:0] tcn_me_ring_t;

  // offsets in ring order, rings of growing distance, each ring in raster order
  function automatic tcn_me_ring_t ring_table();
    tcn_me_ring_t table_out;
    int index;
    table_out = '0;
    index = 0;
    for (int d = 0; d <= 4; d++) begin
      for (int v = -d; v <= d; v++) begin
        for (int u = -d; u <= d; u++) begin
          if ((u == d) || (u == -d) || (v == d) || (v == -d)) begin
            table_out[index] = {4'(u), 4'(v)};
            index++;
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam tcn_me_ring_t RING = ring_table();

endpackage
