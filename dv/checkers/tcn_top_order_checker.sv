module tcn_top_order_checker
  import tcn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  s_apb_psel_i,
    input logic                  s_apb_penable_i,
    input logic                  s_apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input logic [APB_DATA_W-1:0] s_apb_pwdata_i,
    input logic                  s_apb_pready_i,
    input logic                  s_apb_pslverr_i,

    input logic     jc_mg_start_i,
    input tcn_job_t jc_mg_job_i,
    input logic     jc_all_halt_i,
    input logic     ow_jc_done_i,

    input logic [AXI_ADDR_W-1:0] m_axi_awaddr_i,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen_i,
    input logic                  m_axi_awvalid_i,
    input logic                  m_axi_awready_i,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb_i,
    input logic                  m_axi_wlast_i,
    input logic                  m_axi_wvalid_i,
    input logic                  m_axi_wready_i
);

  import "DPI-C" pure function int unsigned tcn_reg_const(input string name);

  localparam int unsigned StatsBytes = 32;
  localparam int unsigned StatsBeats = StatsBytes / BEAT_BYTES;
  localparam int unsigned PushDepth = 2 * QUEUE_DEPTH;
  localparam int unsigned BurstDepth = 2 * AXI_IDS;

  // denoised rectangles sit this far up and left of their tile
  localparam int unsigned DenoiseRows = 4;
  localparam int unsigned DenoiseCols = 8;

  typedef struct packed {
    logic                  denoise;
    logic                  curve;
    logic                  stats;
    logic [WIDTH_W-1:0]    width;
    logic [HEIGHT_W-1:0]   height;
    logic [AXI_ADDR_W-1:0] out_base;
    logic [23:0]           out_stride;
    logic [AXI_ADDR_W-1:0] stats_base;
  } order_job_t;

  typedef struct packed {
    logic                  check;
    logic [AXI_STRB_W-1:0] last_strb;
  } order_burst_t;

  // register addresses and fields
  logic        [APB_ADDR_W-1:0] ctrl_address;
  logic        [APB_ADDR_W-1:0] desc_ctrl_address;
  logic        [APB_ADDR_W-1:0] desc_size_address;
  logic        [APB_ADDR_W-1:0] out_base_lo_address;
  logic        [APB_ADDR_W-1:0] out_base_hi_address;
  logic        [APB_ADDR_W-1:0] out_stride_address;
  logic        [APB_ADDR_W-1:0] stats_base_lo_address;
  logic        [APB_ADDR_W-1:0] stats_base_hi_address;
  logic        [APB_DATA_W-1:0] push_bit;
  logic        [APB_DATA_W-1:0] denoise_bit;
  logic        [APB_DATA_W-1:0] curve_bit;
  logic        [APB_DATA_W-1:0] stats_bit;
  int unsigned                  height_shift;

  assign ctrl_address = APB_ADDR_W'(tcn_reg_const("CTRL"));
  assign desc_ctrl_address = APB_ADDR_W'(tcn_reg_const("DESC_CTRL"));
  assign desc_size_address = APB_ADDR_W'(tcn_reg_const("DESC_SIZE"));
  assign out_base_lo_address = APB_ADDR_W'(tcn_reg_const("DESC_OUT_BASE_LO"));
  assign out_base_hi_address = APB_ADDR_W'(tcn_reg_const("DESC_OUT_BASE_HI"));
  assign out_stride_address = APB_ADDR_W'(tcn_reg_const("DESC_OUT_STRIDE"));
  assign stats_base_lo_address = APB_ADDR_W'(tcn_reg_const("DESC_STATS_BASE_LO"));
  assign stats_base_hi_address = APB_ADDR_W'(tcn_reg_const("DESC_STATS_BASE_HI"));
  assign push_bit = tcn_reg_const("CTRL_PUSH");
  assign denoise_bit = tcn_reg_const("DESC_CTRL_DENOISE");
  assign curve_bit = tcn_reg_const("DESC_CTRL_CURVE");
  assign stats_bit = tcn_reg_const("DESC_CTRL_STATS");
  assign height_shift = tcn_reg_const("DESC_SIZE_HEIGHT_SHIFT");

  // register writes
  logic                  apb_write;
  logic [APB_ADDR_W-1:0] apb_word;
  logic                  push_accepted;

  always_comb begin
    apb_write = s_apb_psel_i && s_apb_penable_i && s_apb_pready_i && s_apb_pwrite_i &&
        !s_apb_pslverr_i;
    apb_word = {s_apb_paddr_i[APB_ADDR_W-1:2], 2'b00};
    push_accepted = apb_write && apb_word == ctrl_address && (s_apb_pwdata_i & push_bit) != '0;
  end

  order_job_t staged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else if (apb_write) begin
      if (apb_word == desc_ctrl_address) begin
        staged_q.denoise <= (s_apb_pwdata_i & denoise_bit) != '0;
        staged_q.curve   <= (s_apb_pwdata_i & curve_bit) != '0;
        staged_q.stats   <= (s_apb_pwdata_i & stats_bit) != '0;
      end
      if (apb_word == desc_size_address) begin
        staged_q.width  <= s_apb_pwdata_i[WIDTH_W-1:0];
        staged_q.height <= HEIGHT_W'(s_apb_pwdata_i >> height_shift);
      end
      if (apb_word == out_base_lo_address) staged_q.out_base[31:0] <= s_apb_pwdata_i;
      if (apb_word == out_base_hi_address) begin
        staged_q.out_base[AXI_ADDR_W-1:32] <= s_apb_pwdata_i[AXI_ADDR_W-33:0];
      end
      if (apb_word == out_stride_address) staged_q.out_stride <= s_apb_pwdata_i[23:0];
      if (apb_word == stats_base_lo_address) staged_q.stats_base[31:0] <= s_apb_pwdata_i;
      if (apb_word == stats_base_hi_address) begin
        staged_q.stats_base[AXI_ADDR_W-1:32] <= s_apb_pwdata_i[AXI_ADDR_W-33:0];
      end
    end
  end

  // jobs pushed and not yet merging, as software staged them
  localparam int unsigned PushCountW = $clog2(PushDepth + 1);

  order_job_t                  pushed_head;
  logic       [PushCountW-1:0] pushed_count;
  logic                        merge_start;

  assign merge_start = jc_mg_start_i && !jc_all_halt_i;

  tcn_fifo #(
      .T    (order_job_t),
      .DEPTH(PushDepth)
  ) u_pushed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_halt_i),
      .in_valid_i (push_accepted),
      .in_ready_o (),
      .in_data_i  (staged_q),
      .out_valid_o(),
      .out_ready_i(merge_start),
      .out_data_o (pushed_head),
      .count_o    (pushed_count)
  );

  // the job the merge stage runs
  order_job_t started;
  order_job_t job_q;
  logic       job_active_q;

  always_comb begin
    started = pushed_head;
    if (pushed_count == '0) begin
      started.denoise = jc_mg_job_i.desc.en.denoise;
      started.curve = jc_mg_job_i.desc.en.curve;
      started.stats = jc_mg_job_i.desc.en.stats;
      started.width = jc_mg_job_i.desc.width;
      started.height = jc_mg_job_i.desc.height;
      started.out_base = jc_mg_job_i.desc.out_base;
      started.out_stride = jc_mg_job_i.desc.out_stride;
      started.stats_base = jc_mg_job_i.desc.stats_base;
    end
  end

  // tile walk
  typedef struct packed {
    logic [31:0] tile_row;
    logic [31:0] tile_col;
    logic [31:0] rect_y;
    logic [31:0] row_offset;
    logic [31:0] rects_done;
    logic [31:0] records;
    logic        rects_finished;
  } order_walk_t;

  order_walk_t                      walk_q;

  int unsigned                      tile_cols;
  int unsigned                      tile_rows;
  int unsigned                      tiles;
  int unsigned                      pixel_bytes;
  int unsigned                      rect_x0;
  int unsigned                      rect_x1;
  int unsigned                      rect_y1;
  int unsigned                      next_y0;
  int unsigned                      row_bytes;
  int unsigned                      burst_beats;
  int unsigned                      burst_bytes;
  int unsigned                      page_beats;
  longint unsigned                  expected_addr;
  longint unsigned                  out_end;
  longint unsigned                  stats_end;
  logic            [AXI_STRB_W-1:0] expected_last_strb;
  logic                             row_ends;
  logic                             rect_ends;
  logic                             last_tile;

  function automatic int unsigned rect_start(int unsigned index, int unsigned shift, logic shifted);
    if (index == 0) return 0;
    return shifted ? TILE * index - shift : TILE * index;
  endfunction

  function automatic int unsigned rect_end(int unsigned index, int unsigned count,
                                           int unsigned size, int unsigned shift, logic shifted);
    if (index + 1 == count) return size;
    return shifted ? TILE * (index + 1) - shift : TILE * (index + 1);
  endfunction

  always_comb begin
    tile_cols = (int'(job_q.width) + TILE - 1) / TILE;
    tile_rows = (int'(job_q.height) + TILE - 1) / TILE;
    tiles = tile_cols * tile_rows;
    pixel_bytes = job_q.curve ? 2 : 4;
    rect_x0 = rect_start(walk_q.tile_col, DenoiseCols, job_q.denoise);
    rect_x1 = rect_end(walk_q.tile_col, tile_cols, job_q.width, DenoiseCols, job_q.denoise);
    rect_y1 = rect_end(walk_q.tile_row, tile_rows, job_q.height, DenoiseRows, job_q.denoise);
    row_bytes = (rect_x1 - rect_x0) * pixel_bytes;

    // next row burst, cut at 16 beats and at the 4 KB page
    expected_addr = longint'(job_q.out_base) + longint'(walk_q.rect_y) * longint'(job_q.out_stride) +
        longint'(rect_x0 * pixel_bytes + walk_q.row_offset);
    page_beats = (PAGE_BYTES - int'(expected_addr % PAGE_BYTES)) / BEAT_BYTES;
    burst_beats = (row_bytes - walk_q.row_offset + BEAT_BYTES - 1) / BEAT_BYTES;
    if (burst_beats > AXI_MAX_BEATS) burst_beats = AXI_MAX_BEATS;
    if (burst_beats > page_beats) burst_beats = page_beats;
    burst_bytes = burst_beats * BEAT_BYTES;
    if (burst_bytes > row_bytes - walk_q.row_offset) burst_bytes = row_bytes - walk_q.row_offset;
    expected_last_strb = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      expected_last_strb[b] = b < int'(burst_bytes) - int'(burst_beats - 1) * BEAT_BYTES;
    end

    row_ends = walk_q.row_offset + burst_beats * BEAT_BYTES >= row_bytes;
    rect_ends = row_ends && walk_q.rect_y + 1 >= rect_y1;
    last_tile = walk_q.tile_row + 1 == tile_rows && walk_q.tile_col + 1 == tile_cols;
    next_y0 = rect_start(
      walk_q.tile_col + 1 == tile_cols ? walk_q.tile_row + 1 : walk_q.tile_row,
      DenoiseRows,
      job_q.denoise
    );

    out_end = longint'(job_q.out_base) + longint'(job_q.height) * longint'(job_q.out_stride);
    stats_end = longint'(job_q.stats_base) + longint'(tiles) * StatsBytes;
  end

  // write addresses of the running job
  logic aw_fire;
  logic w_fire;
  logic out_aw;
  logic stats_aw;
  logic out_aw_expected;
  logic stats_aw_expected;

  always_comb begin
    aw_fire = m_axi_awvalid_i && m_axi_awready_i;
    w_fire = m_axi_wvalid_i && m_axi_wready_i;
    out_aw = aw_fire && job_active_q && m_axi_awaddr_i >= job_q.out_base &&
        longint'(m_axi_awaddr_i) < out_end;
    stats_aw = aw_fire && job_active_q && job_q.stats && m_axi_awaddr_i >= job_q.stats_base &&
        longint'(m_axi_awaddr_i) < stats_end;
    out_aw_expected = !walk_q.rects_finished && longint'(m_axi_awaddr_i) == expected_addr &&
        int'(m_axi_awlen_i) + 1 == int'(burst_beats);
    stats_aw_expected = walk_q.records < walk_q.rects_done &&
        longint'(m_axi_awaddr_i) == longint'(job_q.stats_base) + longint'(walk_q.records) * StatsBytes &&
        int'(m_axi_awlen_i) + 1 == StatsBeats;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
      job_active_q <= 1'b0;
      walk_q <= '0;
    end else if (jc_all_halt_i) begin
      job_active_q <= 1'b0;
    end else if (merge_start) begin
      job_q <= started;
      job_active_q <= 1'b1;
      walk_q <= '0;
    end else begin
      if (ow_jc_done_i) job_active_q <= 1'b0;
      if (stats_aw) walk_q.records <= walk_q.records + 1;
      if (out_aw && !walk_q.rects_finished) begin
        walk_q.row_offset <= row_ends ? 0 : walk_q.row_offset + burst_beats * BEAT_BYTES;
        if (row_ends) walk_q.rect_y <= walk_q.rect_y + 1;
        if (rect_ends) begin
          walk_q.rects_done <= walk_q.rects_done + 1;
          walk_q.rects_finished <= last_tile;
          walk_q.rect_y <= next_y0;
          walk_q.tile_col <= walk_q.tile_col + 1 == tile_cols ? 0 : walk_q.tile_col + 1;
          if (walk_q.tile_col + 1 == tile_cols) walk_q.tile_row <= walk_q.tile_row + 1;
        end
      end
    end
  end

  // strobes of each burst's last beat, in AW order
  localparam int unsigned BurstCountW = $clog2(BurstDepth + 1);

  order_burst_t                   aw_burst;
  order_burst_t                   w_burst;
  order_burst_t                   bursts_head;
  logic         [BurstCountW-1:0] bursts_count;
  logic                           burst_ends;
  logic                           strobe_check_q;

  always_comb begin
    aw_burst.check = out_aw || stats_aw;
    aw_burst.last_strb = out_aw ? expected_last_strb : '1;
    w_burst = bursts_count != '0 ? bursts_head : aw_burst;
    burst_ends = w_fire && m_axi_wlast_i;
  end

  // a one-beat burst can pass AW and W in the same cycle, and is then never queued
  tcn_fifo #(
      .T    (order_burst_t),
      .DEPTH(BurstDepth)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_fire && !(bursts_count == '0 && burst_ends)),
      .in_ready_o (),
      .in_data_i  (aw_burst),
      .out_valid_o(),
      .out_ready_i(burst_ends),
      .out_data_o (bursts_head),
      .count_o    (bursts_count)
  );

  // owed beats of a halt go out without strobes, so checks resume once they have drained
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) strobe_check_q <= 1'b1;
    else if (jc_all_halt_i) strobe_check_q <= 1'b0;
    else if (bursts_count == '0 && !aw_fire) strobe_check_q <= 1'b1;
  end

  // job handed to the merge
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_start |-> pushed_count != '0)
  else $error("merge started a job that was never pushed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_start && pushed_count != '0 |->
      jc_mg_job_i.desc.width == started.width && jc_mg_job_i.desc.height == started.height &&
      jc_mg_job_i.desc.out_base == started.out_base &&
      jc_mg_job_i.desc.out_stride == started.out_stride &&
      jc_mg_job_i.desc.stats_base == started.stats_base &&
      jc_mg_job_i.desc.en.denoise == started.denoise &&
      jc_mg_job_i.desc.en.curve == started.curve && jc_mg_job_i.desc.en.stats == started.stats)
  else
    $error(
        "merge job %0dx%0d out %010h stride %0d differs from the push, %0dx%0d out %010h stride %0d",
        jc_mg_job_i.desc.width,
        jc_mg_job_i.desc.height,
        jc_mg_job_i.desc.out_base,
        jc_mg_job_i.desc.out_stride,
        started.width,
        started.height,
        started.out_base,
        started.out_stride
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_accepted |-> pushed_count < QUEUE_DEPTH)
  else $error("push accepted with %0d jobs waiting for the merge", pushed_count);

  // rectangles in raster order, rows top to bottom
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_halt_i)
    out_aw |-> out_aw_expected)
  else
    $error(
        "output burst %010h len %0d, expected %010h len %0d (tile %0d,%0d row %0d)%s",
        m_axi_awaddr_i,
        m_axi_awlen_i,
        expected_addr,
        burst_beats - 1,
        walk_q.tile_row,
        walk_q.tile_col,
        walk_q.rect_y,
        walk_q.rects_finished ? " after the last rectangle" : ""
    );

  // one record per tile, after its rectangle
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_halt_i)
    stats_aw |-> stats_aw_expected)
  else
    $error(
        "statistics burst %010h len %0d, expected record %0d of %0d rectangles written",
        m_axi_awaddr_i,
        m_axi_awlen_i,
        walk_q.records,
        walk_q.rects_done
    );

  // every rectangle and record written by completion
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_halt_i)
    ow_jc_done_i |-> job_active_q && walk_q.rects_finished && (!job_q.stats || walk_q.records == tiles))
  else
    $error(
        "job done after %0d of %0d rectangles and %0d records",
        walk_q.rects_done,
        tiles,
        walk_q.records
    );

  // bytes of each row burst
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_halt_i)
    w_fire && w_burst.check && strobe_check_q |-> m_axi_wstrb_i == (m_axi_wlast_i ? w_burst.last_strb : '1))
  else
    $error(
        "output beat strobes %04h, expected %04h",
        m_axi_wstrb_i,
        m_axi_wlast_i ? w_burst.last_strb : '1
    );

endmodule
