package tcn_fetch_pkg;

  import tcn_pkg::*;

  // row store, one ring of beats per frame and window row
  localparam int unsigned RING_BEATS = 8;
  localparam int unsigned RING_W = $clog2(RING_BEATS);
  localparam int unsigned ROW_ID_W = 9;
  localparam int unsigned STORE_DEPTH = MAX_FRAMES * WIN * RING_BEATS;
  localparam int unsigned STORE_ADDR_W = ROW_ID_W + RING_W;

  // reorder buffer
  localparam int unsigned REORDER_DEPTH = AXI_IDS * AXI_MAX_BEATS;
  localparam int unsigned REORDER_ADDR_W = AXI_ID_W + BURST_LEN_W;

  localparam int unsigned COORD_W = 16;
  localparam int unsigned BEAT_INDEX_W = 11;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned WIN_COL_W = 6;
  localparam int unsigned ROW_BEATS = 5;
  localparam int unsigned ROW_BEATS_W = 3;

  // job fields the fetcher uses
  typedef struct packed {
    logic [WIDTH_W-1:0] width;
    logic [HEIGHT_W-1:0] height;
    logic [COUNT_W-1:0] frames;
    logic [FRAME_W-1:0] ref_index;
    logic align;
    logic [AXI_ADDR_W-1:0] in_base;
    logic [31:0] frame_pitch;
    logic [15:0] raw_stride;
    logic [TILE_COL_W:0] tile_cols;
    logic [TILE_ROW_W:0] tile_rows;
  } tcn_fetch_job_t;

  // window row burst with its place in the row store
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
    logic [ROW_ID_W-1:0] row;
    logic [RING_W-1:0] ring;
    logic row_end;
  } tcn_fetch_req_t;

  // one window for the assembler
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic signed [COORD_W-1:0] x0;
    logic signed [COORD_W-1:0] col_lo;
    logic signed [COORD_W-1:0] y0;
    logic signed [COORD_W-1:0] row_lo;
    logic [RING_W-1:0] ring;
    logic [ROW_BEATS_W-1:0] beats;
    logic [3:0] shift;
    logic reads;
    logic [SEQ_W-1:0] row_seq;
  } tcn_fetch_win_t;

  // order entries of the read master
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [BURST_LEN_W-1:0] len;
    logic [ROW_ID_W-1:0] row;
    logic [RING_W-1:0] ring;
    logic row_end;
  } tcn_fetch_order_t;

endpackage
