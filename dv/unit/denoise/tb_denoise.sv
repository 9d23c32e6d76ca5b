module tb_denoise;
  import tcn_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MaxWidth = MAX_WIDTH;
  localparam int unsigned MaxHeight = 160;
  localparam int unsigned OutMax = (1 << OUT_W) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  logic         start;
  tcn_job_t     job;
  logic         flush;
  logic         idle;
  logic         rect_in_valid;
  logic         rect_in_ready;
  tcn_rect_t    rect_in;
  logic         px_in_valid;
  logic         px_in_ready;
  tcn_px_beat_t px_in;
  logic         rect_out_valid;
  logic         rect_out_ready;
  tcn_rect_t    rect_out;
  logic         px_out_valid;
  logic         px_out_ready;
  tcn_px_beat_t px_out;

  tcn_denoise dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .jc_mg_start_i     (start),
      .jc_mg_job_i       (job),
      .jc_all_flush_i    (flush),
      .dn_jc_idle_o      (idle),
      .mg_dn_rect_valid_i(rect_in_valid),
      .dn_mg_rect_ready_o(rect_in_ready),
      .mg_dn_rect_i      (rect_in),
      .mg_dn_px_valid_i  (px_in_valid),
      .dn_mg_px_ready_o  (px_in_ready),
      .mg_dn_px_i        (px_in),
      .dn_ow_rect_valid_o(rect_out_valid),
      .ow_dn_rect_ready_i(rect_out_ready),
      .dn_ow_rect_o      (rect_out),
      .dn_ow_px_valid_o  (px_out_valid),
      .ow_dn_px_ready_i  (px_out_ready),
      .dn_ow_px_o        (px_out)
  );

  // frame under test
  int unsigned width;
  int unsigned height;
  int unsigned value[MaxHeight][MaxWidth];
  int unsigned wsum[MaxHeight][MaxWidth];
  int unsigned expected[MaxHeight][MaxWidth];
  int unsigned written[MaxHeight][MaxWidth];
  int unsigned in_gap;
  int unsigned out_gap;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned changed = 0;
  int unsigned excluded = 0;
  int unsigned taps_seen = 0;

  // the filter as the specification states it
  function automatic int mirror(int position, int size);
    if (position < 0) return -position;
    if (position >= size) return 2 * (size - 1) - position;
    return position;
  endfunction

  function automatic longint reciprocal(int count);
    return ((64'd1 << 24) + count / 2) / count;
  endfunction

  // largest t with 16 t^2 < limit, by bisection
  function automatic longint threshold(longint limit);
    longint low = -1;
    longint high = 1 << 20;
    while (high - low > 1) begin
      longint middle = (low + high) / 2;
      if (16 * middle * middle < limit) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  function automatic void reference(tcn_desc_t desc);
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        longint centre = value[y][x];
        int channel = 2 * (y % 2) + (x % 2);
        longint a = desc.frame[desc.ref_index].noise_a[channel];
        longint b = desc.frame[desc.ref_index].noise_b[channel];
        longint code = centre >> 4;
        longint variance;
        longint limit;
        longint t;
        longint sum = centre;
        int count = 1;
        longint mean;
        longint strength;
        longint result;
        int index;
        if (code > 65535) code = 65535;
        variance = ((a * code) >> 8) + b;
        if (variance < 1) variance = 1;
        limit = longint'(desc.denoise_h) * variance;
        t = threshold(limit);
        for (int dy = -4; dy <= 4; dy += 2) begin
          for (int dx = -4; dx <= 4; dx += 2) begin
            longint other;
            longint distance;
            if (dy == 0 && dx == 0) continue;
            other = value[mirror(y+dy, height)][mirror(x+dx, width)];
            distance = (other > centre ? other - centre : centre - other) >> 4;
            if (distance > 65535) distance = 65535;
            if ((distance <= t) != (16 * distance * distance < limit)) begin
              $display("ERROR: the threshold rule and the square test disagree at %0d,%0d", x, y);
              errors++;
            end
            taps_seen++;
            if (distance <= t) begin
              sum += other;
              count++;
            end else begin
              excluded++;
            end
          end
        end
        mean  = (sum * reciprocal(count) + (64'd1 << 23)) >>> 24;
        index = wsum[y][x] >> 7;
        if (index > 15) index = 15;
        strength = desc.denoise_strength[index];
        result   = centre + ((strength * (mean - centre) + 128) >>> 8);
        if (result < 0) result = 0;
        if (result > OutMax) result = OutMax;
        expected[y][x] = int'(result);
        if (expected[y][x] != value[y][x]) changed++;
      end
    end
  endfunction

  // feature positions: 3 and 4 pixels from every tile border, rectangle border and frame edge
  function automatic bit feature(int position, int size, int shift);
    int offsets[6] = '{-4, -3, 3, 4, -shift - 4, -shift + 3};
    if (position == 3 || position == 4 || position == size - 4 || position == size - 5) return 1;
    for (int b = TILE; b < size; b += TILE) begin
      foreach (offsets[o]) begin
        if (position == b + offsets[o]) return 1;
      end
    end
    return 0;
  endfunction

  // scene: ramps with noise and a step, one-pixel lines at the feature positions, highlights
  function automatic void make_frame(int unsigned seed, bit lines);
    int unsigned level = $urandom(seed);
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        int base = ((x % 256) * 2000 + y * 1700) + ((x > int'(width / 2)) ? 200000 : 0);
        int noise = int'($urandom_range(0, 8000)) - 4000;
        int v = base + noise + int'(level % 5000);
        if (lines && (feature(x, width, 8) || feature(y, height, 4))) begin
          v = ((x + y) % 3 == 0) ? v / 4 : v + 300000;
        end
        if ($urandom_range(0, 63) == 0) v = int'($urandom_range(0, OutMax));
        if (v < 0) v = 0;
        if (v > int'(OutMax)) v = OutMax;
        value[y][x] = v;
        wsum[y][x] = $urandom_range(0, 4095);
        written[y][x] = 0;
      end
    end
  endfunction

  // noise settings in a range where neighbors are both taken and refused
  function automatic tcn_desc_t make_desc(bit denoise, int unsigned bayer);
    tcn_desc_t   desc = '0;
    int unsigned regime = $urandom_range(0, 3);
    desc.width = WIDTH_W'(width);
    desc.height = HEIGHT_W'(height);
    desc.bayer = 2'(bayer);
    desc.en.denoise = denoise;
    desc.ref_index = FRAME_W'($urandom_range(0, 2));
    desc.frames = 3;
    desc.denoise_h = (regime == 0) ? 8'($urandom_range(0, 255)) : 8'($urandom_range(1, 64));
    for (int i = 0; i < 16; i++) desc.denoise_strength[i] = 8'($urandom_range(0, 255));
    for (int f = 0; f < MAX_FRAMES; f++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (regime == 0) begin
          desc.frame[f].noise_a[c] = NOISE_W'($urandom_range(0, 65535));
          desc.frame[f].noise_b[c] = NOISE_W'($urandom_range(0, 65535));
        end else begin
          desc.frame[f].noise_a[c] = NOISE_W'($urandom_range(0, 600 * (c + 1)));
          desc.frame[f].noise_b[c] = NOISE_W'($urandom_range(0, 3000 * (c + 1)));
        end
      end
    end
    if (regime == 3) begin
      desc.frame[desc.ref_index].noise_a = '0;
      desc.frame[desc.ref_index].noise_b = '0;
    end
    if ($urandom_range(0, 3) == 0) desc.denoise_h = '0;
    desc.denoise_strength[0] = 8'd255;
    return desc;
  endfunction

  // merge side: headers and pixels on their own channels, headers free to run ahead
  task automatic send_headers();
    int unsigned columns = (width + TILE - 1) / TILE;
    int unsigned rows = (height + TILE - 1) / TILE;
    for (int k = 0; k < int'(rows); k++) begin
      for (int j = 0; j < int'(columns); j++) begin
        @(negedge clk);
        rect_in_valid = 1'b1;
        rect_in.x = WIDTH_W'(TILE * j);
        rect_in.y = HEIGHT_W'(TILE * k);
        rect_in.width = RECT_DIM_W'((j == int'(columns) - 1) ? int'(width) - TILE * j : TILE);
        rect_in.height = RECT_DIM_W'((k == int'(rows) - 1) ? int'(height) - TILE * k : TILE);
        rect_in.last = (k == int'(rows) - 1) && (j == int'(columns) - 1);
        #0.5;
        while (!rect_in_ready) begin
          @(negedge clk);
          #0.5;
        end
        @(posedge clk);
      end
    end
    @(negedge clk);
    rect_in_valid = 1'b0;
  endtask

  task automatic send_pixels();
    int unsigned columns = (width + TILE - 1) / TILE;
    int unsigned rows = (height + TILE - 1) / TILE;
    for (int k = 0; k < int'(rows); k++) begin
      for (int j = 0; j < int'(columns); j++) begin
        int tile_width = (j == int'(columns) - 1) ? int'(width) - TILE * j : TILE;
        int tile_height = (k == int'(rows) - 1) ? int'(height) - TILE * k : TILE;
        for (int r = 0; r < tile_height; r++) begin
          for (int c = 0; c < tile_width; c += 2) begin
            while ($urandom_range(
                0, 99
            ) < in_gap) begin
              @(negedge clk);
              px_in_valid = 1'b0;
            end
            @(negedge clk);
            px_in_valid = 1'b1;
            for (int l = 0; l < 2; l++) begin
              px_in.px[l]   = OUT_W'(value[TILE*k+r][TILE*j+c+l]);
              px_in.wsum[l] = WSUM_W'(wsum[TILE*k+r][TILE*j+c+l]);
            end
            px_in.last = (r == tile_height - 1) && (c == tile_width - 2);
            #0.5;
            while (!px_in_ready) begin
              @(negedge clk);
              #0.5;
            end
            @(posedge clk);
          end
        end
      end
    end
    @(negedge clk);
    px_in_valid = 1'b0;
  endtask

  // writer side: rectangles in raster order, each pixel once, last on each rectangle's final beat
  task automatic receive(bit denoise);
    int unsigned next_x = 0;
    int unsigned next_y = 0;
    bit done = 0;
    while (!done) begin
      tcn_rect_t rect;
      tcn_px_beat_t beat;
      while ($urandom_range(0, 99) < out_gap) @(negedge clk);
      @(negedge clk);
      rect_out_ready = 1'b1;
      #0.5;
      while (!rect_out_valid) begin
        @(negedge clk);
        #0.5;
      end
      rect = rect_out;
      @(posedge clk);
      @(negedge clk);
      rect_out_ready = 1'b0;
      if (rect.x != next_x || rect.y != next_y) begin
        $display("ERROR: rectangle at %0d,%0d, expected %0d,%0d", rect.x, rect.y, next_x, next_y);
        errors++;
      end
      if (denoise && (rect.width > 40 || rect.height > 36 || rect.x % 8 != 0)) begin
        $display("ERROR: rectangle %0dx%0d at x %0d is outside the writer's limits", rect.width,
                 rect.height, rect.x);
        errors++;
      end
      next_x = rect.x + rect.width;
      if (next_x >= width) begin
        next_x = 0;
        next_y = rect.y + rect.height;
      end
      for (int r = 0; r < int'(rect.height); r++) begin
        for (int c = 0; c < int'(rect.width); c += 2) begin
          while ($urandom_range(
              0, 99
          ) < out_gap) begin
            @(negedge clk);
            px_out_ready = 1'b0;
          end
          @(negedge clk);
          px_out_ready = 1'b1;
          #0.5;
          while (!px_out_valid) begin
            @(negedge clk);
            #0.5;
          end
          beat = px_out;
          @(posedge clk);
          if (beat.last != ((r == int'(rect.height) - 1) && (c == int'(rect.width) - 2))) begin
            $display("ERROR: last flag wrong at row %0d pair %0d of rectangle %0d,%0d", r, c,
                     rect.x, rect.y);
            errors++;
          end
          for (int l = 0; l < 2; l++) begin
            int x = rect.x + c + l;
            int y = rect.y + r;
            int want = denoise ? expected[y][x] : value[y][x];
            written[y][x]++;
            checked++;
            if (beat.px[l] != OUT_W'(want)) begin
              if (errors < 20) begin
                $display("ERROR: pixel %0d,%0d is %0d, expected %0d (input %0d)", x, y, beat.px[l],
                         want, value[y][x]);
              end
              errors++;
            end
          end
        end
      end
      @(negedge clk);
      px_out_ready = 1'b0;
      done = rect.last;
    end
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        if (written[y][x] != 1) begin
          if (errors < 20) $display("ERROR: pixel %0d,%0d written %0d times", x, y, written[y][x]);
          errors++;
        end
      end
    end
  endtask

  // stream slots of a job: every tile streams its input rows and pairs, with the carried rows
  // and columns and the mirrored rows and pairs past the last tile
  function automatic int unsigned job_slots(int unsigned job_width, int unsigned job_height);
    int unsigned columns = (job_width + TILE - 1) / TILE;
    int unsigned rows = (job_height + TILE - 1) / TILE;
    int unsigned slots = 0;
    for (int unsigned k = 0; k < rows; k++) begin
      for (int unsigned j = 0; j < columns; j++) begin
        int unsigned tile_width = (j == columns - 1) ? job_width - TILE * j : TILE;
        int unsigned tile_height = (k == rows - 1) ? job_height - TILE * k : TILE;
        int unsigned slot_rows = tile_height + ((k > 0) ? 8 : 0) + ((k == rows - 1) ? 4 : 0);
        int unsigned slot_pairs = tile_width / 2 + ((j > 0) ? 6 : 0) + ((j == columns - 1) ? 2 : 0);
        slots += slot_rows * slot_pairs;
      end
    end
    return slots;
  endfunction

  int unsigned job_cycles;

  task automatic run_job(int unsigned job_width, int unsigned job_height, bit denoise,
                         int unsigned bayer, int unsigned seed, bit lines, bit filter = 1'b0);
    tcn_desc_t desc;
    width  = job_width;
    height = job_height;
    make_frame(seed, lines);
    desc = make_desc(denoise, bayer);
    if (filter) begin
      desc.denoise_h = 8'd40;
      for (int c = 0; c < CHANNELS; c++) begin
        desc.frame[desc.ref_index].noise_a[c] = NOISE_W'(300 * (c + 1));
        desc.frame[desc.ref_index].noise_b[c] = NOISE_W'(1500 * (c + 1));
      end
    end
    if (denoise) reference(desc);
    @(negedge clk);
    job = '0;
    job.desc = desc;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    job_cycles = 0;
    fork
      begin
        fork
          send_headers();
          send_pixels();
          receive(denoise);
        join
      end
      begin
        forever begin
          @(posedge clk);
          job_cycles++;
        end
      end
    join_any
    disable fork;
    repeat (4) @(posedge clk);
    if (!idle) begin
      $display("ERROR: not idle after the job");
      errors++;
    end
    $display("job %0dx%0d denoise %0d bayer %0d h %0d gaps %0d/%0d: %0d cycles, %0d errors so far",
             width, height, denoise, bayer, desc.denoise_h, in_gap, out_gap, job_cycles, errors);
  endtask

  // a flush in the middle of a rectangle returns the unit to its reset state
  task automatic flushed_job(int unsigned cycles);
    width  = 96;
    height = 70;
    make_frame(77, 1'b1);
    @(negedge clk);
    job = '0;
    job.desc = make_desc(1'b1, 0);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    fork
      send_headers();
      send_pixels();
      begin
        @(negedge clk);
        rect_out_ready = 1'b1;
        px_out_ready   = 1'b1;
        repeat (cycles) @(negedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    rect_in_valid  = 1'b0;
    px_in_valid    = 1'b0;
    rect_out_ready = 1'b0;
    px_out_ready   = 1'b0;
    flush          = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    @(negedge clk);
    if (!idle || rect_out_valid || px_out_valid) begin
      $display("ERROR: not idle after a flush");
      errors++;
    end
    $display("flush after %0d cycles done, %0d errors so far", cycles, errors);
  endtask

  initial begin
    int unsigned seed = 1;
    int unsigned slots;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    start          = 1'b0;
    flush          = 1'b0;
    job            = '0;
    rect_in_valid  = 1'b0;
    rect_in        = '0;
    px_in_valid    = 1'b0;
    px_in          = '0;
    rect_out_ready = 1'b0;
    px_out_ready   = 1'b0;
    // the reset falls before the first clock edge, because the gated flops see no clock in reset
    // and the checker is live until it is asserted
    #0.5;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // one slot a cycle across rows and tiles without gaps
    in_gap  = 0;
    out_gap = 0;
    run_job(64, 64, 1'b1, 0, 1, 1'b1);
    run_job(128, 96, 1'b1, 1, 2, 1'b0);
    slots = job_slots(128, 96);
    $display("128x96 job took %0d cycles for %0d slots", job_cycles, slots);
    if (job_cycles > slots + 100) begin
      $display("ERROR: 128x96 job took %0d cycles for %0d slots", job_cycles, slots);
      errors++;
    end

    // 2-pixel last tile columns, short last tile rows, all four phases
    in_gap  = 30;
    out_gap = 30;
    run_job(66, 70, 1'b1, 1, 3, 1'b1);
    run_job(98, 130, 1'b1, 2, 4, 1'b1);
    in_gap  = 5;
    out_gap = 60;
    run_job(158, 100, 1'b1, 3, 5, 1'b1);
    run_job(96, 64, 1'b0, 0, 6, 1'b0);
    flushed_job(700);
    in_gap  = 10;
    out_gap = 10;
    run_job(66, 98, 1'b1, 3, 7, 1'b1);
    flushed_job(2345);
    run_job(290, 68, 1'b1, 2, 8, 1'b1);

    // back to back, widths changing
    in_gap  = 0;
    out_gap = 20;
    run_job(130, 66, 1'b1, 0, 9, 1'b1);
    run_job(66, 66, 1'b1, 1, 10, 1'b1);
    run_job(64, 64, 1'b0, 2, 11, 1'b0);
    run_job(98, 70, 1'b1, 2, 12, 1'b1);

    // the full row carry depth
    in_gap  = 5;
    out_gap = 5;
    run_job(MAX_WIDTH, 66, 1'b1, 3, 13, 1'b1, 1'b1);

    $display("%0d of %0d neighbor taps refused, %0d of the expected pixels changed", excluded,
             taps_seen, changed);
    if (excluded == 0 || excluded == taps_seen || changed == 0) begin
      $display("ERROR: the scenes do not exercise the neighbor test");
      errors++;
    end
    if (errors == 0 && checked > 0) begin
      $display("PASS tb_denoise: %0d pixels checked", checked);
    end else begin
      $display("FAIL tb_denoise: %0d errors in %0d pixels", errors, checked);
    end
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_denoise: time-out");
    $finish;
  end

endmodule
