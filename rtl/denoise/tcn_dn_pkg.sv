package tcn_dn_pkg;

  import tcn_pkg::*;

  // row 0 of a rectangle's local frame is frame row 32k-8, and its pair 0 holds frame columns
  // 32j-12 and 32j-11
  localparam int unsigned LANES = 2;
  localparam int unsigned TAPS = 5;
  localparam int unsigned NEIGHBORS = TAPS * TAPS - 1;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned PAIR_W = 5;
  localparam int unsigned TOP_ROWS = 8;
  localparam int unsigned LEFT_PAIRS = 6;
  localparam int unsigned TILE_PAIRS = TILE / 2;
  localparam int unsigned REACH_ROWS = 4;
  localparam int unsigned REACH_PAIRS = 2;
  localparam int unsigned SHIFT_ROWS = 4;
  localparam int unsigned SHIFT_PAIRS = 4;
  localparam int unsigned STRENGTHS = 16;
  localparam int unsigned STRENGTH_INDEX_W = $clog2(STRENGTHS);

  // stores
  localparam int unsigned LINES = 8;
  localparam int unsigned LINE_DEPTH = 32;
  localparam int unsigned LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int unsigned THRESHOLD_LINES = 4;
  localparam int unsigned ROW_CARRY_DEPTH = MAX_WIDTH / 2;
  localparam int unsigned ROW_CARRY_ADDR_W = $clog2(ROW_CARRY_DEPTH);
  localparam int unsigned COLUMN_CARRY_COUNT_W = 8;
  localparam int unsigned COLUMN_CARRY_DEPTH = 2 << COLUMN_CARRY_COUNT_W;
  localparam int unsigned COLUMN_CARRY_ADDR_W = COLUMN_CARRY_COUNT_W + 1;

  // t is signed so that H = 0 gives -1, which includes no neighbor
  localparam int unsigned THRESHOLD_W = 15;
  localparam int unsigned BOUND_W = OUT_W + 2;

  typedef struct packed {
    logic [OUT_W-1:0]  value;
    logic [WSUM_W-1:0] wsum;
  } tcn_dn_px_t;

  typedef tcn_dn_px_t [LANES-1:0] tcn_dn_pair_t;
  typedef logic [LANES-1:0][OUT_W-1:0] tcn_dn_values_t;
  typedef logic [LANES-1:0][THRESHOLD_W-1:0] tcn_dn_thresholds_t;

  typedef enum logic [1:0] {
    SOURCE_NONE         = 2'd0,
    SOURCE_MERGE        = 2'd1,
    SOURCE_ROW_CARRY    = 2'd2,
    SOURCE_COLUMN_CARRY = 2'd3
  } tcn_dn_source_e;

  // distance of the center from a frame edge, where the taps reach past it
  typedef struct packed {
    logic       mirror;
    logic [1:0] distance;
  } tcn_dn_edge_t;

  typedef struct packed {
    tcn_dn_edge_t top;
    tcn_dn_edge_t bottom;
    tcn_dn_edge_t left;
    tcn_dn_edge_t right;
  } tcn_dn_edges_t;

  // in each slot the input pair (row, pair) enters the window, and the center two pairs left
  // and four rows up is complete
  typedef struct packed {
    logic [ROW_W-1:0]               row;
    logic [PAIR_W-1:0]              pair;
    tcn_dn_source_e                 source;
    logic                           line_write;
    logic                           column_write;
    logic [COLUMN_CARRY_ADDR_W-1:0] column_address;
    logic                           row_write;
    logic [ROW_CARRY_ADDR_W-1:0]    row_address;
    logic                           center_next;
    logic                           window;
    logic                           emit;
    logic                           last;
    tcn_dn_edges_t                  edges;
  } tcn_dn_slot_t;

  // slot ranges of one rectangle
  typedef struct packed {
    logic [ROW_W-1:0]            row_first;
    logic [ROW_W-1:0]            row_input_last;
    logic [ROW_W-1:0]            row_last;
    logic [PAIR_W-1:0]           pair_first;
    logic [PAIR_W-1:0]           pair_input_last;
    logic [PAIR_W-1:0]           pair_last;
    logic [ROW_W-1:0]            center_row_first;
    logic [ROW_W-1:0]            center_row_last;
    logic [PAIR_W-1:0]           center_pair_first;
    logic [PAIR_W-1:0]           center_pair_last;
    logic [ROW_W-1:0]            emit_row_first;
    logic [ROW_W-1:0]            emit_row_last;
    logic [PAIR_W-1:0]           emit_pair_first;
    logic [PAIR_W-1:0]           emit_pair_last;
    logic                        top_edge;
    logic                        bottom_edge;
    logic                        left_edge;
    logic                        right_edge;
    logic [ROW_CARRY_ADDR_W-1:0] column_base;
    logic                        column_half;
    tcn_rect_t                   rect;
  } tcn_dn_geom_t;

  // output beat without the weight sums, which the writer does not read
  typedef struct packed {
    tcn_dn_values_t px;
    logic           last;
  } tcn_dn_beat_t;

endpackage
