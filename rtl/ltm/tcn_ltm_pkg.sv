package tcn_ltm_pkg;

  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_STRB_W;
  import tcn_pkg::BURST_LEN_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_pkg::PAGE_BYTES;
  import tcn_pkg::JOB_ID_W;

  // frame limits
  localparam int unsigned LTM_MAX_WIDTH = 8192;
  localparam int unsigned LTM_MAX_HEIGHT = 6144;
  localparam int unsigned LTM_MIN_SIZE = 64;
  localparam int unsigned LTM_WIDTH_W = 14;
  localparam int unsigned LTM_HEIGHT_W = 13;

  // level 0 is the quad grid, level k + 1 halves level k rounding up
  localparam int unsigned QUAD_MAX_WIDTH = LTM_MAX_WIDTH / 2;
  localparam int unsigned QUAD_MAX_HEIGHT = LTM_MAX_HEIGHT / 2;
  localparam int unsigned QX_W = 12;
  localparam int unsigned QY_W = 12;
  localparam int unsigned MIN_LEVELS = 2;
  localparam int unsigned MAX_LEVELS = 5;
  localparam int unsigned LEVEL_W = 3;

  // pixel formats
  localparam int unsigned RAW_W = 20;
  localparam int unsigned OUT_MAX_W = 14;
  localparam int unsigned OUT_SHIFT_W = 5;
  localparam int unsigned LUMA_WEIGHT_W = 9;
  localparam int unsigned LUMA_WEIGHT_ONE = 256;
  localparam int unsigned COLORS = 4;

  // log domain: G is unsigned Q5.11, E is signed with E_FRAC fraction bits
  localparam int unsigned G_W = 16;
  localparam int unsigned G_FRAC = 11;
  localparam int unsigned E_W = 22;
  localparam int unsigned E_WORD_W = 32;
  localparam int unsigned E_FRAC = 16;
  localparam int unsigned E1_W = 16;
  localparam int unsigned E1_FRAC = 11;
  localparam int unsigned LOG_GAIN_W = 16;
  localparam int unsigned U4_W = 18;
  localparam int unsigned DETAIL_W = 19;

  // edge-aware upsample: 3 x 3 taps two coarse samples apart, weights from the range table
  localparam int unsigned TAPS = 9;
  localparam int unsigned TAP_REACH = 2;
  localparam int unsigned COARSE_ROWS = 2 * TAP_REACH + 1;
  localparam int unsigned RANGE_WEIGHT_W = 16;
  localparam int unsigned WEIGHT_SUM_W = 20;
  localparam int unsigned WEIGHTED_SUM_W = 42;
  localparam int unsigned UPSAMPLE_LATENCY = 24;
  localparam int unsigned EXP_TABLE_W = 17;
  localparam int unsigned MANTISSA_W = 16;

  // histogram
  localparam int unsigned HIST_BINS = 64;
  localparam int unsigned HIST_BIN_W = 6;
  localparam int unsigned HIST_COUNT_W = 32;
  localparam int unsigned HIST_SHIFT_W = 4;
  localparam int unsigned HIST_RECORD_WORDS = 68;
  localparam int unsigned HIST_RECORD_BEATS = HIST_RECORD_WORDS * 4 / BEAT_BYTES;

  // curve banks
  localparam int unsigned CURVE_BANKS = 2;
  localparam int unsigned BASE_POINTS = 33;
  localparam int unsigned DETAIL_CURVES = MAX_LEVELS - 1;
  localparam int unsigned DETAIL_POINTS = 16;
  localparam int unsigned RANGE_POINTS = 16;
  localparam int unsigned POINT_W = 16;
  localparam int unsigned RANGE_W = 8;

  // raw chunks: one 16-beat burst of one row, read for row 2q and then for row 2q + 1
  localparam int unsigned CHUNK_BEATS = 16;
  localparam int unsigned CHUNK_QUADS_32 = CHUNK_BEATS * BEAT_BYTES / 4 / 2;
  localparam int unsigned CHUNK_QUADS_16 = CHUNK_BEATS * BEAT_BYTES / 2 / 2;

  // queue
  localparam int unsigned LTM_QUEUE_DEPTH = 4;
  localparam int unsigned STRIDE_W = 24;
  localparam int unsigned PLANE_STRIDE_W = 16;

  // read streams and write clients
  localparam int unsigned RD_STREAMS = 3;
  localparam int unsigned RD_STREAM_W = 2;
  localparam int unsigned RD_RAW = 0;
  localparam int unsigned RD_PLANE = 1;
  localparam int unsigned RD_COARSE_E = 2;
  localparam int unsigned WR_CLIENTS = 4;
  localparam int unsigned WR_CLIENT_W = 2;
  localparam int unsigned WR_OUTPUT = 0;
  localparam int unsigned WR_LEVELS = 1;
  localparam int unsigned WR_RECON = 2;
  localparam int unsigned WR_HIST = 3;

  typedef enum logic {
    SEQ_THREE_PASS = 1'b0,
    SEQ_FUSED      = 1'b1
  } tcn_ltm_seq_e;

  typedef enum logic [1:0] {
    PASS_PYRAMID = 2'd0,
    PASS_RECON   = 2'd1,
    PASS_APPLY   = 2'd2,
    PASS_FUSED   = 2'd3
  } tcn_ltm_pass_e;

  // colors in weight order; BAYER names the colors at quad positions 0 to 3
  typedef enum logic [1:0] {
    COLOR_R  = 2'd0,
    COLOR_GR = 2'd1,
    COLOR_GB = 2'd2,
    COLOR_B  = 2'd3
  } tcn_ltm_color_e;

  typedef struct packed {
    tcn_ltm_seq_e seq;
    logic [LEVEL_W-1:0] levels;
    logic [1:0] bayer;
    logic in_16;
    logic out_14;
    logic gain_in;
    logic hist;
    logic curve_bank;
  } tcn_ltm_ctrl_t;

  typedef struct packed {
    tcn_ltm_ctrl_t ctrl;
    logic [JOB_ID_W-1:0] job_id;
    logic [LTM_WIDTH_W-1:0] width;
    logic [LTM_HEIGHT_W-1:0] height;
    logic [RAW_W-1:0] in_pedestal;
    logic [RAW_W-1:0] in_clip;
    logic [OUT_MAX_W-1:0] out_pedestal;
    logic [OUT_SHIFT_W-1:0] out_shift;
    logic [COLORS-1:0][LUMA_WEIGHT_W-1:0] weight;
    logic signed [LOG_GAIN_W-1:0] gain_min;
    logic signed [LOG_GAIN_W-1:0] gain_max;
    logic [G_W-1:0] hist_low;
    logic [HIST_SHIFT_W-1:0] hist_shift;
    logic [AXI_ADDR_W-1:0] in_base;
    logic [STRIDE_W-1:0] in_stride;
    logic [AXI_ADDR_W-1:0] out_base;
    logic [STRIDE_W-1:0] out_stride;
    logic [AXI_ADDR_W-1:0] level_base;
    logic [AXI_ADDR_W-1:0] e_base;
    logic [AXI_ADDR_W-1:0] gain_in_base;
    logic [AXI_ADDR_W-1:0] gain_out_base;
    logic [AXI_ADDR_W-1:0] hist_base;
  } tcn_ltm_desc_t;

  // plane geometry derived at push; index 0 of the level arrays is the quad grid
  typedef struct packed {
    logic [MAX_LEVELS:0][LTM_WIDTH_W-1:0] width;
    logic [MAX_LEVELS:0][LTM_HEIGHT_W-1:0] height;
    logic [MAX_LEVELS:0][AXI_ADDR_W-1:0] g_base;
    logic [MAX_LEVELS:0][PLANE_STRIDE_W-1:0] g_stride;
    logic [MAX_LEVELS:0][AXI_ADDR_W-1:0] e_base;
    logic [MAX_LEVELS:0][PLANE_STRIDE_W-1:0] e_stride;
  } tcn_ltm_layout_t;

  typedef struct packed {
    tcn_ltm_desc_t   desc;
    tcn_ltm_layout_t layout;
  } tcn_ltm_job_t;

  typedef struct packed {
    logic [BASE_POINTS-1:0][POINT_W-1:0] base;
    logic [DETAIL_CURVES-1:0][DETAIL_POINTS-1:0][POINT_W-1:0] detail;
    logic [RANGE_POINTS-1:0][RANGE_W-1:0] range;
  } tcn_ltm_curves_t;

  // one read stream of a pass: rows of a plane, or raw quad rows read as chunk pairs
  typedef struct packed {
    logic enable;
    logic chunked;
    logic [AXI_ADDR_W-1:0] base;
    logic [STRIDE_W-1:0] stride;
    logic [15:0] row_bytes;
    logic [LTM_HEIGHT_W-1:0] rows;
  } tcn_ltm_rd_stream_t;

  typedef struct packed {
    tcn_ltm_pass_e kind;
    logic [LEVEL_W-1:0] level;
    logic gain_in;
    logic hist;
    logic last;
    tcn_ltm_rd_stream_t [RD_STREAMS-1:0] rd;
  } tcn_ltm_pass_t;

  // a beat of a read stream, in stream order
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic bottom;
    logic chunk_last;
    logic row_last;
    logic frame_last;
  } tcn_ltm_rd_beat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } tcn_ltm_wbeat_t;

  // len is beats minus one; a burst never crosses a 4 KB page
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
  } tcn_ltm_wburst_t;

  typedef struct packed {
    logic [G_W-1:0] g0;
    logic [QX_W-1:0] x;
    logic [QY_W-1:0] y;
    logic x_last;
    logic y_last;
  } tcn_ltm_g0_t;

  // raw pixels in quad position order: 0 top left, 1 top right, 2 bottom left, 3 bottom right
  typedef struct packed {
    logic [3:0][RAW_W-1:0] px;
    logic [G_W-1:0] g0;
    logic [QX_W-1:0] x;
    logic [QY_W-1:0] y;
    logic chunk_last;
    logic x_last;
    logic y_last;
  } tcn_ltm_quad_t;

  typedef struct packed {
    logic write;
    logic [1:0] resp;
    logic [AXI_ADDR_W-1:0] addr;
    logic [1:0] source;
  } tcn_ltm_axi_err_t;

  // beats from an address, given by its offset in a 4 KB page, to the end of the page
  function automatic logic [8:0] beats_to_page(logic [11:0] page_offset);
    return 9'((13'(PAGE_BYTES) - {1'b0, page_offset}) >> 4);
  endfunction

endpackage
