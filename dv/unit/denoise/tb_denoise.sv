module tb_denoise;
  import tcn_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MaxWidth = 160;
  localparam int unsigned MaxHeight = 136;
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

  // reference model
  function automatic int mirror(int position, int size);
    if (position < 0) return -position;
    if (position >= size) return 2 * (size - 1) - position;
    return position;
  endfunction

  function automatic void reference(tcn_desc_t desc);
    longint unsigned recip[10] = '{0, 16777216, 8388608, 5592405, 4194304, 3355443, 2796203, 2396745,
                                   2097152, 1864135};
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        longint centre = value[y][x];
        int channel = 2 * (y % 2) + (x % 2);
        longint a = desc.frame[desc.ref_index].noise_a[channel];
        longint b = desc.frame[desc.ref_index].noise_b[channel];
        longint code = centre >> 4;
        longint variance;
        longint sum = centre;
        int count = 1;
        longint mean;
        longint strength;
        longint result;
        int index;
        if (code > 65535) code = 65535;
        variance = ((a * code) >> 8) + b;
        if (variance < 1) variance = 1;
        for (int dy = -2; dy <= 2; dy += 2) begin
          for (int dx = -2; dx <= 2; dx += 2) begin
            longint other;
            longint distance;
            if (dy == 0 && dx == 0) continue;
            other = value[mirror(y+dy, height)][mirror(x+dx, width)];
            distance = (other > centre ? other - centre : centre - other) >> 4;
            if (distance > 65535) distance = 65535;
            if (16 * distance * distance < longint'(desc.denoise_h) * variance) begin
              sum += other;
              count++;
            end
          end
        end
        mean  = (sum * longint'(recip[count]) + (64'd1 << 23)) >>> 24;
        index = wsum[y][x] >> 7;
        if (index > 15) index = 15;
        strength = desc.denoise_strength[index];
        result   = centre + ((strength * (mean - centre) + 128) >>> 8);
        if (result < 0) result = 0;
        if (result > OutMax) result = OutMax;
        expected[y][x] = int'(result);
      end
    end
  endfunction

  // scene: smooth ramps with noise, edges and a few highlights
  function automatic void make_frame(int unsigned seed);
    int unsigned level = $urandom(seed);
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        int base = (x * 3000 + y * 1700) + ((x > int'(width / 2)) ? 200000 : 0);
        int noise = int'($urandom_range(0, 8000)) - 4000;
        int v = base + noise + int'(level % 5000);
        if ($urandom_range(0, 63) == 0) v = int'($urandom_range(0, OutMax));
        if (v < 0) v = 0;
        if (v > int'(OutMax)) v = OutMax;
        value[y][x] = v;
        wsum[y][x] = $urandom_range(0, 2048);
        written[y][x] = 0;
      end
    end
  endfunction

  function automatic tcn_desc_t make_desc(bit denoise);
    tcn_desc_t desc = '0;
    desc.width = WIDTH_W'(width);
    desc.height = HEIGHT_W'(height);
    desc.en.denoise = denoise;
    desc.ref_index = FRAME_W'($urandom_range(0, 2));
    desc.frames = 3;
    desc.denoise_h = 8'($urandom_range(0, 255));
    for (int i = 0; i < 16; i++) desc.denoise_strength[i] = 8'($urandom_range(0, 255));
    for (int f = 0; f < MAX_FRAMES; f++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        desc.frame[f].noise_a[c] = NOISE_W'($urandom_range(0, 65535));
        desc.frame[f].noise_b[c] = NOISE_W'($urandom_range(0, 65535));
      end
    end
    // the model edge cases: a zero variance floor and full strength
    if ($urandom_range(0, 3) == 0) begin
      desc.frame[desc.ref_index].noise_a = '0;
      desc.frame[desc.ref_index].noise_b = '0;
    end
    if ($urandom_range(0, 3) == 0) desc.denoise_strength[0] = 8'd255;
    return desc;
  endfunction

  // merge side
  task automatic send_tiles();
    int unsigned columns = (width + TILE - 1) / TILE;
    int unsigned rows = (height + TILE - 1) / TILE;
    for (int k = 0; k < int'(rows); k++) begin
      for (int j = 0; j < int'(columns); j++) begin
        int tile_width = (j == int'(columns) - 1) ? int'(width) - TILE * j : TILE;
        int tile_height = (k == int'(rows) - 1) ? int'(height) - TILE * k : TILE;
        @(negedge clk);
        rect_in_valid = 1'b1;
        rect_in.x = WIDTH_W'(TILE * j);
        rect_in.y = HEIGHT_W'(TILE * k);
        rect_in.width = RECT_DIM_W'(tile_width);
        rect_in.height = RECT_DIM_W'(tile_height);
        rect_in.last = (k == int'(rows) - 1) && (j == int'(columns) - 1);
        #0.5;
        while (!rect_in_ready) begin
          @(negedge clk);
          #0.5;
        end
        @(posedge clk);
        @(negedge clk);
        rect_in_valid = 1'b0;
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
        @(negedge clk);
        px_in_valid = 1'b0;
      end
    end
  endtask

  // writer side
  int unsigned next_x;
  int unsigned next_y;
  int unsigned row_height;
  bit          job_done;

  task automatic receive(bit denoise);
    bit done = 0;
    next_x = 0;
    next_y = 0;
    row_height = 0;
    while (!done) begin
      tcn_rect_t rect;
      tcn_px_beat_t beat;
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
      row_height = rect.height;
      if (next_x >= width) begin
        next_x = 0;
        next_y = rect.y + row_height;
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

  task automatic run_job(int unsigned job_width, int unsigned job_height, bit denoise,
                         int unsigned seed);
    tcn_desc_t desc;
    width  = job_width;
    height = job_height;
    make_frame(seed);
    desc = make_desc(denoise);
    if (denoise) reference(desc);
    @(negedge clk);
    job = '0;
    job.desc = desc;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    fork
      send_tiles();
      receive(denoise);
    join
    repeat (4) @(posedge clk);
    if (!idle) begin
      $display("ERROR: not idle after the job");
      errors++;
    end
    $display("job %0dx%0d denoise %0d gaps %0d/%0d done, %0d errors so far", width, height,
             denoise, in_gap, out_gap, errors);
  endtask

  // a flush in the middle of a job returns the unit to its reset state
  task automatic flushed_job();
    width  = 96;
    height = 64;
    make_frame(77);
    @(negedge clk);
    job = '0;
    job.desc = make_desc(1'b1);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    fork
      begin
        send_tiles();
      end
      begin
        @(negedge clk);
        rect_out_ready = 1'b1;
        px_out_ready   = 1'b1;
        repeat (700) @(negedge clk);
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
    if (!idle) begin
      $display("ERROR: not idle after a flush");
      errors++;
    end
  endtask

  // bypass cycles per pixel pair for the rate check
  int unsigned cycles;

  initial begin
    int unsigned seed = 1;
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
    // a falling edge is needed, because the gated flops see no clock in reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    in_gap  = 0;
    out_gap = 0;
    run_job(64, 64, 1'b1, 1);
    cycles = 0;
    fork
      run_job(128, 96, 1'b1, 2);
      begin
        forever begin
          @(posedge clk);
          cycles++;
        end
      end
    join_any
    disable fork;
    // the stream must keep up with two pixels per cycle
    if (cycles > 128 * 96 / 2 * 110 / 100 + 600) begin
      $display("ERROR: 128x96 job took %0d cycles", cycles);
      errors++;
    end
    $display("128x96 job took %0d cycles for %0d pairs", cycles, 128 * 96 / 2);
    in_gap  = 30;
    out_gap = 30;
    run_job(70, 66, 1'b1, 3);
    run_job(98, 130, 1'b1, 4);
    in_gap  = 5;
    out_gap = 60;
    run_job(158, 100, 1'b1, 5);
    run_job(96, 64, 1'b0, 6);
    flushed_job();
    in_gap  = 10;
    out_gap = 10;
    run_job(66, 98, 1'b1, 7);
    run_job(64, 64, 1'b0, 8);

    if (errors == 0 && checked > 0) begin
      $display("PASS tb_denoise: %0d pixels checked", checked);
    end else begin
      $display("FAIL tb_denoise: %0d errors in %0d pixels", errors, checked);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_denoise: time-out");
    $display("fill %0d body %0d filled %0d scan %0d carry %0d inflight %0d rect %0d,%0d px %0d/%0d",
             dut.fill_active_q, dut.body_pending_q, dut.filled_q, dut.scan_active, dut.carry_busy,
             dut.in_flight_q, dut.rect_valid, rect_out_ready, dut.out_valid, px_out_ready);
    $display("count %0d issue %0d gate %0d valid %b taps %0d", dut.out_count, dut.issue,
             dut.gate_enable, dut.g_lanes[0].u_filter.valid_q, dut.taps_valid);
    $finish;
  end

endmodule
