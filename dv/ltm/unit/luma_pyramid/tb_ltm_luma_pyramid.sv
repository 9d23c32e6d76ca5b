module tb_ltm_luma_pyramid;

  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_pkg::PAGE_BYTES;
  import tcn_ltm_pkg::*;

  localparam int Levels = MAX_LEVELS;
  localparam int RecordBytes = HIST_RECORD_WORDS * 4;
  localparam int Taps[5] = '{1, 4, 6, 4, 1};
  localparam int CaseCycles = 4_000_000;

  // colors at quad positions 0 to 3 for each BAYER code, in weight order R, Gr, Gb, B
  localparam int BayerColors[4][4] = '{'{0, 1, 2, 3}, '{1, 0, 3, 2}, '{2, 3, 0, 1}, '{3, 2, 1, 0}};

  typedef enum int {
    PATTERN_RANDOM,
    PATTERN_FLAT,
    PATTERN_SCENE
  } pattern_e;

  // the reset falls before the first clock edge, so the checkers see every unit in reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // units under test, connected as in the top
  tcn_ltm_job_t           job;
  tcn_ltm_pass_t          pass;
  logic                   pass_start = 1'b0;
  logic                   flush = 1'b0;
  logic                   luma_done;
  logic                   pyramid_done;

  logic                   in_valid = 1'b0;
  logic                   in_ready;
  tcn_ltm_rd_beat_t       in_beat;

  logic                   pyramid_valid;
  logic                   pyramid_ready;
  tcn_ltm_g0_t            pyramid_g0;

  logic                   apply_valid;
  logic                   apply_ready = 1'b0;
  tcn_ltm_quad_t          apply_quad;

  logic             [1:0] client_beat_valid;
  logic             [1:0] client_beat_ready = '0;
  tcn_ltm_wbeat_t   [1:0] client_beat;
  logic             [1:0] client_burst_valid;
  logic             [1:0] client_burst_ready = '0;
  tcn_ltm_wburst_t  [1:0] client_burst;

  localparam int ClientHist = 0;
  localparam int ClientLevels = 1;

  tcn_ltm_luma u_luma (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .job_i           (job),
      .pass_start_i    (pass_start),
      .pass_i          (pass),
      .done_o          (luma_done),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_beat_i       (in_beat),
      .pyramid_valid_o (pyramid_valid),
      .pyramid_ready_i (pyramid_ready),
      .pyramid_g0_o    (pyramid_g0),
      .apply_valid_o   (apply_valid),
      .apply_ready_i   (apply_ready),
      .apply_quad_o    (apply_quad),
      .wr_beat_valid_o (client_beat_valid[ClientHist]),
      .wr_beat_ready_i (client_beat_ready[ClientHist]),
      .wr_beat_o       (client_beat[ClientHist]),
      .wr_burst_valid_o(client_burst_valid[ClientHist]),
      .wr_burst_ready_i(client_burst_ready[ClientHist]),
      .wr_burst_o      (client_burst[ClientHist])
  );

  tcn_ltm_pyramid u_pyramid (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .job_i           (job),
      .pass_start_i    (pass_start),
      .pass_i          (pass),
      .done_o          (pyramid_done),
      .in_valid_i      (pyramid_valid),
      .in_ready_o      (pyramid_ready),
      .in_g0_i         (pyramid_g0),
      .wr_beat_valid_o (client_beat_valid[ClientLevels]),
      .wr_beat_ready_i (client_beat_ready[ClientLevels]),
      .wr_beat_o       (client_beat[ClientLevels]),
      .wr_burst_valid_o(client_burst_valid[ClientLevels]),
      .wr_burst_ready_i(client_burst_ready[ClientLevels]),
      .wr_burst_o      (client_burst[ClientLevels])
  );

  // case settings
  string            case_name;
  int               frame_width;
  int               frame_height;
  int               level_count;
  bit               in_16;
  int               bayer;
  tcn_ltm_pass_e    pass_kind;
  bit               hist_on;
  int               pedestal;
  int               clip_level;
  int               weight            [                4];
  int               hist_low;
  int               hist_shift;
  pattern_e         pattern;
  int               valid_percent;
  int               apply_percent;
  int               apply_every;
  int               pyramid_percent;
  int               write_percent;
  int               stride_pad;
  longint unsigned  level_base;
  longint unsigned  hist_base;
  real              rate_limit;
  longint unsigned  count_preset;

  // model state
  int unsigned      raw               [               ];
  int unsigned      plane             [         Levels+1] [];
  int               plane_width       [         Levels+1];
  int               plane_height      [         Levels+1];
  longint unsigned  plane_base        [         Levels+1];
  int               plane_stride      [         Levels+1];
  longint unsigned  record            [HIST_RECORD_WORDS];
  tcn_ltm_rd_beat_t beats             [                $];
  int               quad_count;

  // run state
  bit               running = 1'b0;
  longint           cycle = 0;
  int               source_index;
  int               apply_seen;
  int               pyramid_seen;
  int               luma_done_seen;
  int               pyramid_done_seen;
  longint           first_take_cycle;
  longint           last_quad_cycle;
  int               errors = 0;
  int               checks = 0;

  // memory written through the two clients
  byte unsigned     memory            [longint unsigned];
  int unsigned      write_count       [longint unsigned];
  tcn_ltm_wbeat_t   client_queue      [                2] [$ ];
  longint           client_bytes      [                2];
  int               client_bursts     [                2];

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR [%s] cycle %0d: %s", case_name, cycle, message);
    end
  endfunction

  function automatic void expect_equal(longint got, longint want, string what);
    checks++;
    if (got != want) begin
      fail($sformatf("%s: got %0d, expected %0d", what, got, want));
    end
  endfunction

  // specification model
  function automatic int log2_point(int index);
    real value;
    value = 2048.0 * $ln(1.0 + real'(index) / 64.0) / $ln(2.0);
    return int'($floor(value + 0.5));
  endfunction

  function automatic int g0_of(longint unsigned luma);
    longint unsigned v;
    longint unsigned mantissa;
    int              lead;
    int              index;
    int              frac;
    int              low;
    int              high;
    v = (luma < 256) ? 256 : luma;
    lead = 0;
    for (int b = 0; b < 63; b++) begin
      if (((v >> b) & 1) != 0) begin
        lead = b;
      end
    end
    mantissa = (lead >= 14) ? (v >> (lead - 14)) : (v << (14 - lead));
    mantissa = mantissa & 64'h3fff;
    index = int'(mantissa >> 8);
    frac = int'(mantissa & 255);
    low = log2_point(index);
    high = log2_point(index + 1);
    return 2048 * (lead - 8) + low + (((high - low) * frac + 128) >> 8);
  endfunction

  function automatic int unsigned pixel(int row, int col);
    return raw[row*frame_width+col];
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic void build_model();
    int bin;
    for (int w = 0; w < HIST_RECORD_WORDS; w++) begin
      record[w] = 0;
    end

    plane_width[0]  = frame_width / 2;
    plane_height[0] = frame_height / 2;
    for (int k = 1; k <= Levels; k++) begin
      plane_width[k]  = (plane_width[k-1] + 1) / 2;
      plane_height[k] = (plane_height[k-1] + 1) / 2;
    end
    quad_count = plane_width[0] * plane_height[0];

    // quad luma, g0, histogram
    plane[0]   = new[quad_count];
    for (int y = 0; y < plane_height[0]; y++) begin
      for (int x = 0; x < plane_width[0]; x++) begin
        longint unsigned luma;
        bit              clipped;
        int              g0;
        luma    = 0;
        clipped = 1'b0;
        for (int c = 0; c < 4; c++) begin
          int unsigned p;
          p = pixel(2 * y + c / 2, 2 * x + c % 2);
          if (p >= clip_level) begin
            clipped = 1'b1;
          end
          if (p > pedestal) begin
            luma += longint'(weight[BayerColors[bayer][c]]) * longint'(p - pedestal);
          end
        end
        g0 = g0_of(luma);
        plane[0][y*plane_width[0]+x] = g0;
        bin = clamp((g0 - hist_low) >>> hist_shift, 0, HIST_BINS - 1);
        record[bin]++;
        if (clipped) begin
          record[HIST_BINS]++;
        end
      end
    end

    // gaussian levels, straight from the 5 x 5 sum with replicated edges
    for (int k = 1; k <= Levels; k++) begin
      plane[k] = new[plane_width[k] * plane_height[k]];
      for (int i = 0; i < plane_height[k]; i++) begin
        for (int j = 0; j < plane_width[k]; j++) begin
          longint sum;
          sum = 0;
          for (int a = -2; a <= 2; a++) begin
            for (int b = -2; b <= 2; b++) begin
              int row;
              int col;
              row = clamp(2 * i + a, 0, plane_height[k-1] - 1);
              col = clamp(2 * j + b, 0, plane_width[k-1] - 1);
              sum += Taps[a+2] * Taps[b+2] * plane[k-1][row*plane_width[k-1]+col];
            end
          end
          plane[k][i*plane_width[k]+j] = int'((sum + 128) >> 8);
        end
      end
    end
  endfunction

  // frame
  function automatic int unsigned random_pixel(int unsigned top);
    int unsigned value;
    int          roll;
    roll = $urandom_range(0, 99);
    if (roll < 4) begin
      value = $urandom_range(0, pedestal);
    end else if (roll < 7) begin
      value = top;
    end else begin
      value = pedestal + (($urandom() & top) >> $urandom_range(0, 19));
    end
    return (value > top) ? top : value;
  endfunction

  function automatic void build_frame();
    int unsigned top;
    int unsigned level[4];
    top = in_16 ? 32'hffff : 32'hfffff;
    raw = new[frame_width * frame_height];
    for (int c = 0; c < 4; c++) begin
      level[c] = pedestal + $urandom_range(0, (top - pedestal) / 4);
    end
    for (int row = 0; row < frame_height; row++) begin
      for (int col = 0; col < frame_width; col++) begin
        int unsigned value;
        unique case (pattern)
          PATTERN_FLAT: value = level[2*(row%2)+col%2];
          PATTERN_SCENE: begin
            // a bright disc on a ramp, with some texture
            int dx;
            int dy;
            dx = col - frame_width / 3;
            dy = row - frame_height / 2;
            value = pedestal + 40 * col + 16 * row + $urandom_range(0, 63);
            if (dx * dx + dy * dy < (frame_height * frame_height) / 9) begin
              value = value * 37;
            end
            value = (value > top) ? top : value;
          end
          default: value = random_pixel(top);
        endcase
        raw[row*frame_width+col] = value;
      end
    end
  endfunction

  // raw stream in the read master's chunk order, with junk above the pixel bits and past the row
  function automatic void build_beats();
    int pixels_per_beat;
    int row_beats;
    int chunks;
    pixels_per_beat = in_16 ? 8 : 4;
    row_beats = (frame_width + pixels_per_beat - 1) / pixels_per_beat;
    chunks = (row_beats + CHUNK_BEATS - 1) / CHUNK_BEATS;
    beats.delete();
    for (int y = 0; y < frame_height / 2; y++) begin
      for (int chunk = 0; chunk < chunks; chunk++) begin
        for (int half = 0; half < 2; half++) begin
          int first;
          int last;
          first = chunk * CHUNK_BEATS;
          last  = (first + CHUNK_BEATS < row_beats) ? first + CHUNK_BEATS - 1 : row_beats - 1;
          for (int b = first; b <= last; b++) begin
            tcn_ltm_rd_beat_t beat;
            for (int w = 0; w < 4; w++) begin
              beat.data[32*w+:32] = $urandom();
            end
            for (int p = 0; p < pixels_per_beat; p++) begin
              int col;
              col = b * pixels_per_beat + p;
              if (col < frame_width) begin
                if (in_16) begin
                  beat.data[16*p+:16] = 16'(pixel(2 * y + half, col));
                end else begin
                  beat.data[32*p+:20] = 20'(pixel(2 * y + half, col));
                end
              end
            end
            beat.bottom     = 1'(half);
            beat.chunk_last = (b == last);
            beat.row_last   = (half == 1) && (b == row_beats - 1);
            beat.frame_last = beat.row_last && (y == frame_height / 2 - 1);
            beats.push_back(beat);
          end
        end
      end
    end
  endfunction

  function automatic int roundup16(int bytes);
    return (bytes + 15) / 16 * 16;
  endfunction

  function automatic void build_job();
    longint unsigned next;
    job = '0;
    job.desc.ctrl.seq = (pass_kind == PASS_FUSED) ? SEQ_FUSED : SEQ_THREE_PASS;
    job.desc.ctrl.levels = LEVEL_W'(level_count);
    job.desc.ctrl.bayer = 2'(bayer);
    job.desc.ctrl.in_16 = in_16;
    job.desc.ctrl.hist = hist_on;
    job.desc.width = LTM_WIDTH_W'(frame_width);
    job.desc.height = LTM_HEIGHT_W'(frame_height);
    job.desc.in_pedestal = RAW_W'(pedestal);
    job.desc.in_clip = RAW_W'(clip_level);
    for (int c = 0; c < 4; c++) begin
      job.desc.weight[c] = LUMA_WEIGHT_W'(weight[c]);
    end
    job.desc.hist_low = G_W'(hist_low);
    job.desc.hist_shift = HIST_SHIFT_W'(hist_shift);
    job.desc.hist_base = AXI_ADDR_W'(hist_base);
    next = level_base;
    for (int k = 0; k <= Levels; k++) begin
      job.layout.width[k]  = LTM_WIDTH_W'(plane_width[k]);
      job.layout.height[k] = LTM_HEIGHT_W'(plane_height[k]);
      if (k > 0) begin
        plane_base[k] = next;
        plane_stride[k] = roundup16(2 * plane_width[k]) + stride_pad;
        job.layout.g_base[k] = AXI_ADDR_W'(plane_base[k]);
        job.layout.g_stride[k] = PLANE_STRIDE_W'(plane_stride[k]);
        next += longint'(plane_stride[k]) * plane_height[k] + 48;
      end
    end
  endfunction

  function automatic void set_defaults();
    case_name       = "default";
    frame_width     = 128;
    frame_height    = 64;
    level_count     = 5;
    in_16           = 1'b0;
    bayer           = 0;
    pass_kind       = PASS_PYRAMID;
    hist_on         = 1'b1;
    pedestal        = 256;
    clip_level      = 32'hf0000;
    weight          = '{77, 75, 75, 29};
    hist_low        = 2048;
    hist_shift      = 9;
    pattern         = PATTERN_RANDOM;
    valid_percent   = 80;
    apply_percent   = 70;
    apply_every     = 0;
    pyramid_percent = 100;
    write_percent   = 60;
    stride_pad      = 0;
    level_base      = 64'h12_3456_7f40;
    hist_base       = 64'h00_0000_1fc0;
    rate_limit      = 0.0;
    count_preset    = 0;
  endfunction

  // stimulus and sinks
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (running) begin
      int index;
      index = source_index;
      if (in_valid && in_ready) begin
        if (index == 0) begin
          first_take_cycle = cycle;
        end
        index++;
        source_index = index;
      end
      if (!(in_valid && !in_ready)) begin
        if ((index < beats.size()) && ($urandom_range(0, 99) < valid_percent)) begin
          in_valid <= 1'b1;
          in_beat  <= beats[index];
        end else begin
          in_valid <= 1'b0;
        end
      end
    end else begin
      in_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (apply_every != 0) begin
      apply_ready <= running && (cycle % apply_every == 0);
    end else begin
      apply_ready <= running && ($urandom_range(0, 99) < apply_percent);
    end
    for (int c = 0; c < 2; c++) begin
      client_beat_ready[c]  <= ($urandom_range(0, 99) < write_percent);
      client_burst_ready[c] <= ($urandom_range(0, 99) < write_percent);
    end
  end

  // pyramid's own ready is not driven here; its input stalls only on writer space
  always @(posedge clk) begin
    if (pyramid_valid && pyramid_ready) begin
      int x;
      int y;
      x = pyramid_seen % plane_width[0];
      y = pyramid_seen / plane_width[0];
      if (pyramid_seen >= quad_count) begin
        fail("g0 past the frame");
      end else begin
        expect_equal(pyramid_g0.g0, plane[0][pyramid_seen], $sformatf("g0 (%0d, %0d)", x, y));
        expect_equal(pyramid_g0.x, x, "g0 x");
        expect_equal(pyramid_g0.y, y, "g0 y");
        expect_equal(pyramid_g0.x_last, x == plane_width[0] - 1, "g0 x_last");
        expect_equal(pyramid_g0.y_last, y == plane_height[0] - 1, "g0 y_last");
      end
      pyramid_seen++;
      if (pyramid_seen == quad_count) begin
        last_quad_cycle = cycle;
      end
    end
  end

  always @(posedge clk) begin
    if (apply_valid && apply_ready) begin
      int x;
      int y;
      int chunk_quads;
      x = apply_seen % plane_width[0];
      y = apply_seen / plane_width[0];
      chunk_quads = in_16 ? CHUNK_QUADS_16 : CHUNK_QUADS_32;
      if (apply_seen >= quad_count) begin
        fail("quad past the frame");
      end else begin
        for (int c = 0; c < 4; c++) begin
          expect_equal(apply_quad.px[c], pixel(2 * y + c / 2, 2 * x + c % 2), $sformatf(
                       "quad (%0d, %0d) pixel %0d", x, y, c));
        end
        expect_equal(apply_quad.g0, plane[0][apply_seen], $sformatf("quad (%0d, %0d) g0", x, y));
        expect_equal(apply_quad.x, x, "quad x");
        expect_equal(apply_quad.y, y, "quad y");
        expect_equal(apply_quad.x_last, x == plane_width[0] - 1, "quad x_last");
        expect_equal(apply_quad.y_last, y == plane_height[0] - 1, "quad y_last");
        expect_equal(apply_quad.chunk_last,
                     (x % chunk_quads == chunk_quads - 1) || (x == plane_width[0] - 1), $sformatf(
                     "quad (%0d, %0d) chunk_last", x, y));
      end
      apply_seen++;
      if (apply_seen == quad_count) begin
        last_quad_cycle = cycle;
      end
    end
  end

  // write clients: beats are taken first, so a burst can claim beats pushed in its own cycle
  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (client_beat_valid[c] && client_beat_ready[c]) begin
        client_queue[c].push_back(client_beat[c]);
      end
      if (client_burst_valid[c] && client_burst_ready[c]) begin
        tcn_ltm_wburst_t burst;
        burst = client_burst[c];
        client_bursts[c]++;
        if (burst.addr[3:0] != 0) begin
          fail($sformatf("client %0d burst at %h not aligned", c, burst.addr));
        end
        if ((int'(burst.addr[11:4]) + int'(burst.len)) >= PAGE_BYTES / BEAT_BYTES) begin
          fail($sformatf("client %0d burst at %h len %0d crosses 4 KB", c, burst.addr, burst.len));
        end
        if (client_queue[c].size() < int'(burst.len) + 1) begin
          fail($sformatf("client %0d burst at %h before its beats", c, burst.addr));
        end else begin
          for (int b = 0; b <= int'(burst.len); b++) begin
            tcn_ltm_wbeat_t beat;
            beat = client_queue[c].pop_front();
            for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
              if (beat.strb[byte_index]) begin
                longint unsigned address;
                address = longint'(burst.addr) + 16 * b + byte_index;
                memory[address] = beat.data[8*byte_index+:8];
                if (write_count.exists(address)) begin
                  write_count[address]++;
                end else begin
                  write_count[address] = 1;
                end
                client_bytes[c]++;
              end
            end
          end
        end
      end
    end
  end

  // completion
  always @(posedge clk) begin
    if (luma_done) begin
      luma_done_seen++;
      if (pass_kind != PASS_APPLY) begin
        expect_equal(pyramid_seen, quad_count, "g0 taken before luma done");
      end
      if (pass_kind != PASS_PYRAMID) begin
        expect_equal(apply_seen, quad_count, "quads taken before luma done");
      end
      if (hist_on && (pass_kind != PASS_APPLY)) begin
        expect_equal(client_bytes[ClientHist], RecordBytes, "record bytes before luma done");
      end
    end
    if (pyramid_done) begin
      longint level_bytes;
      pyramid_done_seen++;
      level_bytes = 0;
      for (int k = 1; k <= level_count; k++) begin
        level_bytes += 2 * plane_width[k] * plane_height[k];
      end
      expect_equal(client_bytes[ClientLevels], level_bytes, "level bytes before pyramid done");
    end
  end

  // checks
  function automatic int unsigned read_memory(longint unsigned address, int bytes);
    int unsigned value;
    value = 0;
    for (int b = 0; b < bytes; b++) begin
      checks++;
      if (!write_count.exists(address + b)) begin
        fail($sformatf("byte %h never written", address + b));
      end else if (write_count[address+b] != 1) begin
        fail($sformatf("byte %h written %0d times", address + b, write_count[address+b]));
      end else begin
        value |= int'(memory[address+b]) << (8 * b);
      end
    end
    return value;
  endfunction

  function automatic void check_results();
    bit to_pyramid;
    bit to_apply;
    bit records;
    longint level_bytes;
    to_pyramid = (pass_kind == PASS_PYRAMID) || (pass_kind == PASS_FUSED);
    to_apply = (pass_kind == PASS_APPLY) || (pass_kind == PASS_FUSED);
    records = to_pyramid && hist_on;

    expect_equal(luma_done_seen, 1, "luma done pulses");
    expect_equal(pyramid_done_seen, to_pyramid ? 1 : 0, "pyramid done pulses");
    expect_equal(pyramid_seen, to_pyramid ? quad_count : 0, "g0 taken by the pyramid");
    expect_equal(apply_seen, to_apply ? quad_count : 0, "quads taken by the apply");
    expect_equal(source_index, beats.size(), "raw beats taken");

    // level planes, every sample byte once and nothing else
    level_bytes = 0;
    if (to_pyramid) begin
      for (int k = 1; k <= level_count; k++) begin
        for (int i = 0; i < plane_height[k]; i++) begin
          for (int j = 0; j < plane_width[k]; j++) begin
            longint unsigned address;
            address = plane_base[k] + longint'(i) * plane_stride[k] + 2 * j;
            expect_equal(read_memory(address, 2), plane[k][i*plane_width[k]+j], $sformatf(
                         "G%0d (%0d, %0d)", k, j, i));
          end
        end
        level_bytes += 2 * plane_width[k] * plane_height[k];
      end
    end
    expect_equal(client_bytes[ClientLevels], level_bytes, "level bytes written");
    expect_equal(client_queue[ClientLevels].size(), 0, "level beats without a burst");

    // histogram record
    if (records) begin
      for (int w = 0; w < HIST_RECORD_WORDS; w++) begin
        longint unsigned want;
        want = record[w];
        if ((count_preset != 0) && (w <= HIST_BINS)) begin
          want = (count_preset + want > 64'hffff_ffff) ? 64'hffff_ffff : count_preset + want;
        end
        expect_equal(read_memory(hist_base + 4 * w, 4), want, $sformatf("record word %0d", w));
      end
    end
    expect_equal(client_bytes[ClientHist], records ? RecordBytes : 0, "record bytes written");
    expect_equal(client_queue[ClientHist].size(), 0, "record beats without a burst");

    // quiet afterwards
    expect_equal(in_ready, 0, "raw ready after the pass");
    expect_equal(pyramid_valid || apply_valid, 0, "quads after the pass");
    expect_equal(client_beat_valid | client_burst_valid, 0, "writes after the pass");
  endfunction

  task automatic clear_run();
    source_index      = 0;
    apply_seen        = 0;
    pyramid_seen      = 0;
    luma_done_seen    = 0;
    pyramid_done_seen = 0;
    first_take_cycle  = 0;
    last_quad_cycle   = 0;
    memory.delete();
    write_count.delete();
    for (int c = 0; c < 2; c++) begin
      client_queue[c].delete();
      client_bytes[c]  = 0;
      client_bursts[c] = 0;
    end
  endtask

  task automatic start_pass();
    @(posedge clk);
    pass       <= '0;
    pass.kind  <= pass_kind;
    pass.hist  <= hist_on && (pass_kind != PASS_APPLY);
    pass_start <= 1'b1;
    @(posedge clk);
    pass_start <= 1'b0;
    running = 1'b1;

    // counts near the top, loaded after the histogram has cleared them, a cycle after the pass
    // start, and before any quad
    if (count_preset != 0) begin
      repeat (2) @(negedge clk);
      for (int b = 0; b < HIST_BINS; b++) begin
        u_luma.u_hist.count_q[b] = 32'(count_preset);
      end
      u_luma.u_hist.clip_count_q = 32'(count_preset);
    end
  endtask

  task automatic run_case();
    bit     to_pyramid;
    longint start_cycle;
    int     errors_before;
    errors_before = errors;
    to_pyramid = (pass_kind == PASS_PYRAMID) || (pass_kind == PASS_FUSED);
    build_frame();
    build_model();
    build_beats();
    build_job();
    clear_run();
    start_pass();
    start_cycle = cycle;
    while (((luma_done_seen == 0) || (to_pyramid && (pyramid_done_seen == 0))) &&
           (cycle - start_cycle < CaseCycles)) begin
      @(posedge clk);
    end
    if (cycle - start_cycle >= CaseCycles) begin
      fail($sformatf(
           "timeout: %0d of %0d beats in, %0d g0, %0d quads, done %0d/%0d",
           source_index,
           beats.size(),
           pyramid_seen,
           apply_seen,
           luma_done_seen,
           pyramid_done_seen
           ));
    end
    repeat (20) @(posedge clk);
    running = 1'b0;
    check_results();
    if (rate_limit > 0.0) begin
      real rate;
      rate = real'(last_quad_cycle - first_take_cycle + 1) / real'(quad_count);
      $display("  %s: %0.3f cycles per quad", case_name, rate);
      checks++;
      if (rate > rate_limit) begin
        fail($sformatf("%0.3f cycles per quad, above %0.3f", rate, rate_limit));
      end
    end
    $display("case %-28s %5dx%-5d N=%0d %s %-7s %s", case_name, frame_width, frame_height,
             level_count, in_16 ? "16" : "32", pass_kind.name(),
             (errors == errors_before) ? "ok" : "FAILED");
  endtask

  // a pass cut short by a flush, after which the next pass must run clean
  task automatic run_flushed(int cut_cycles);
    build_frame();
    build_model();
    build_beats();
    build_job();
    clear_run();
    start_pass();
    repeat (cut_cycles) @(posedge clk);
    running = 1'b0;
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    repeat (5) @(posedge clk);
    expect_equal(in_ready, 0, "raw ready after the flush");
    expect_equal(pyramid_valid || apply_valid, 0, "quads after the flush");
    expect_equal(client_beat_valid | client_burst_valid, 0, "writes after the flush");
    expect_equal(luma_done_seen + pyramid_done_seen, 0, "done in a flushed pass");
    $display("case %-28s cut after %0d cycles", case_name, cut_cycles);
  endtask

  // a pass flushed once its input is in, while the levels still read out their last rows
  task automatic run_flushed_in_drain(int after_input);
    longint start_cycle;
    build_frame();
    build_model();
    build_beats();
    build_job();
    clear_run();
    start_pass();
    start_cycle = cycle;
    while ((pyramid_seen < quad_count) && (cycle - start_cycle < CaseCycles)) begin
      @(posedge clk);
    end
    expect_equal(pyramid_seen, quad_count, "g0 taken before the flush");
    repeat (after_input) @(posedge clk);
    expect_equal(pyramid_done_seen, 0, "pyramid done before the flush");
    running = 1'b0;
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    repeat (5) @(posedge clk);
    expect_equal(in_ready, 0, "raw ready after the flush");
    expect_equal(pyramid_valid || apply_valid, 0, "quads after the flush");
    expect_equal(client_beat_valid | client_burst_valid, 0, "writes after the flush");
    expect_equal(pyramid_done_seen, 0, "pyramid done in a flushed pass");
    $display("case %-28s flushed %0d cycles after the last g0", case_name, after_input);
  endtask

  initial begin
    int seed;
    int random_cases;
    rst_n = 1'b0;
    seed = 1;
    random_cases = 8;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%d", random_cases));
    void'($urandom(seed));
    $display("seed %0d", seed);

    job = '0;
    pass = '0;
    in_beat = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // smallest frame, level 5 one sample wide
    set_defaults();
    case_name = "smallest";
    frame_width = 64;
    frame_height = 64;
    run_case();

    // odd sizes at every level, every Bayer phase
    for (int b = 0; b < 4; b++) begin
      set_defaults();
      case_name = $sformatf("odd levels bayer %0d", b);
      frame_width = 130;
      frame_height = 66;
      bayer = b;
      weight = '{90, 60, 50, 20};
      stride_pad = 16 * b;
      run_case();
    end

    // both containers, widths off the chunk, fused and apply passes
    set_defaults();
    case_name = "16-bit fused";
    frame_width = 200;
    frame_height = 68;
    in_16 = 1'b1;
    bayer = 2;
    pass_kind = PASS_FUSED;
    level_count = 3;
    pedestal = 64;
    clip_level = 60000;
    hist_shift = 8;
    run_case();

    set_defaults();
    case_name = "32-bit fused";
    frame_width = 196;
    frame_height = 70;
    pass_kind = PASS_FUSED;
    level_count = 4;
    bayer = 3;
    apply_percent = 30;
    run_case();

    set_defaults();
    case_name = "16-bit apply";
    frame_width = 324;
    frame_height = 64;
    in_16 = 1'b1;
    pass_kind = PASS_APPLY;
    bayer = 1;
    run_case();

    set_defaults();
    case_name = "pyramid without record";
    frame_width = 262;
    frame_height = 98;
    level_count = 2;
    hist_on = 1'b0;
    pattern = PATTERN_SCENE;
    run_case();

    // one bin for every quad, then a second record that starts from zero
    set_defaults();
    case_name = "flat frame";
    frame_width = 96;
    frame_height = 64;
    pattern = PATTERN_FLAT;
    hist_shift = 0;
    hist_low = 0;
    run_case();

    // counts that reach the top stay there
    set_defaults();
    case_name = "saturated counts";
    frame_width = 96;
    frame_height = 64;
    pattern = PATTERN_FLAT;
    clip_level = 0;
    count_preset = 64'hffff_ff00;
    run_case();

    set_defaults();
    case_name = "record after flat frame";
    frame_width = 66;
    frame_height = 66;
    hist_low = 20000;
    hist_shift = 4;
    clip_level = 4096;
    hist_base = 64'h00_0000_2ff0;
    run_case();

    // a tall scene with slow writes
    set_defaults();
    case_name = "scene slow writes";
    frame_width = 520;
    frame_height = 134;
    pattern = PATTERN_SCENE;
    write_percent = 5;
    pass_kind = PASS_FUSED;
    level_count = 5;
    stride_pad = 32;
    run_case();

    // the widest and the tallest frames
    set_defaults();
    case_name = "widest";
    frame_width = 8192;
    frame_height = 64;
    in_16 = 1'b1;
    valid_percent = 100;
    write_percent = 90;
    run_case();

    set_defaults();
    case_name = "tallest";
    frame_width = 64;
    frame_height = 6144;
    pass_kind = PASS_FUSED;
    valid_percent = 100;
    apply_percent = 90;
    write_percent = 90;
    run_case();

    // flush in mid-pass, then a clean pass
    set_defaults();
    case_name = "flushed fused";
    frame_width = 256;
    frame_height = 64;
    pass_kind = PASS_FUSED;
    run_flushed(900);

    set_defaults();
    case_name = "after flush";
    frame_width = 256;
    frame_height = 64;
    pass_kind = PASS_FUSED;
    run_case();

    // flush while the levels read out their last rows, then a clean pass of the same shape
    set_defaults();
    case_name = "flushed in drain";
    frame_width = 130;
    frame_height = 66;
    // the extra last row of G1 (33 samples) is read out from about 7 cycles after the last g0
    run_flushed_in_drain(16);

    set_defaults();
    case_name = "after drain flush";
    frame_width = 130;
    frame_height = 66;
    run_case();

    // rates with a free input: at most two cycles per quad
    set_defaults();
    case_name = "rate 32-bit pyramid";
    frame_width = 1024;
    frame_height = 64;
    valid_percent = 100;
    write_percent = 100;
    rate_limit = 2.0;
    run_case();

    set_defaults();
    case_name = "rate 16-bit pyramid";
    frame_width = 2048;
    frame_height = 64;
    in_16 = 1'b1;
    valid_percent = 100;
    write_percent = 100;
    rate_limit = 2.0;
    run_case();

    // apply taking one quad every two cycles must not be slowed further
    set_defaults();
    case_name = "rate fused half-rate apply";
    frame_width = 1024;
    frame_height = 64;
    pass_kind = PASS_FUSED;
    valid_percent = 100;
    write_percent = 70;
    apply_every = 2;
    rate_limit = 2.02;
    run_case();

    set_defaults();
    case_name = "rate 16-bit fused half-rate";
    frame_width = 2048;
    frame_height = 64;
    in_16 = 1'b1;
    pass_kind = PASS_FUSED;
    valid_percent = 100;
    write_percent = 70;
    apply_every = 2;
    rate_limit = 2.02;
    run_case();

    // shapes drawn from the seed
    for (int n = 0; n < random_cases; n++) begin
      set_defaults();
      case_name = $sformatf("random %0d", n);
      frame_width = 2 * $urandom_range(32, 180);
      frame_height = 2 * $urandom_range(32, 60);
      level_count = $urandom_range(MIN_LEVELS, MAX_LEVELS);
      in_16 = 1'($urandom_range(0, 1));
      bayer = $urandom_range(0, 3);
      unique case ($urandom_range(
          0, 2
      ))
        0: pass_kind = PASS_PYRAMID;
        1: pass_kind = PASS_APPLY;
        default: pass_kind = PASS_FUSED;
      endcase
      hist_on = 1'($urandom_range(0, 3) != 0);
      pedestal = $urandom_range(0, 4000);
      clip_level = $urandom_range(1000, in_16 ? 65535 : 1048575);
      for (int c = 0; c < 4; c++) begin
        weight[c] = $urandom_range(0, 256);
      end
      hist_low = $urandom_range(0, 40000);
      hist_shift = $urandom_range(0, 15);
      pattern = pattern_e'($urandom_range(0, 2));
      valid_percent = $urandom_range(20, 100);
      apply_percent = $urandom_range(20, 100);
      write_percent = $urandom_range(5, 100);
      stride_pad = 16 * $urandom_range(0, 3);
      level_base = {$urandom_range(0, 255), $urandom()} & 64'hff_ffff_fff0;
      hist_base = {$urandom_range(0, 255), $urandom()} & 64'hff_ffff_fff0;
      run_case();
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
