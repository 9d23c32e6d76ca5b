module tb_merge;

  import tcn_pkg::*;

  localparam int unsigned Win = WIN;
  localparam longint OutMax = (64'sd1 << OUT_W) - 1;
  localparam int NarrowRowExtra = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // device under test
  logic          start = 1'b0;
  tcn_job_t      job = '0;
  logic          flush = 1'b0;
  logic          idle;
  logic          tile_valid = 1'b0;
  logic          tile_ready;
  tcn_tile_t     tile_beat = '0;
  logic          win_valid = 1'b0;
  logic          win_ready;
  tcn_win_beat_t win_beat = '0;
  logic          rect_valid;
  logic          rect_ready = 1'b0;
  tcn_rect_t     rect;
  logic          px_valid;
  logic          px_ready = 1'b0;
  tcn_px_beat_t  px;
  logic          stats_valid;
  logic          stats_ready = 1'b0;
  tcn_stats_t    stats;

  tcn_merge u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .jc_mg_start_i      (start),
      .jc_mg_job_i        (job),
      .jc_all_flush_i     (flush),
      .mg_jc_idle_o       (idle),
      .tf_mg_tile_valid_i (tile_valid),
      .mg_tf_tile_ready_o (tile_ready),
      .tf_mg_tile_i       (tile_beat),
      .tf_mg_win_valid_i  (win_valid),
      .mg_tf_win_ready_o  (win_ready),
      .tf_mg_win_i        (win_beat),
      .mg_dn_rect_valid_o (rect_valid),
      .dn_mg_rect_ready_i (rect_ready),
      .mg_dn_rect_o       (rect),
      .mg_dn_px_valid_o   (px_valid),
      .dn_mg_px_ready_i   (px_ready),
      .mg_dn_px_o         (px),
      .mg_ow_stats_valid_o(stats_valid),
      .ow_mg_stats_ready_i(stats_ready),
      .mg_ow_stats_o      (stats)
  );

  // the weight pipeline alone, for points the windows of a job rarely reach
  tcn_desc_t                                  point_desc = '0;
  logic                                       point_burst = 1'b0;
  logic                                       point_valid = 1'b0;
  logic                        [ FRAME_W-1:0] point_frame = '0;
  logic                        [         1:0] point_channel = '0;
  tcn_merge_pkg::tcn_taps_t                   point_ref_taps = '0;
  tcn_merge_pkg::tcn_taps_t                   point_alt_taps = '0;
  logic                                       point_out_valid;
  logic                        [WEIGHT_W-1:0] point_weight;
  logic                                       point_ref_clipped;
  // verilator lint_off UNUSEDSIGNAL
  // the contribution is checked through the merge
  tcn_merge_pkg::tcn_contrib_t                point_contrib;
  // verilator lint_on UNUSEDSIGNAL

  tcn_merge_weight u_point (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (1'b0),
      .desc_i       (point_desc),
      .burst_i      (point_burst),
      .valid_i      (point_valid),
      .frame_i      (point_frame),
      .channel_i    (point_channel),
      .first_pass_i (1'b0),
      .ref_best_i   (1'b0),
      .alt_best_i   (1'b0),
      .ref_taps_i   (point_ref_taps),
      .alt_taps_i   (point_alt_taps),
      .valid_o      (point_out_valid),
      .alt_weight_o (point_weight),
      .ref_clipped_o(point_ref_clipped),
      .contrib_o    (point_contrib)
  );

  // job settings used by the model
  tcn_desc_t desc;
  int window_px[MAX_FRAMES][Win][Win];
  int gain[MAX_FRAMES];
  int black[MAX_FRAMES][CHANNELS];
  int noise_a[MAX_FRAMES][CHANNELS];
  int noise_b[MAX_FRAMES][CHANNELS];

  function automatic void copy_settings();
    for (int f = 0; f < MAX_FRAMES; f++) begin
      gain[f] = int'(desc.frame[f].gain);
      for (int c = 0; c < CHANNELS; c++) begin
        black[f][c]   = int'(desc.frame[f].black[c]);
        noise_a[f][c] = int'(desc.frame[f].noise_a[c]);
        noise_b[f][c] = int'(desc.frame[f].noise_b[c]);
      end
    end
  endfunction

  // stimulus and expected results
  tcn_tile_t     tile_queue                  [$];
  tcn_win_beat_t beat_queue                  [$];
  tcn_rect_t     rect_expect                 [$];
  tcn_px_beat_t  px_expect                   [$];
  tcn_stats_t    stats_expect                [$];

  int unsigned   errors = 0;
  int unsigned   seen_alt_clipped = 0;
  int unsigned   seen_ref_clipped = 0;
  int unsigned   seen_partial_weight = 0;
  int unsigned   seen_rejected = 0;
  int unsigned   seen_fallback = 0;
  int unsigned   seen_fallback_alternate = 0;
  int unsigned   px_checked = 0;
  int unsigned   rects_checked = 0;
  int unsigned   stats_checked = 0;
  int unsigned   win_gap_pct = 0;
  int unsigned   tile_gap_pct = 0;
  int unsigned   ready_pct = 100;
  int unsigned   tile_delay = 0;
  longint        rect_times                  [$];
  longint        cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    if (errors < 30) begin
      $display("ERROR @%0d: %s", cycle, message);
    end
  endtask

  // reference model
  function automatic longint recip(longint index);
    longint den;
    den = 513 + 2 * index;
    return ((64'sd1 << 26) + den) / (2 * den);
  endfunction

  function automatic int msb(longint value);
    int position;
    position = 0;
    while (value > 1) begin
      value = value >> 1;
      position++;
    end
    return position;
  endfunction

  function automatic longint scaled(int frame, int raw);
    return longint'(raw - int'(desc.pedestal)) * longint'(gain[frame]);
  endfunction

  function automatic bit clipped(int frame, int raw, int channel);
    return (raw + black[frame][channel] - int'(desc.pedestal)) > int'(desc.clip);
  endfunction

  // weight table, with the intermediate values that directed points aim at
  typedef struct {
    longint d;
    longint variance;
    int ev;
    int exponent;
    longint t;
    bit tie;
    int w;
  } weight_trace_t;

  function automatic weight_trace_t table_weight(longint diff9, longint mean9, longint a, longint b,
                                                 longint k);
    weight_trace_t trace;
    longint vm;
    longint r0;
    longint g;
    longint r;
    longint sd;
    longint dm;
    longint q;
    longint carry;
    longint qm;
    longint p1;
    longint p2;
    longint half;
    trace = '{default: 0};
    trace.d = (diff9 < 0) ? -diff9 : diff9;
    trace.variance = ((9 * a * ((mean9 > 0) ? mean9 : 0)) >> 8) + 20736 * b;
    if (trace.variance < 20736) trace.variance = 20736;
    trace.ev = msb(trace.variance);
    if (trace.ev >= 15) vm = trace.variance >> (trace.ev - 15);
    else vm = trace.variance << (15 - trace.ev);
    r0 = recip((vm >> 7) & 255);
    g  = (64'sd1 << 31) - vm * r0;
    r  = r0 + ((r0 * g) >>> 31);
    if (trace.d == 0) begin
      trace.w = 256;
      return trace;
    end
    sd = msb(trace.d) - 15;
    dm = (sd >= 0) ? (trace.d >> sd) : (trace.d << (-sd));
    q = dm * dm;
    carry = (q >> 31) & 1;
    qm = q >> (15 + carry);
    p1 = (qm * r) >> 16;
    p2 = p1 * k;
    trace.exponent = int'(2 * sd + carry - trace.ev + 11);
    if (trace.exponent >= 0) begin
      trace.t = p2 << trace.exponent;
    end else begin
      half = 64'sd1 << (-trace.exponent - 1);
      trace.t = (p2 + half) >> (-trace.exponent);
      trace.tie = ((p2 & (2 * half - 1)) == half);
    end
    trace.w = (trace.t < 256) ? int'(256 - trace.t) : 0;
    return trace;
  endfunction

  function automatic longint noise_weight(int frame, int wy, int wx, int channel);
    longint diff9;
    longint mean9;
    weight_trace_t trace;
    int r;
    r = desc.ref_index;
    diff9 = 0;
    mean9 = 0;
    for (int a = -2; a <= 2; a += 2) begin
      for (int b = -2; b <= 2; b += 2) begin
        diff9 += scaled(frame, window_px[frame][wy+a][wx+b]) - scaled(r, window_px[r][wy+a][wx+b]);
        mean9 += scaled(r, window_px[r][wy+a][wx+b]);
      end
    end
    trace = table_weight(
        diff9,
        mean9,
        longint'(noise_a[frame][channel]),
        longint'(noise_b[frame][channel]),
        longint'(desc.k)
    );
    return longint'(trace.w);
  endfunction

  function automatic int fallback_frame();
    int best;
    best = desc.ref_index;
    for (int f = 0; f < int'(desc.frames); f++) begin
      if (gain[f] > gain[best]) best = f;
    end
    return best;
  endfunction

  // expected output, weight sum and alternate weights of one tile pixel
  task automatic model_pixel(input int ty, input int tx, output longint value, output longint wsum,
                             output longint alt_weight[MAX_ALTS], output bit ref_clip);
    int wy;
    int wx;
    int channel;
    int r;
    int slot;
    longint sum;
    longint w;
    bit alt_clip;
    wy = ty + 2;
    wx = tx + 2;
    channel = 2 * (ty % 2) + (tx % 2);
    r = desc.ref_index;
    ref_clip = clipped(r, window_px[r][wy][wx], channel);
    wsum = ref_clip ? 0 : 256;
    sum = wsum * scaled(r, window_px[r][wy][wx]);
    slot = 0;
    for (int s = 0; s < MAX_ALTS; s++) alt_weight[s] = 0;
    for (int f = 0; f < int'(desc.frames); f++) begin
      if (f == r) continue;
      alt_clip = clipped(f, window_px[f][wy][wx], channel);
      if (alt_clip) w = 0;
      else if (ref_clip) w = 256;
      else w = noise_weight(f, wy, wx, channel);
      if (alt_clip && !ref_clip) seen_alt_clipped++;
      if (ref_clip && !alt_clip) seen_ref_clipped++;
      if (!alt_clip && !ref_clip && w > 0 && w < 256) seen_partial_weight++;
      if (!alt_clip && !ref_clip && w == 0) seen_rejected++;
      alt_weight[slot] = w;
      slot++;
      wsum += w;
      sum += w * scaled(f, window_px[f][wy][wx]);
    end
    if (wsum == 0) begin
      seen_fallback++;
      if (fallback_frame() != r) seen_fallback_alternate++;
      value = (scaled(fallback_frame(), window_px[fallback_frame()][wy][wx]) + 8) >>> 4;
      if (value < 0) value = 0;
      if (value > OutMax) value = OutMax;
    end else if (sum <= 0) begin
      value = 0;
    end else begin
      value = (sum + 8 * wsum) / (16 * wsum);
      if (value > OutMax) value = OutMax;
    end
  endtask

  // window contents
  typedef enum int {
    SceneMatched,
    SceneNoisy,
    SceneRandom,
    SceneBright,
    SceneFlat
  } scene_e;

  function automatic int clamp_raw(longint value);
    if (value < 0) return 0;
    if (value > 4095) return 4095;
    return int'(value);
  endfunction

  function automatic int noise(int amplitude);
    if (amplitude == 0) return 0;
    return int'($urandom() % (2 * amplitude + 1)) - amplitude;
  endfunction

  task automatic fill_windows(scene_e scene, int level_max, int amplitude);
    int radiance;
    int base;
    base = int'($urandom() % (level_max + 1));
    for (int y = 0; y < Win; y++) begin
      for (int x = 0; x < Win; x++) begin
        radiance = base + noise(level_max / 8);
        if (radiance < 0) radiance = 0;
        for (int f = 0; f < int'(desc.frames); f++) begin
          case (scene)
            SceneRandom: window_px[f][y][x] = int'($urandom() % 4096);
            SceneFlat:   window_px[f][y][x] = clamp_raw(desc.pedestal + radiance);
            default: begin
              window_px[f][y][x] = clamp_raw(longint'(desc.pedestal) + (longint'(radiance) * 256) /
                                             gain[f] + noise(amplitude));
            end
          endcase
        end
      end
    end
  endtask

  // queue the header, windows and expected results of one tile
  task automatic add_tile(int index, int col, int row, int width, int height, bit last);
    tcn_tile_t header;
    tcn_rect_t expect_rect;
    tcn_px_beat_t beat;
    tcn_stats_t record;
    tcn_win_beat_t window_beat;
    longint value;
    longint wsum;
    longint alt_weight[MAX_ALTS];
    longint weight_total[MAX_ALTS];
    bit ref_clip;
    int clip_count;
    int slot;

    header = '0;
    header.index = TILE_INDEX_W'(index);
    header.col = TILE_COL_W'(col);
    header.row = TILE_ROW_W'(row);
    header.width = TILE_DIM_W'(width);
    header.height = TILE_DIM_W'(height);
    header.last = last;
    for (int f = 0; f < MAX_FRAMES; f++) begin
      header.vec[f].dx = VEC_W'($urandom());
      header.vec[f].dy = VEC_W'($urandom());
    end
    tile_queue.push_back(header);

    // reference first, then alternates ascending
    for (int n = 0; n < int'(desc.frames); n++) begin
      int f;
      if (n == 0) f = desc.ref_index;
      else f = (n - 1 < int'(desc.ref_index)) ? n - 1 : n;
      for (int y = 0; y < Win; y++) begin
        for (int b = 0; b < WIN_BEATS_PER_ROW; b++) begin
          window_beat = '0;
          window_beat.frame = FRAME_W'(f);
          for (int p = 0; p < WIN_PX_PER_BEAT; p++) begin
            int x;
            x = 8 * b + p;
            window_beat.px[p] = (x < Win) ? PIX_W'(window_px[f][y][x]) : '0;
          end
          window_beat.last = (y == Win - 1) && (b == WIN_BEATS_PER_ROW - 1);
          beat_queue.push_back(window_beat);
        end
      end
    end

    expect_rect = '0;
    expect_rect.x = WIDTH_W'(32 * col);
    expect_rect.y = HEIGHT_W'(32 * row);
    expect_rect.width = RECT_DIM_W'(width);
    expect_rect.height = RECT_DIM_W'(height);
    expect_rect.last = last;
    rect_expect.push_back(expect_rect);

    clip_count = 0;
    for (int s = 0; s < MAX_ALTS; s++) weight_total[s] = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x += 2) begin
        beat = '0;
        for (int l = 0; l < 2; l++) begin
          model_pixel(y, x + l, value, wsum, alt_weight, ref_clip);
          beat.px[l]   = OUT_W'(value);
          beat.wsum[l] = WSUM_W'(wsum);
          clip_count += ref_clip;
          for (int s = 0; s < MAX_ALTS; s++) weight_total[s] += alt_weight[s];
        end
        beat.last = (y == height - 1) && (x == width - 2);
        px_expect.push_back(beat);
      end
    end

    if (desc.en.stats) begin
      record = '0;
      record.index = header.index;
      record.col = header.col;
      record.row = header.row;
      record.last = last;
      record.ref_clipped = CLIP_COUNT_W'(clip_count);
      slot = 0;
      for (int f = 0; f < int'(desc.frames); f++) begin
        if (f == int'(desc.ref_index)) continue;
        record.mean_weight[slot] = WEIGHT_W'(weight_total[slot] / (width * height));
        record.vec[slot] = header.vec[f];
        slot++;
      end
      stats_expect.push_back(record);
    end
  endtask

  // the model runs in one process, so Verilator generates its code once and
  // not at every call site
  typedef enum int {
    OpFill,
    OpTile,
    OpReference
  } op_e;

  typedef struct {
    op_e op;
    int  arg[6];
  } request_t;

  request_t requests[$];
  int reference_mismatches;

  task automatic request(op_e op, int arg0 = 0, int arg1 = 0, int arg2 = 0, int arg3 = 0,
                         int arg4 = 0, int arg5 = 0);
    request_t entry;
    entry.op  = op;
    entry.arg = '{arg0, arg1, arg2, arg3, arg4, arg5};
    requests.push_back(entry);
    wait (requests.size() == 0);
  endtask

  initial begin
    request_t entry;
    forever begin
      wait (requests.size() != 0);
      entry = requests[0];
      case (entry.op)
        OpFill: fill_windows(scene_e'(entry.arg[0]), entry.arg[1], entry.arg[2]);
        OpTile:
        add_tile(entry.arg[0], entry.arg[1], entry.arg[2], entry.arg[3], entry.arg[4],
                 entry.arg[5] != 0);
        default: begin
          longint value;
          longint wsum;
          longint alt_weight[MAX_ALTS];
          longint direct;
          bit ref_clip;
          int r;
          r = desc.ref_index;
          for (int y = 0; y < 32; y++) begin
            for (int x = 0; x < 32; x++) begin
              model_pixel(y, x, value, wsum, alt_weight, ref_clip);
              direct = 16 * (window_px[r][y+2][x+2] - int'(desc.pedestal));
              if (direct < 0) direct = 0;
              if (value != direct || wsum != 256) reference_mismatches++;
            end
          end
        end
      endcase
      void'(requests.pop_front());
    end
  end

  // job descriptor
  task automatic make_job(int frames, tcn_mode_e mode, bit stats_on);
    desc = '0;
    desc.mode = mode;
    desc.frames = COUNT_W'(frames);
    desc.ref_index = FRAME_W'($urandom() % frames);
    desc.en.stats = stats_on;
    desc.k = K_W'(8 + $urandom() % 120);
    desc.pedestal = PIX_W'($urandom() % 128);
    desc.clip = PIX_W'(4095);
    for (int f = 0; f < MAX_FRAMES; f++) begin
      desc.frame[f].gain = (mode == MODE_BURST) ? GAIN_W'(256) : GAIN_W'(64 + $urandom() % 1024);
      for (int c = 0; c < CHANNELS; c++) begin
        desc.frame[f].black[c]   = PIX_W'(desc.pedestal + $urandom() % 64);
        desc.frame[f].noise_a[c] = NOISE_W'($urandom() % 4096);
        desc.frame[f].noise_b[c] = NOISE_W'($urandom() % 2048);
      end
    end
  endtask

  task automatic start_job();
    copy_settings();
    @(negedge clk);
    job = '0;
    job.desc = desc;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // drivers
  logic tile_ready_seen;
  logic win_ready_seen;

  initial begin
    forever begin
      @(negedge clk);
      if (tile_valid && tile_ready_seen) begin
        tile_valid = 1'b0;
      end
      if (!tile_valid && tile_queue.size() != 0 && ($urandom() % 100) >= tile_gap_pct) begin
        repeat (tile_delay) @(negedge clk);
        tile_beat  = tile_queue.pop_front();
        tile_valid = 1'b1;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (win_valid && win_ready_seen) begin
        win_valid = 1'b0;
      end
      if (!win_valid && beat_queue.size() != 0 && ($urandom() % 100) >= win_gap_pct) begin
        win_beat  = beat_queue.pop_front();
        win_valid = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    tile_ready_seen <= tile_ready;
    win_ready_seen  <= win_ready;
  end

  initial begin
    forever begin
      @(negedge clk);
      rect_ready  = ($urandom() % 100) < ready_pct;
      px_ready    = ($urandom() % 100) < ready_pct;
      stats_ready = ($urandom() % 100) < ready_pct;
    end
  end

  // monitors
  always @(posedge clk) begin
    if (rst_n && !flush && rect_valid && rect_ready) begin
      rect_times.push_back(cycle);
      if (rect_expect.size() == 0) begin
        fail("unexpected rectangle");
      end else begin
        tcn_rect_t want;
        want = rect_expect.pop_front();
        rects_checked++;
        if (rect !== want) begin
          fail($sformatf("rectangle %p, expected %p", rect, want));
        end
      end
    end
    if (rst_n && !flush && px_valid && px_ready) begin
      if (px_expect.size() == 0) begin
        fail("unexpected pixel beat");
      end else begin
        tcn_px_beat_t want;
        want = px_expect.pop_front();
        px_checked++;
        if (px !== want) begin
          fail($sformatf(
               "pixels %0d/%0d w %0d/%0d last %0d, expected %0d/%0d w %0d/%0d last %0d",
               px.px[0],
               px.px[1],
               px.wsum[0],
               px.wsum[1],
               px.last,
               want.px[0],
               want.px[1],
               want.wsum[0],
               want.wsum[1],
               want.last
               ));
        end
      end
    end
    if (rst_n && !flush && stats_valid && stats_ready) begin
      if (stats_expect.size() == 0) begin
        fail("unexpected statistics record");
      end else begin
        tcn_stats_t want;
        want = stats_expect.pop_front();
        stats_checked++;
        if (stats !== want) begin
          fail($sformatf(
               "statistics of tile %0d: clipped %0d weights %p, expected %0d %p",
               stats.index,
               stats.ref_clipped,
               stats.mean_weight,
               want.ref_clipped,
               want.mean_weight
               ));
        end
      end
    end
  end

  task automatic wait_done(int limit);
    int waited;
    waited = 0;
    while ((rect_expect.size() != 0 || px_expect.size() != 0 || stats_expect.size() != 0 ||
            !idle) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "timeout: %0d rectangles, %0d beats, %0d records outstanding",
           rect_expect.size(),
           px_expect.size(),
           stats_expect.size()
           ));
      rect_expect.delete();
      px_expect.delete();
      stats_expect.delete();
    end
    repeat (4) @(posedge clk);
  endtask

  // a job of random tiles
  task automatic run_job(string name, int frames, tcn_mode_e mode, int tiles, int partial,
                         bit stats_on, scene_e scene, int amplitude, int clip_case);
    int cols;
    int start_errors;
    start_errors = errors;
    make_job(frames, mode, stats_on);
    case (clip_case)
      // alternates clipped, long alternates and a short reference
      1: begin
        desc.clip = PIX_W'(3000);
        if (mode != MODE_BURST)
          for (int f = 0; f < frames; f++) begin
            desc.frame[f].gain = (f == desc.ref_index) ? GAIN_W'(1024) : GAIN_W'(128 + $urandom() % 256);
          end
      end
      // reference clipped, long reference and short alternates
      2: begin
        desc.clip = PIX_W'(3000);
        if (mode != MODE_BURST)
          for (int f = 0; f < frames; f++) begin
            desc.frame[f].gain = (f == desc.ref_index) ? GAIN_W'(128) : GAIN_W'(256 + $urandom() % 1024);
          end
      end
      // everything clipped, mixed gains
      3: begin
        desc.clip = PIX_W'(200 + $urandom() % 200);
      end
      // everything clipped, the largest gain shared by several frames
      4: begin
        desc.clip = PIX_W'(200 + $urandom() % 200);
        for (int f = 0; f < frames; f++) begin
          desc.frame[f].gain = ($urandom() % 2 == 0) ? GAIN_W'(512) : GAIN_W'(256 + $urandom() % 256);
        end
        desc.frame[$urandom()%frames].gain = GAIN_W'(512);
        desc.frame[$urandom()%frames].gain = GAIN_W'(512);
      end
      default: ;
    endcase
    start_job();
    cols = 2 + $urandom() % 3;
    for (int t = 0; t < tiles; t++) begin
      int width;
      int height;
      width  = 32;
      height = 32;
      if (partial) begin
        width  = 2 * (1 + $urandom() % 16);
        height = 2 * (1 + $urandom() % 16);
        if (partial == 2 || $urandom() % 3 == 0) begin
          width  = 2;
          height = 2;
        end
        // every width in turn, so each pair offset ends a row
        if (partial == 3) begin
          width = 2 * (1 + t % 16);
        end
      end
      request(OpFill, scene, (clip_case == 3) ? 3000 : 2500, amplitude);
      request(OpTile, t, t % cols, t / cols, width, height, t == tiles - 1);
    end
    wait_done(400000);
    $display("%-28s frames %0d ref %0d tiles %0d: %0s", name, frames, desc.ref_index, tiles,
             (errors == start_errors) ? "ok" : "FAILED");
  endtask

  // rejected alternates return the reference
  task automatic run_rejected(int frames);
    int start_errors;
    int r;
    start_errors = errors;
    reference_mismatches = 0;
    make_job(frames, MODE_BURST, 1'b1);
    desc.k = K_W'(255);
    for (int f = 0; f < MAX_FRAMES; f++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        desc.frame[f].noise_a[c] = '0;
        desc.frame[f].noise_b[c] = NOISE_W'(1);
        desc.frame[f].black[c]   = desc.pedestal;
      end
    end
    start_job();
    r = desc.ref_index;
    for (int t = 0; t < 3; t++) begin
      for (int y = 0; y < Win; y++) begin
        for (int x = 0; x < Win; x++) begin
          window_px[r][y][x] = int'($urandom() % 2048);
          for (int f = 0; f < frames; f++) begin
            if (f != r) window_px[f][y][x] = 2048 + int'($urandom() % 2048);
          end
        end
      end
      // the model itself must return the reference here
      request(OpReference);
      request(OpTile, t, t, 0, 32, 32, t == 2);
    end
    if (reference_mismatches != 0) begin
      fail($sformatf("model does not return the reference at %0d pixels", reference_mismatches));
    end
    wait_done(400000);
    $display("%-28s frames %0d ref %0d tiles 3: %0s", "rejected alternates", frames, r,
             (errors == start_errors) ? "ok" : "FAILED");
  endtask

  // back-to-back full tiles without stalls
  task automatic run_throughput(int frames);
    int tiles;
    longint period;
    longint limit;
    tiles = 6;
    win_gap_pct = 0;
    tile_gap_pct = 0;
    ready_pct = 100;
    rect_times.delete();
    make_job(frames, MODE_BRACKET, 1'b1);
    start_job();
    for (int t = 0; t < tiles; t++) begin
      request(OpFill, SceneNoisy, 2500, 40);
      request(OpTile, t, t, 0, 32, 32, t == tiles - 1);
    end
    wait_done(400000);
    period = (rect_times[tiles-1] - rect_times[1]) / (tiles - 2);
    limit  = (frames - 1) * 512 + 4;
    $display("%-28s frames %0d: %0d cycles per tile, limit %0d", "throughput", frames, period,
             limit);
    if (period > limit || period < (frames - 1) * 512) begin
      fail($sformatf(
           "tile period %0d cycles, expected %0d plus at most 4", period, (frames - 1) * 512));
    end
  endtask

  // row lengths inside a pass, where the windows are loaded and only the fetch can stall
  longint row_start_cycle = -1;
  int     row_start_pass = 0;
  int     row_extra_max = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_pass.issue && (u_dut.u_pass.pair_q == '0)) begin
      if (row_start_cycle >= 0 && u_dut.u_pass.row_q != '0 &&
          int'(u_dut.u_pass.pass_q) == row_start_pass) begin
        int extra;
        extra = int'(cycle - row_start_cycle) - int'(u_dut.u_pass.tile_width >> 1);
        if (extra > row_extra_max) row_extra_max = extra;
      end
      row_start_cycle <= cycle;
      row_start_pass  <= int'(u_dut.u_pass.pass_q);
    end
  end

  // a row of one pair takes two cycles, wider rows one cycle a pair
  task automatic run_narrow(int frames, int width);
    int tiles;
    int start_errors;
    tiles = 6;
    start_errors = errors;
    win_gap_pct = 0;
    tile_gap_pct = 0;
    ready_pct = 100;
    row_extra_max = 0;
    make_job(frames, MODE_BRACKET, 1'b1);
    start_job();
    for (int t = 0; t < tiles; t++) begin
      request(OpFill, SceneNoisy, 2500, 40);
      request(OpTile, t, t, 0, width, 32, t == tiles - 1);
    end
    wait_done(400000);
    if (row_extra_max > ((width == 2) ? NarrowRowExtra : 0)) begin
      fail($sformatf("rows of %0d pairs take %0d cycles more", width / 2, row_extra_max));
    end
    $display("%-28s frames %0d width %0d: %0d extra cycles per row: %0s", "narrow tiles", frames,
             width, row_extra_max, (errors == start_errors) ? "ok" : "FAILED");
  endtask

  // flush in the middle of a tile, then a clean job
  task automatic run_flush(int delay);
    make_job(3, MODE_BRACKET, 1'b1);
    start_job();
    request(OpFill, SceneNoisy, 2000, 30);
    request(OpTile, 0, 0, 0, 32, 32, 1'b0);
    request(OpFill, SceneNoisy, 2000, 30);
    request(OpTile, 1, 1, 0, 32, 32, 1'b1);
    repeat (delay) @(posedge clk);
    @(negedge clk);
    tile_queue.delete();
    beat_queue.delete();
    tile_valid = 1'b0;
    win_valid = 1'b0;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    rect_expect.delete();
    px_expect.delete();
    stats_expect.delete();
    @(posedge clk);
    if (!idle) fail("not idle after flush");
    $display("%-28s after %0d cycles: %0s", "flush", delay, idle ? "ok" : "FAILED");
  endtask

  // weight points on the pipeline alone
  typedef struct {
    int weight;
    bit ref_clipped;
    longint diff9;
    longint mean9;
  } point_expect_t;

  point_expect_t point_queue[$];
  int unsigned points_checked = 0;
  int unsigned points_partial = 0;

  always @(posedge clk) begin
    if (rst_n && point_out_valid) begin
      if (point_queue.size() == 0) begin
        fail("unexpected weight point");
      end else begin
        point_expect_t want;
        want = point_queue.pop_front();
        points_checked++;
        if (want.weight > 0 && want.weight < 256) points_partial++;
        if (point_weight != WEIGHT_W'(want.weight) || point_ref_clipped != want.ref_clipped) begin
          fail($sformatf(
               "weight point D9 %0d M9 %0d: weight %0d clipped %0d, expected %0d %0d",
               want.diff9,
               want.mean9,
               point_weight,
               point_ref_clipped,
               want.weight,
               want.ref_clipped
               ));
        end
      end
    end
  end

  function automatic int point_gain(int frame);
    return point_burst ? 256 : int'(point_desc.frame[frame].gain);
  endfunction

  // expected weight of the taps on the inputs, with the clip rules
  function automatic point_expect_t point_model(output weight_trace_t trace);
    point_expect_t want;
    int r;
    int f;
    int c;
    bit alt_clip;
    r = point_desc.ref_index;
    f = point_frame;
    c = point_channel;
    want.diff9 = 0;
    want.mean9 = 0;
    for (int t = 0; t < 9; t++) begin
      longint ref_value;
      longint alt_value;
      ref_value = longint'(int'(point_ref_taps[t]) - int'(point_desc.pedestal)) * point_gain(r);
      alt_value = longint'(int'(point_alt_taps[t]) - int'(point_desc.pedestal)) * point_gain(f);
      want.diff9 += alt_value - ref_value;
      want.mean9 += ref_value;
    end
    trace = table_weight(
        want.diff9,
        want.mean9,
        longint'(point_desc.frame[f].noise_a[c]),
        longint'(point_desc.frame[f].noise_b[c]),
        longint'(point_desc.k)
    );
    want.ref_clipped = (int'(point_ref_taps[4]) + int'(point_desc.frame[r].black[c]) -
                        int'(point_desc.pedestal)) > int'(point_desc.clip);
    alt_clip = (int'(point_alt_taps[4]) + int'(point_desc.frame[f].black[c]) -
                int'(point_desc.pedestal)) > int'(point_desc.clip);
    if (alt_clip) want.weight = 0;
    else if (want.ref_clipped) want.weight = 256;
    else want.weight = trace.w;
    return want;
  endfunction

  // one valid cycle with the current inputs
  task automatic point_issue();
    weight_trace_t trace;
    point_queue.push_back(point_model(trace));
    point_valid = 1'b1;
    @(negedge clk);
    point_valid = 1'b0;
  endtask

  task automatic point_drain();
    repeat (tcn_merge_pkg::WEIGHT_LATENCY + 4) @(negedge clk);
    if (point_queue.size() != 0) fail("weight points outstanding");
  endtask

  // spread a sum of s - PEDESTAL over the nine taps
  function automatic tcn_merge_pkg::tcn_taps_t spread(int pedestal, longint sum);
    tcn_merge_pkg::tcn_taps_t taps;
    longint share;
    for (int t = 0; t < 9; t++) begin
      if (sum >= 0) share = (sum > 4095 - pedestal) ? 4095 - pedestal : sum;
      else share = (sum < -pedestal) ? -pedestal : sum;
      taps[t] = PIX_W'(pedestal + share);
      sum -= share;
    end
    if (sum != 0) $fatal(1, "tap sum out of range");
    return taps;
  endfunction

  task automatic point_desc_plain(int pedestal, int k);
    point_desc = '0;
    point_desc.pedestal = PIX_W'(pedestal);
    point_desc.clip = PIX_W'(4095);
    point_desc.k = K_W'(k);
    for (int f = 0; f < MAX_FRAMES; f++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        point_desc.frame[f].black[c] = PIX_W'(pedestal);
      end
    end
  endtask

  localparam longint NineSumMax = 64'sd9 * 4095 * 4095;

  string point_name;
  weight_trace_t point_trace;
  point_expect_t point_want;
  int point_count = 0;
  bit [2:0] point_ties = '0;

  // one directed point from the sums of s - PEDESTAL over the taps of each frame
  task automatic weight_point(string name, int pedestal, int ref_gain, int alt_gain,
                              longint ref_sum, longint alt_sum, int noise_a, int noise_b, int k);
    point_name = name;
    point_desc_plain(pedestal, k);
    point_desc.ref_index = FRAME_W'(point_count % MAX_FRAMES);
    point_frame = FRAME_W'((point_count + 3) % MAX_FRAMES);
    point_channel = 2'(point_count);
    point_burst = 1'b0;
    point_desc.frame[point_desc.ref_index].gain = GAIN_W'(ref_gain);
    point_desc.frame[point_frame].gain = GAIN_W'(alt_gain);
    point_desc.frame[point_frame].noise_a[point_channel] = NOISE_W'(noise_a);
    point_desc.frame[point_frame].noise_b[point_channel] = NOISE_W'(noise_b);
    point_ref_taps = spread(pedestal, ref_sum);
    point_alt_taps = spread(pedestal, alt_sum);
    point_want = point_model(point_trace);
    if (point_trace.tie && point_trace.t >= 255 && point_trace.t <= 257) begin
      point_ties[point_trace.t-255] = 1'b1;
    end
    point_count++;
    point_issue();
    point_drain();
    $display("%-28s D9 %0d M9 %0d E %0d t %0d: weight %0d", name, point_want.diff9,
             point_want.mean9, point_trace.exponent, point_trace.t, point_want.weight);
  endtask

  // the model itself must reach what the point aims at
  task automatic aim(bit reached);
    if (!reached) begin
      fail($sformatf(
           "point %s reaches d %0d V %0d ev %0d E %0d t %0d",
           point_name,
           point_trace.d,
           point_trace.variance,
           point_trace.ev,
           point_trace.exponent,
           point_trace.t
           ));
    end
  endtask

  task automatic run_weight_points();
    int start_errors;
    start_errors = errors;
    point_ties   = '0;
    point_count  = 0;

    weight_point("d = 0", 64, 300, 300, 5000, 5000, 1000, 10, 100);
    aim(point_trace.d == 0 && point_want.weight == 256);
    weight_point("d = 1", 64, 256, 257, 1, 1, 0, 1, 255);
    aim(point_trace.d == 1 && point_trace.variance == 20736 && point_trace.exponent == -33);
    weight_point("d largest, M9 negative", 4095, 4095, 4095, -9 * 4095, 0, 65535, 65535, 255);
    aim(point_trace.d == NineSumMax && point_want.mean9 < 0);
    aim(point_trace.variance == 20736 * 65535);

    // a scaled value lies within +/-4095 * 4095, so d stays below 9 * 2^24 and E reaches 21
    // at most, short of the 24 that bounds the table's range
    weight_point("d largest, E largest, K = 0", 0, 4095, 4095, 0, 9 * 4095, 0, 0, 0);
    aim(point_trace.d == NineSumMax && point_trace.exponent == 21 && point_trace.t == 0);
    weight_point("d largest, E largest, K = 1", 0, 4095, 4095, 0, 9 * 4095, 0, 1, 1);
    aim(point_trace.d == NineSumMax && point_trace.exponent == 21 && point_want.weight == 0);

    weight_point("V floored", 2048, 256, 256, 100, 105, 5, 0, 16);
    aim(point_trace.variance == 20736 && point_want.mean9 == 25600 && point_trace.t == 79);
    weight_point("V at the floor from A", 2048, 256, 256, 9, 14, 256, 0, 16);
    aim(point_trace.variance == 20736 && point_want.mean9 == 2304 && point_trace.t == 79);
    weight_point("V at the floor from B", 2048, 256, 256, 9, 14, 0, 1, 16);
    aim(point_trace.variance == 20736 && point_trace.t == 79);
    weight_point("V largest", 0, 4095, 4095, 9 * 4095, 9 * 4095 - 1, 65535, 65535, 255);
    aim(point_want.mean9 == NineSumMax && point_trace.ev == 38);
    weight_point("E smallest", 0, 4095, 4094, 36845, 36854, 65535, 65535, 255);
    aim(point_trace.d == 1 && point_trace.exponent == -57);

    weight_point("t = 255, a tie", 2048, 1, 1, 0, 6078, 0, 7, 16);
    aim(point_trace.t == 255 && point_trace.tie && point_want.weight == 1);
    weight_point("t = 256, a tie", 2048, 1, 1, 0, 6090, 0, 7, 16);
    aim(point_trace.t == 256 && point_trace.tie && point_want.weight == 0);
    weight_point("t = 257, a tie", 2048, 1, 1, 0, 5157, 0, 5, 16);
    aim(point_trace.t == 257 && point_trace.tie && point_want.weight == 0);
    weight_point("t = 255 from 255.25", 2048, 1, 1, 0, 815, 0, 2, 255);
    aim(point_trace.t == 255 && !point_trace.tie && point_want.weight == 1);

    weight_point("K = 0", 2048, 256, 256, 500, 900, 300, 20, 0);
    aim(point_trace.d != 0 && point_want.weight == 256);
    weight_point("K = 255", 2048, 256, 256, 500, 520, 300, 20, 255);
    aim(point_want.weight > 0 && point_want.weight < 256);

    if (point_ties != 3'b111) fail("a tie at t = 255, 256 or 257 was not reached");
    $display("%-28s %0d points: %0s", "directed weight points", point_count,
             (errors == start_errors) ? "ok" : "FAILED");
  endtask

  // random points, a few batches of one descriptor each, with gaps between points
  task automatic run_weight_random(int batches, int per_batch);
    int start_errors;
    int partial_start;
    start_errors  = errors;
    partial_start = points_partial;
    for (int n = 0; n < batches; n++) begin
      point_desc = '0;
      point_burst = ($urandom() % 4 == 0);
      point_desc.pedestal = PIX_W'(($urandom() % 2) ? $urandom() % 256 : $urandom() % 4096);
      point_desc.clip = PIX_W'(($urandom() % 4 == 0) ? 2000 + $urandom() % 2096 : 4095);
      case ($urandom() % 4)
        0: point_desc.k = '0;
        1: point_desc.k = '1;
        default: point_desc.k = K_W'($urandom());
      endcase
      point_desc.ref_index = FRAME_W'($urandom());
      for (int f = 0; f < MAX_FRAMES; f++) begin
        case ($urandom() % 4)
          0: point_desc.frame[f].gain = GAIN_W'(256);
          1: point_desc.frame[f].gain = GAIN_W'(1 + $urandom() % 64);
          2: point_desc.frame[f].gain = GAIN_W'(4032 + $urandom() % 64);
          default: point_desc.frame[f].gain = GAIN_W'(1 + $urandom() % 4095);
        endcase
        for (int c = 0; c < CHANNELS; c++) begin
          point_desc.frame[f].black[c] = PIX_W'($urandom() % 4096);
          case ($urandom() % 4)
            0: point_desc.frame[f].noise_a[c] = '0;
            1: point_desc.frame[f].noise_a[c] = '1;
            default: point_desc.frame[f].noise_a[c] = NOISE_W'($urandom());
          endcase
          case ($urandom() % 4)
            0: point_desc.frame[f].noise_b[c] = NOISE_W'($urandom() % 2);
            1: point_desc.frame[f].noise_b[c] = '1;
            2: point_desc.frame[f].noise_b[c] = NOISE_W'($urandom() % 64);
            default: point_desc.frame[f].noise_b[c] = NOISE_W'($urandom());
          endcase
        end
      end
      for (int i = 0; i < per_batch; i++) begin
        int r;
        int f;
        int spread_amount;
        r = point_desc.ref_index;
        f = int'($urandom() % MAX_FRAMES);
        point_frame = FRAME_W'(f);
        point_channel = 2'($urandom());
        spread_amount = 1 << ($urandom() % 13);
        // alternates near the reference radiance, or anywhere
        for (int t = 0; t < 9; t++) begin
          longint radiance;
          longint alt_raw;
          point_ref_taps[t] = PIX_W'($urandom());
          radiance = longint'(int'(point_ref_taps[t]) - int'(point_desc.pedestal)) * point_gain(r);
          if ($urandom() % 4 == 0) begin
            alt_raw = $urandom() % 4096;
          end else begin
            alt_raw = longint'(point_desc.pedestal) + radiance / point_gain(f) +
                longint'($urandom() % (2 * spread_amount + 1)) - spread_amount;
          end
          point_alt_taps[t] = PIX_W'((alt_raw < 0) ? 0 : (alt_raw > 4095) ? 4095 : alt_raw);
        end
        point_issue();
        repeat ($urandom() % 3) @(negedge clk);
      end
      point_drain();
    end
    if (points_partial == partial_start) fail("no random point got a partial weight");
    $display("%-28s %0d points, %0d partial: %0s", "random weight points", batches * per_batch,
             points_partial - partial_start, (errors == start_errors) ? "ok" : "FAILED");
  endtask

  // job list
  typedef struct {
    string name;
    int frames;
    tcn_mode_e mode;
    int tiles;
    int partial;
    bit stats;
    scene_e scene;
    int amplitude;
    int clip_case;
    int win_gap;
    int tile_gap;
    int ready;
  } job_case_t;

  job_case_t jobs[] = '{
      '{"matched, no clipping", 2, MODE_BRACKET, 3, 0, 1, SceneMatched, 4, 0, 20, 50, 70},
      '{"noisy, no clipping", 4, MODE_BRACKET, 3, 0, 1, SceneNoisy, 60, 0, 20, 50, 70},
      '{"random, eight frames", 8, MODE_BRACKET, 2, 0, 1, SceneRandom, 0, 0, 20, 50, 70},
      '{"burst, noisy", 5, MODE_BURST, 3, 0, 1, SceneNoisy, 25, 0, 20, 50, 70},
      '{"alternate clipped", 3, MODE_BRACKET, 3, 0, 1, SceneNoisy, 30, 1, 20, 50, 70},
      '{"reference clipped", 4, MODE_BRACKET, 3, 0, 1, SceneNoisy, 30, 2, 20, 50, 70},
      '{"all clipped, mixed gains", 6, MODE_BRACKET, 3, 0, 1, SceneBright, 20, 3, 20, 50, 70},
      '{"all clipped, burst", 4, MODE_BURST, 2, 0, 1, SceneBright, 20, 3, 20, 50, 70},
      '{"all clipped, gains tied", 5, MODE_BRACKET, 2, 0, 1, SceneBright, 20, 4, 20, 50, 70},
      '{"all clipped, gains tied", 4, MODE_BRACKET, 2, 0, 1, SceneBright, 20, 4, 20, 50, 70},
      '{"all clipped, gains tied", 6, MODE_BRACKET, 2, 1, 1, SceneBright, 20, 4, 20, 50, 70},
      '{"all clipped, flat", 3, MODE_VIDEO, 2, 0, 1, SceneFlat, 0, 3, 20, 50, 70},
      '{"rejected alternates", 4, MODE_BURST, 3, 0, 1, SceneRandom, 0, 0, 20, 50, 70},
      '{"rejected alternates", 2, MODE_BURST, 3, 0, 1, SceneRandom, 0, 0, 20, 50, 70},
      '{"partial tiles", 3, MODE_BRACKET, 12, 1, 1, SceneNoisy, 40, 0, 20, 50, 70},
      '{"partial tiles, clipped", 2, MODE_BRACKET, 12, 1, 1, SceneNoisy, 40, 2, 20, 50, 70},
      '{"partial tiles, no stats", 7, MODE_BRACKET, 8, 1, 0, SceneMatched, 10, 1, 20, 50, 70},
      '{"partial tiles, no stalls", 4, MODE_BRACKET, 16, 1, 1, SceneNoisy, 40, 0, 0, 0, 100},
      '{"partial tiles, backpressure", 3, MODE_BRACKET, 16, 1, 1, SceneNoisy, 40, 2, 0, 0, 30},
      '{"partial tiles, burst", 5, MODE_BURST, 10, 1, 1, SceneNoisy, 40, 1, 5, 5, 50},
      '{"every tile width", 3, MODE_BRACKET, 32, 3, 1, SceneNoisy, 40, 0, 10, 10, 90},
      '{"every tile width, no stalls", 2, MODE_BRACKET, 16, 3, 1, SceneNoisy, 40, 2, 0, 0, 100},
      '{"2x2 tiles, preloaded windows", 4, MODE_BRACKET, 6, 2, 1, SceneNoisy, 40, 0, 0, 0, 100},
      '{"2x2 tiles, preloaded, clipped", 3, MODE_BRACKET, 6, 2, 1, SceneNoisy, 40, 2, 0, 0, 100},
      // a flush entry gives the flush delay in place of the tile count
      '{
          "flush",
          3,
          MODE_BRACKET,
          900,
          0,
          1,
          SceneNoisy,
          30,
          0,
          0,
          0,
          100
      },
      '{"flush", 3, MODE_BRACKET, 1700, 0, 1, SceneNoisy, 30, 0, 0, 0, 20},
      '{"after flush", 3, MODE_BRACKET, 3, 1, 1, SceneNoisy, 30, 1, 10, 10, 80}
  };

  int throughput_frames[] = '{2, 4, 8};
  int narrow_widths[] = '{2, 4, 6, 8, 10, 12, 14};

  initial begin
    int seed;
    seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    if (!idle) fail("not idle after reset");

    @(negedge clk);
    run_weight_points();
    run_weight_random(200, 100);

    foreach (jobs[j]) begin
      win_gap_pct = jobs[j].win_gap;
      tile_gap_pct = jobs[j].tile_gap;
      ready_pct = jobs[j].ready;
      tile_delay = (jobs[j].partial == 2) ? 1000 : 0;
      if (jobs[j].name == "rejected alternates") begin
        run_rejected(jobs[j].frames);
      end else if (jobs[j].name == "flush") begin
        run_flush(jobs[j].tiles);
      end else begin
        run_job(jobs[j].name, jobs[j].frames, jobs[j].mode, jobs[j].tiles, jobs[j].partial,
                jobs[j].stats, jobs[j].scene, jobs[j].amplitude, jobs[j].clip_case);
      end
    end

    foreach (throughput_frames[i]) begin
      run_throughput(throughput_frames[i]);
    end
    foreach (narrow_widths[i]) begin
      run_narrow(2, narrow_widths[i]);
      run_narrow(4, narrow_widths[i]);
    end
    // the model must have met every clip situation
    $display("model pixels: %0d alternate clipped, %0d reference clipped, %0d fallback",
             seen_alt_clipped, seen_ref_clipped, seen_fallback);
    $display("model pixels: %0d fallback to an alternate, %0d partial, %0d rejected weights",
             seen_fallback_alternate, seen_partial_weight, seen_rejected);
    if (seen_alt_clipped == 0 || seen_ref_clipped == 0 || seen_fallback == 0 ||
        seen_fallback_alternate == 0 || seen_partial_weight == 0 || seen_rejected == 0) begin
      fail("a clip or weight situation was never produced");
    end
    $display("merge: %0d rectangles, %0d pixel beats, %0d statistics records checked, %0d errors",
             rects_checked, px_checked, stats_checked, errors);
    if (errors != 0 || px_checked == 0) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
