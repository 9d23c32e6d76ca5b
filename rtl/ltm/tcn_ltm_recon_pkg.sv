package tcn_ltm_recon_pkg;

  import tcn_ltm_pkg::G_W;
  import tcn_ltm_pkg::E_W;
  import tcn_ltm_pkg::TAPS;
  import tcn_ltm_pkg::TAP_REACH;
  import tcn_ltm_pkg::QUAD_MAX_WIDTH;
  import tcn_ltm_pkg::QUAD_MAX_HEIGHT;

  // the widest fine level is level 1, whose coarse level is level 2
  localparam int unsigned FINE_MAX_WIDTH = QUAD_MAX_WIDTH / 2;
  localparam int unsigned FINE_MAX_HEIGHT = QUAD_MAX_HEIGHT / 2;
  localparam int unsigned COARSE_MAX_WIDTH = FINE_MAX_WIDTH / 2;
  localparam int unsigned FINE_COUNT_W = $clog2(FINE_MAX_WIDTH + 1);
  localparam int unsigned COARSE_COUNT_W = $clog2(COARSE_MAX_WIDTH + 1);
  localparam int unsigned COARSE_COL_W = $clog2(COARSE_MAX_WIDTH);
  localparam int unsigned ROW_COUNT_W = $clog2(FINE_MAX_HEIGHT + 1);

  // the ring holds coarse rows a - 2 to a + 2 and the row being filled
  localparam int unsigned RING_SLOTS = 2 * TAP_REACH + 2;
  localparam int unsigned RING_SLOT_W = $clog2(RING_SLOTS);

  // an entry carries one coarse column of the three tap rows and the second plain row
  localparam int unsigned TAP_ROWS = 3;
  localparam int unsigned WINDOW_COLS = 2 * TAP_REACH + 1;
  localparam int unsigned ENTRY_ROWS = TAP_ROWS + 1;

  // detail correction (M - D) << 3 and the sum before saturation
  localparam int unsigned CORR_W = 31;

  typedef struct packed {
    logic [G_W-1:0] g;
    logic [E_W-1:0] e;
  } tcn_ltm_recon_coarse_t;

  typedef struct packed {
    tcn_ltm_recon_coarse_t [TAP_ROWS-1:0] tap;
    logic [G_W-1:0] plain_g;
  } tcn_ltm_recon_entry_t;

  typedef struct packed {
    logic row_last;
    logic frame_last;
    logic [G_W-1:0] fine_g;
  } tcn_ltm_recon_side_t;

  typedef struct packed {
    tcn_ltm_recon_side_t side;
    logic [TAPS-1:0] tap_valid;
    logic [TAPS-1:0][G_W-1:0] tap_g;
    logic [TAPS-1:0][E_W-1:0] tap_e;
    logic [3:0][G_W-1:0] plain_g;
  } tcn_ltm_recon_sample_t;

  typedef struct packed {
    tcn_ltm_recon_side_t side;
    logic signed [CORR_W-1:0] corr;
  } tcn_ltm_recon_corr_t;

endpackage
