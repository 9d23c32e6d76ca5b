package tcn_merge_pkg;

  import tcn_pkg::*;

  localparam int unsigned LANES = 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned TILE_PAIRS = TILE / LANES;
  localparam int unsigned ACC_DEPTH = TILE * TILE_PAIRS;
  localparam int unsigned ACC_ADDR_W = $clog2(ACC_DEPTH);
  localparam int unsigned TILE_Y_W = $clog2(TILE);
  localparam int unsigned TILE_PAIR_W = $clog2(TILE_PAIRS);
  localparam int unsigned PASS_W = $clog2(MAX_ALTS);

  // window banks, one word is a fetched beat of four pairs
  localparam int unsigned ROW_BANKS = 6;
  localparam int unsigned ROW_BANK_W = $clog2(ROW_BANKS);
  localparam int unsigned ROW_WORDS = WIN_BEATS_PER_ROW;
  localparam int unsigned WORD_PAIRS = WIN_PX_PER_BEAT / LANES;
  localparam int unsigned WORD_INDEX_W = $clog2(ROW_WORDS);
  localparam int unsigned PAIR_OFFSET_W = $clog2(WORD_PAIRS);
  localparam int unsigned BANK_SLOT_WORDS = 32;
  localparam int unsigned BANK_DEPTH = SLOTS * BANK_SLOT_WORDS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned WINDOW_FIFO_DEPTH = 4;
  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW_FIFO_DEPTH + 1);
  localparam int unsigned TAP_ROWS = 3;
  localparam int unsigned TAP_PAIRS = 3;
  localparam int unsigned TAPS = 9;
  localparam int unsigned CENTER_TAP = 4;
  localparam int unsigned PAIR_W = LANES * PIX_W;
  localparam int unsigned WORD_W = WORD_PAIRS * PAIR_W;

  // weight arithmetic
  localparam int unsigned TAP_SUM_W = 16;
  localparam int unsigned DEV_SUM_W = 17;
  localparam int unsigned DEV_W = PIX_W + 1;
  localparam int unsigned SCALED_SUM_W = 29;
  localparam int unsigned DIFF_W = SCALED_SUM_W + 1;
  localparam int unsigned DIST_W = SCALED_SUM_W;
  localparam int unsigned MEAN_W = SCALED_SUM_W - 1;
  localparam int unsigned MEAN_SPLIT_W = MEAN_W / 2;
  localparam int unsigned NOISE_A9_W = NOISE_W + 4;
  localparam int unsigned SHOT_PART_W = NOISE_A9_W + MEAN_SPLIT_W;
  localparam int unsigned VAR_FLOOR = 20736;
  localparam int unsigned VAR_FLOOR_W = NOISE_W + 15;
  localparam int unsigned VAR_W = 39;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned VAR_EXP_W = 6;
  localparam int unsigned DIST_EXP_W = 6;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned ESTIMATE_W = MANT_W + RECIP_W;
  localparam int unsigned NEWTON_ERROR_W = 24;
  localparam int unsigned NEWTON_FIX_W = 8;
  localparam int unsigned SQUARE_W = 2 * MANT_W;
  localparam int unsigned P1_W = MANT_W;
  localparam int unsigned P2_W = P1_W + K_W;
  localparam int unsigned EXPONENT_W = 7;
  localparam int unsigned ROUND_SHIFT_W = 6;
  localparam int unsigned CONTRIB_W = SCALED_W + WEIGHT_W;

  // pipeline depths, counted in register stages
  localparam int unsigned WINDOW_LATENCY = 1;
  localparam int unsigned WEIGHT_LATENCY = 18;
  localparam int unsigned ISSUE_LATENCY = WINDOW_LATENCY + WEIGHT_LATENCY;
  localparam int unsigned NORM_LATENCY = 17;

  typedef logic [TAPS-1:0][PIX_W-1:0] tcn_taps_t;
  typedef logic [WORD_PAIRS-1:0][PAIR_W-1:0] tcn_word_t;
  typedef logic [TAP_ROWS-1:0][TAP_PAIRS-1:0][PAIR_W-1:0] tcn_tap_window_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] sum;
    logic [WSUM_W-1:0] wsum;
  } tcn_acc_entry_t;

  typedef tcn_acc_entry_t [LANES-1:0] tcn_acc_word_t;

  // per pixel pair, travels beside the weight pipeline
  typedef struct packed {
    logic valid;
    logic half;
    logic [ACC_ADDR_W-1:0] addr;
    logic [PASS_W-1:0] pass;
    logic [FRAME_W-1:0] frame;
    logic row_odd;
    logic first_pass;
    logic first_item;
    logic tile_last_item;
    logic ref_best;
    logic alt_best;
  } tcn_merge_item_t;

  // accumulator contribution of one pixel
  typedef struct packed {
    logic signed [ACC_W-1:0] sum;
    logic [WSUM_W-1:0] wsum;
    logic fallback_valid;
    logic signed [SCALED_W-1:0] fallback;
  } tcn_contrib_t;

  function automatic logic [FRAME_W-1:0] alt_frame(logic [PASS_W-1:0] pass,
                                                   logic [FRAME_W-1:0] ref_index);
    logic [FRAME_W-1:0] frame;
    frame = FRAME_W'(pass);
    if (frame >= ref_index) begin
      frame = frame + 1'b1;
    end
    return frame;
  endfunction

endpackage
