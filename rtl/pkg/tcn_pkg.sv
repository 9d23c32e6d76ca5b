package tcn_pkg;

  // frame limits
  localparam int unsigned MAX_WIDTH = 8192;
  localparam int unsigned MAX_HEIGHT = 6144;
  localparam int unsigned MIN_SIZE = 64;
  localparam int unsigned VIDEO_MAX_WIDTH = 3840;
  localparam int unsigned VIDEO_MAX_HEIGHT = 2160;
  localparam int unsigned MAX_FRAMES = 8;
  localparam int unsigned MAX_ALTS = MAX_FRAMES - 1;

  // field widths
  localparam int unsigned PIX_W = 12;
  localparam int unsigned OUT_W = 20;
  localparam int unsigned CURVE_OUT_W = 14;
  localparam int unsigned WIDTH_W = 14;
  localparam int unsigned HEIGHT_W = 13;
  localparam int unsigned FRAME_W = 3;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned EXP_W = 3;
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned GAIN_ONE = 256;
  localparam int unsigned K_W = 8;
  localparam int unsigned NOISE_W = 16;
  localparam int unsigned CEIL_W = 16;
  localparam int unsigned TIMEOUT_W = 24;
  localparam int unsigned JOB_ID_W = 16;
  localparam int unsigned MARGIN_W = 16;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned WEIGHT_ONE = 256;
  localparam int unsigned WSUM_W = 12;
  localparam int unsigned SCALED_W = 25;
  localparam int unsigned ACC_W = 36;
  localparam int unsigned VEC_W = 8;
  localparam int unsigned GRAY_W = 16;

  // job queue
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned TAG_W = 2;

  // tiles and windows
  localparam int unsigned TILE = 32;
  localparam int unsigned HALO = 2;
  localparam int unsigned WIN = TILE + 2 * HALO;
  localparam int unsigned WIN_PX_PER_BEAT = 8;
  localparam int unsigned WIN_BEATS_PER_ROW = 5;
  localparam int unsigned WIN_BEATS = WIN * WIN_BEATS_PER_ROW;
  localparam int unsigned TILE_DIM_W = 6;
  localparam int unsigned RECT_DIM_W = 6;
  localparam int unsigned TILE_COL_W = 8;
  localparam int unsigned TILE_ROW_W = 8;
  localparam int unsigned TILE_INDEX_W = 16;
  localparam int unsigned CLIP_COUNT_W = 11;

  // axi
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_IDS = 16;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned BURST_LEN_W = 4;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // apb
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef enum logic [1:0] {
    MODE_VIDEO   = 2'd0,
    MODE_BURST   = 2'd1,
    MODE_BRACKET = 2'd2
  } tcn_mode_e;

  typedef struct packed {
    logic align;
    logic pyramid;
    logic defect;
    logic denoise;
    logic curve;
    logic stats;
    logic exp_match;
    logic curve_bank;
  } tcn_enables_t;

  typedef struct packed {
    logic [GAIN_W-1:0] gain;
    logic [EXP_W-1:0] exp_index;
    logic [CHANNELS-1:0][PIX_W-1:0] black;
    logic [CHANNELS-1:0][NOISE_W-1:0] noise_a;
    logic [CHANNELS-1:0][NOISE_W-1:0] noise_b;
  } tcn_frame_cfg_t;

  typedef struct packed {
    tcn_mode_e mode;
    logic [COUNT_W-1:0] frames;
    logic [FRAME_W-1:0] ref_index;
    logic [1:0] bayer;
    tcn_enables_t en;
    logic [JOB_ID_W-1:0] job_id;
    logic [WIDTH_W-1:0] width;
    logic [HEIGHT_W-1:0] height;
    logic [K_W-1:0] k;
    logic [PIX_W-1:0] pedestal;
    logic [PIX_W-1:0] clip;
    logic [CEIL_W-1:0] ceiling;
    logic [PIX_W-1:0] defect_threshold;
    logic [TIMEOUT_W-1:0] line_timeout;
    logic [7:0] denoise_h;
    logic [15:0][7:0] denoise_strength;
    logic [AXI_ADDR_W-1:0] in_base;
    logic [31:0] frame_pitch;
    logic [AXI_ADDR_W-1:0] out_base;
    logic [23:0] out_stride;
    logic [AXI_ADDR_W-1:0] stats_base;
    logic [MARGIN_W-1:0] align_margin;
    tcn_frame_cfg_t [MAX_FRAMES-1:0] frame;
  } tcn_desc_t;

  // memory layout derived from the descriptor at push
  typedef struct packed {
    logic [15:0] raw_stride;
    logic [15:0] g1_stride;
    logic [15:0] g2_stride;
    logic [15:0] g3_stride;
    logic [WIDTH_W-1:0] g1_width;
    logic [WIDTH_W-1:0] g2_width;
    logic [WIDTH_W-1:0] g3_width;
    logic [HEIGHT_W-1:0] g1_height;
    logic [HEIGHT_W-1:0] g2_height;
    logic [HEIGHT_W-1:0] g3_height;
    logic [31:0] g1_offset;
    logic [31:0] g2_offset;
    logic [31:0] g3_offset;
    logic [31:0] region_size;
    logic [TILE_COL_W:0] tile_cols;
    logic [TILE_ROW_W:0] tile_rows;
  } tcn_layout_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    tcn_desc_t desc;
    tcn_layout_t layout;
  } tcn_job_t;

  // half raw pixels, so the raw vector is even
  typedef struct packed {
    logic signed [VEC_W-1:0] dx;
    logic signed [VEC_W-1:0] dy;
  } tcn_vec_t;

  typedef struct packed {
    logic [TILE_INDEX_W-1:0] index;
    logic [TILE_COL_W-1:0] col;
    logic [TILE_ROW_W-1:0] row;
    logic [TILE_DIM_W-1:0] width;
    logic [TILE_DIM_W-1:0] height;
    logic last;
    tcn_vec_t [MAX_FRAMES-1:0] vec;
  } tcn_tile_t;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [WIN_PX_PER_BEAT-1:0][PIX_W-1:0] px;
    logic last;
  } tcn_win_beat_t;

  typedef struct packed {
    logic [WIDTH_W-1:0] x;
    logic [HEIGHT_W-1:0] y;
    logic [RECT_DIM_W-1:0] width;
    logic [RECT_DIM_W-1:0] height;
    logic last;
  } tcn_rect_t;

  typedef struct packed {
    logic [1:0][OUT_W-1:0] px;
    logic [1:0][WSUM_W-1:0] wsum;
    logic last;
  } tcn_px_beat_t;

  typedef struct packed {
    logic [TILE_INDEX_W-1:0] index;
    logic [TILE_COL_W-1:0] col;
    logic [TILE_ROW_W-1:0] row;
    logic [CLIP_COUNT_W-1:0] ref_clipped;
    logic [MAX_ALTS-1:0][WEIGHT_W-1:0] mean_weight;
    tcn_vec_t [MAX_ALTS-1:0] vec;
    logic last;
  } tcn_stats_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
    logic [TAG_W-1:0] tag;
  } tcn_wreq_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } tcn_wdat_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
  } tcn_rreq_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic last;
  } tcn_rdat_t;

  typedef enum logic [2:0] {
    CLIENT_INGRESS   = 3'd0,
    CLIENT_OUTPUT    = 3'd1,
    CLIENT_STATS     = 3'd2,
    CLIENT_WINDOW    = 3'd3,
    CLIENT_ESTIMATOR = 3'd4
  } tcn_client_e;

  typedef struct packed {
    logic write;
    logic [1:0] resp;
    logic [AXI_ADDR_W-1:0] addr;
    logic [TAG_W-1:0] tag;
    tcn_client_e client;
  } tcn_axi_err_t;

  // frame context handed to the pyramid builder with a frame's first beat
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [AXI_ADDR_W-1:0] region_base;
    logic [WIDTH_W-1:0] width;
    logic [HEIGHT_W-1:0] height;
    logic [GAIN_W-1:0] gain;
    logic [PIX_W-1:0] pedestal;
    logic [CEIL_W-1:0] ceiling;
    tcn_layout_t layout;
  } tcn_pyr_frame_t;

  // ingress status events toward the job controller
  typedef struct packed {
    logic frame_error;
    logic sequence_error;
    logic frame_dropped;
  } tcn_in_events_t;

endpackage
