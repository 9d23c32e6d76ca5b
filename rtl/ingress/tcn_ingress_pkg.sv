package tcn_ingress_pkg;

  import tcn_pkg::*;

  localparam int unsigned PAIR_COL_W = WIDTH_W - 2;
  localparam int unsigned LINE_PAIRS = MAX_WIDTH / 2;
  localparam int unsigned FRAME_SLOTS = 2;
  localparam int unsigned FRAME_PTR_W = 1;

  // frame context, attached to every row of the frame until it leaves the defect stage
  typedef struct packed {
    tcn_pyr_frame_t pyr;
    logic [1:0] bayer;
    logic defect;
    logic pyramid;
    logic job_last;
    logic [PIX_W-1:0] threshold;
    logic [CHANNELS-1:0][PIX_W-1:0] black;
  } tcn_in_frame_t;

  typedef struct packed {
    logic [1:0][PIX_W-1:0] px;
    logic row_last;
  } tcn_in_raw_beat_t;

  typedef struct packed {
    logic [1:0][PIX_W-1:0] px;
    logic row_first;
    logic row_last;
    logic frame_first;
    logic frame_last;
  } tcn_in_px_beat_t;

  typedef struct packed {
    tcn_wreq_t req;
    logic job_end;
  } tcn_in_raw_req_t;

endpackage
