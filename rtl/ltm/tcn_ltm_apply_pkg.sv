package tcn_ltm_apply_pkg;

  import tcn_ltm_pkg::QX_W;
  import tcn_ltm_pkg::QY_W;
  import tcn_ltm_pkg::QUAD_MAX_WIDTH;
  import tcn_ltm_pkg::QUAD_MAX_HEIGHT;
  import tcn_ltm_pkg::RAW_W;
  import tcn_ltm_pkg::OUT_MAX_W;
  import tcn_ltm_pkg::G_W;
  import tcn_ltm_pkg::E1_W;
  import tcn_ltm_pkg::TAP_REACH;

  // level-1 geometry of the gain plane
  localparam int unsigned PLANE_MAX_WIDTH = (QUAD_MAX_WIDTH + 1) / 2;
  localparam int unsigned PLANE_MAX_HEIGHT = (QUAD_MAX_HEIGHT + 1) / 2;
  localparam int unsigned PLANE_COL_W = $clog2(PLANE_MAX_WIDTH);
  localparam int unsigned PLANE_COUNT_W = PLANE_COL_W + 1;
  localparam int unsigned PLANE_ROW_W = $clog2(PLANE_MAX_HEIGHT + 1);
  localparam int unsigned QUAD_COUNT_W = QX_W + 1;
  localparam int unsigned QUAD_ROWS_W = QY_W;

  // the ring holds coarse rows a - 2 to a + 2 and one more being filled
  localparam int unsigned RING_ROWS = 2 * TAP_REACH + 2;
  localparam int unsigned RING_SLOT_W = $clog2(RING_ROWS);

  // taps: three coarse rows and three coarse columns from a window of five columns
  localparam int unsigned TAP_ROWS = 3;
  localparam int unsigned TAP_COLS = 3;
  localparam int unsigned WINDOW_COLS = 2 * TAP_REACH + 1;
  localparam int unsigned PLANE_WORD_W = E1_W + G_W;

  // output chunk: up to 64 quads, so 16 beats of one row
  localparam int unsigned CHUNK_MAX_QUADS = 64;
  localparam int unsigned CHUNK_QUAD_W = $clog2(CHUNK_MAX_QUADS);
  localparam int unsigned QUADS_PER_BEAT = 4;

  // one gain-plane word, in its memory layout
  typedef struct packed {
    logic signed [E1_W-1:0] e1;
    logic [G_W-1:0] g1;
  } tcn_ltm_apply_sample_t;

  // one coarse column: the samples of the quad row's three tap rows
  typedef tcn_ltm_apply_sample_t [TAP_ROWS-1:0] tcn_ltm_apply_col_t;

  // what a quad carries past the upsample
  typedef struct packed {
    logic [3:0][RAW_W-1:0] px;
    logic [QX_W-1:0] x;
    logic chunk_last;
    logic x_last;
    logic y_last;
  } tcn_ltm_apply_side_t;

  // two output pixels of one raw row of a quad
  typedef struct packed {
    logic bottom;
    logic [1:0][OUT_MAX_W-1:0] px;
    logic [QX_W-1:0] x;
    logic chunk_last;
    logic x_last;
    logic y_last;
  } tcn_ltm_apply_pair_t;

endpackage
