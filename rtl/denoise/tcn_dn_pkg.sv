package tcn_dn_pkg;

  import tcn_pkg::*;

  // local frame of one rectangle: row 0 is frame row 32k-6, pair 0 holds frame columns 32j-10
  // and 32j-9
  localparam int unsigned LOCAL_ROW_W = 6;
  localparam int unsigned LOCAL_PAIR_W = 5;
  localparam int unsigned TOP_ROWS = 6;
  localparam int unsigned LEFT_PAIRS = 5;
  localparam int unsigned TILE_PAIRS = TILE / 2;
  localparam int unsigned TILE_PAIR_W = $clog2(TILE_PAIRS);
  localparam int unsigned TILE_LINE_W = $clog2(TILE);
  localparam int unsigned CARRY_SLOT_W = 3;
  localparam int unsigned FRAME_PAIR_W = WIDTH_W - 2;
  localparam int unsigned COORD_W = 15;
  localparam int unsigned TAPS = 3;
  localparam int unsigned LANES = 2;
  localparam int unsigned STRENGTHS = 16;

  typedef struct packed {
    logic [OUT_W-1:0]  value;
    logic [WSUM_W-1:0] wsum;
  } tcn_dn_px_t;

  typedef tcn_dn_px_t [LANES-1:0] tcn_dn_pair_t;

  typedef struct packed {
    logic [LOCAL_ROW_W-1:0]    row_first;
    logic [LOCAL_ROW_W-1:0]    row_last;
    logic [LOCAL_PAIR_W-1:0]   pair_first;
    logic [LOCAL_PAIR_W-1:0]   pair_last;
    logic signed [COORD_W-1:0] y_base;
    logic signed [COORD_W-1:0] x_base;
    tcn_rect_t                 rect;
  } tcn_dn_geom_t;

  // mirror selects and colour of one output pair
  typedef struct packed {
    logic top_first;
    logic top_second;
    logic bottom_last;
    logic bottom_second;
    logic left_edge;
    logic right_edge;
    logic odd_row;
    logic last;
  } tcn_dn_side_t;

  typedef struct packed {
    logic [LOCAL_ROW_W-1:0]  row;
    logic [LOCAL_PAIR_W-1:0] pair;
    logic                    buffer;
    logic [1:0]              carry_buffer;
    tcn_dn_side_t            side;
  } tcn_dn_read_t;

endpackage
