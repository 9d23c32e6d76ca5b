module tb_ltm_recon;

  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_STRB_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_ltm_pkg::*;

  import "DPI-C" function string tb_ltm_env(input string name);

  localparam int unsigned MaxBeats = 65536;
  localparam int unsigned MaxWords = 65536;
  localparam int unsigned CurveWords = BASE_POINTS + DETAIL_CURVES * DETAIL_POINTS + RANGE_POINTS;
  localparam int unsigned Streams = 3;
  localparam int unsigned StreamFine = 0;
  localparam int unsigned StreamCoarse = 1;
  localparam int unsigned StreamCoarseE = 2;
  localparam int unsigned PassTimeout = 400000;
  localparam longint unsigned Page = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic flush = 1'b0;
  tcn_ltm_job_t job;
  tcn_ltm_curves_t curves;
  logic pass_start = 1'b0;
  tcn_ltm_pass_t pass;
  logic done;

  logic [Streams-1:0] src_valid;
  logic [Streams-1:0] src_ready;
  tcn_ltm_rd_beat_t [Streams-1:0] src_beat;

  logic wr_beat_valid;
  logic wr_beat_ready;
  tcn_ltm_wbeat_t wr_beat;
  logic wr_burst_valid;
  logic wr_burst_ready;
  tcn_ltm_wburst_t wr_burst;

  always #1 clk = ~clk;

  tcn_ltm_recon u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .job_i           (job),
      .curves_i        (curves),
      .pass_start_i    (pass_start),
      .pass_i          (pass),
      .done_o          (done),
      .fine_valid_i    (src_valid[StreamFine]),
      .fine_ready_o    (src_ready[StreamFine]),
      .fine_beat_i     (src_beat[StreamFine]),
      .coarse_valid_i  (src_valid[StreamCoarse]),
      .coarse_ready_o  (src_ready[StreamCoarse]),
      .coarse_beat_i   (src_beat[StreamCoarse]),
      .coarse_e_valid_i(src_valid[StreamCoarseE]),
      .coarse_e_ready_o(src_ready[StreamCoarseE]),
      .coarse_e_beat_i (src_beat[StreamCoarseE]),
      .wr_beat_valid_o (wr_beat_valid),
      .wr_beat_ready_i (wr_beat_ready),
      .wr_beat_o       (wr_beat),
      .wr_burst_valid_o(wr_burst_valid),
      .wr_burst_ready_i(wr_burst_ready),
      .wr_burst_o      (wr_burst)
  );

  bind tcn_ltm_recon tcn_ltm_recon_checker u_checker (.*);

  // case settings
  string root;
  string folder;
  int levels;
  int width[MAX_LEVELS+1];
  int height[MAX_LEVELS+1];
  longint unsigned e_base[MAX_LEVELS+1];
  int e_stride[MAX_LEVELS+1];
  int beat_ready_pct;
  int burst_ready_pct;
  int valid_pct;
  int flush_at;
  int passes[$];

  int errors;
  longint unsigned cycle;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // stream sources: rows of beats, held until taken
  logic [AXI_DATA_W-1:0] fine_mem[MaxBeats];
  logic [AXI_DATA_W-1:0] coarse_mem[MaxBeats];
  logic [AXI_DATA_W-1:0] coarse_e_mem[MaxBeats];
  int src_rows[Streams];
  int src_row_beats[Streams];
  int src_index[Streams];
  bit src_enable[Streams];
  bit src_noise;

  function automatic logic [AXI_DATA_W-1:0] stream_data(int s, int index);
    case (s)
      StreamFine: return fine_mem[index];
      StreamCoarse: return coarse_mem[index];
      default: return coarse_e_mem[index];
    endcase
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < Streams; s++) begin
      int total;
      bit taken;
      total = src_rows[s] * src_row_beats[s];
      taken = src_valid[s] && src_ready[s];
      if (taken) begin
        if (src_noise) begin
          $error("stream %0d taken outside a pass", s);
          errors++;
        end
        src_index[s]++;
      end
      if (src_noise) begin
        src_valid[s] <= 1'b1;
        src_beat[s]  <= {$urandom, $urandom, $urandom, $urandom, 4'($urandom)};
      end else if (!src_enable[s]) begin
        src_valid[s] <= 1'b0;
      end else if (!src_valid[s] || taken) begin
        if (src_index[s] < total && ($urandom % 100) < valid_pct) begin
          src_valid[s]           <= 1'b1;
          src_beat[s].data       <= stream_data(s, src_index[s]);
          src_beat[s].bottom     <= 1'b0;
          src_beat[s].chunk_last <= 1'b0;
          src_beat[s].row_last   <= ((src_index[s] + 1) % src_row_beats[s]) == 0;
          src_beat[s].frame_last <= (src_index[s] + 1) == total;
        end else begin
          src_valid[s] <= 1'b0;
        end
      end
    end
  end

  // write sink: bursts and beats matched in order, bytes kept with a write count
  typedef struct {
    longint unsigned addr;
    int beats;
  } burst_t;

  burst_t burst_queue[$];
  tcn_ltm_wbeat_t beat_queue[$];
  int beat_in_burst;
  byte unsigned mem[longint unsigned];
  int unsigned mem_writes[longint unsigned];
  longint unsigned plane_base;
  int plane_stride;
  int plane_width;
  int plane_height;
  longint unsigned last_burst_addr;
  int bursts_seen;
  int beats_seen;

  function automatic bit in_plane(longint unsigned addr);
    longint unsigned offset;
    if (addr < plane_base) begin
      return 1'b0;
    end
    offset = addr - plane_base;
    return (offset / plane_stride < plane_height) && (offset % plane_stride < 4 * plane_width);
  endfunction

  always_ff @(posedge clk) begin
    wr_beat_ready  <= rst_n && (($urandom % 100) < beat_ready_pct);
    wr_burst_ready <= rst_n && (($urandom % 100) < burst_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (wr_burst_valid && wr_burst_ready) begin
        burst_t burst;
        longint unsigned addr;
        addr = longint'(wr_burst.addr);
        burst.addr = addr;
        burst.beats = int'(wr_burst.len) + 1;
        if ((addr % BEAT_BYTES) != 0 || (addr % Page) + longint'(burst.beats * BEAT_BYTES) > Page) begin
          $error("burst at %h of %0d beats is misaligned or crosses 4 KB", addr, burst.beats);
          errors++;
        end
        if (bursts_seen != 0 && addr <= last_burst_addr) begin
          $error("burst at %h after one at %h", addr, last_burst_addr);
          errors++;
        end
        last_burst_addr = addr;
        bursts_seen++;
        burst_queue.push_back(burst);
      end
      if (wr_beat_valid && wr_beat_ready) begin
        beat_queue.push_back(wr_beat);
        beats_seen++;
      end
      while (burst_queue.size() != 0 && beat_queue.size() != 0) begin
        tcn_ltm_wbeat_t  beat;
        longint unsigned addr;
        beat = beat_queue.pop_front();
        addr = burst_queue[0].addr + longint'(beat_in_burst * BEAT_BYTES);
        for (int b = 0; b < AXI_STRB_W; b++) begin
          if (beat.strb[b]) begin
            if (!in_plane(addr + b)) begin
              $error("byte %h written outside the plane's samples", addr + b);
              errors++;
            end
            mem[addr+b] = beat.data[8*b+:8];
            mem_writes[addr+b] = mem_writes.exists(addr + b) ? mem_writes[addr+b] + 1 : 1;
          end
        end
        beat_in_burst++;
        if (beat_in_burst == burst_queue[0].beats) begin
          beat_in_burst = 0;
          void'(burst_queue.pop_front());
        end
      end
    end
  end

  // case files
  task automatic read_case(string name);
    int fd;
    string line;
    string key;
    int a;
    longint b;
    longint c;
    logic [15:0] words[CurveWords];

    folder = {root, "/", name};
    fd = $fopen({folder, "/case.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/case.txt", folder);
    end
    passes.delete();
    while ($fgets(
        line, fd
    ) != 0) begin
      int fields;
      fields = $sscanf(line, "%s %d %d %d", key, a, b, c);
      case (key)
        "levels": levels = a;
        "size": begin
          width[a]  = int'(b);
          height[a] = int'(c);
        end
        "e_base": e_base[a] = longint'(b);
        "e_stride": e_stride[a] = int'(b);
        "ready": begin
          beat_ready_pct  = a;
          burst_ready_pct = int'(b);
        end
        "valid": valid_pct = a;
        "flush_at": flush_at = a;
        "pass": passes.push_back(a);
        default: begin
          $fatal(1, "unknown line in %s: %s", folder, line);
        end
      endcase
    end
    $fclose(fd);

    $readmemh({folder, "/curves.hex"}, words);
    for (int i = 0; i < BASE_POINTS; i++) begin
      curves.base[i] = words[i];
    end
    for (int k = 0; k < DETAIL_CURVES; k++) begin
      for (int j = 0; j < DETAIL_POINTS; j++) begin
        curves.detail[k][j] = words[BASE_POINTS+k*DETAIL_POINTS+j];
      end
    end
    for (int i = 0; i < RANGE_POINTS; i++) begin
      curves.range[i] = words[BASE_POINTS+DETAIL_CURVES*DETAIL_POINTS+i][RANGE_W-1:0];
    end

    job = '0;
    job.desc.ctrl.levels = LEVEL_W'(levels);
    job.desc.gain_out_base = AXI_ADDR_W'(e_base[1]);
    for (int k = 0; k <= levels; k++) begin
      job.layout.width[k]  = LTM_WIDTH_W'(width[k]);
      job.layout.height[k] = LTM_HEIGHT_W'(height[k]);
    end
    for (int k = 1; k < levels; k++) begin
      job.layout.e_base[k]   = AXI_ADDR_W'(e_base[k]);
      job.layout.e_stride[k] = PLANE_STRIDE_W'(e_stride[k]);
    end
  endtask

  // streams hold their valid and ready low outside a pass
  task automatic idle_noise(int cycles);
    src_noise = 1'b1;
    repeat (cycles) @(posedge clk);
    src_noise = 1'b0;
    @(posedge clk);
  endtask

  task automatic start_pass(int level);
    for (int s = 0; s < Streams; s++) begin
      src_index[s]  = 0;
      src_enable[s] = 1'b0;
    end
    burst_queue.delete();
    beat_queue.delete();
    beat_in_burst = 0;
    mem.delete();
    mem_writes.delete();
    bursts_seen = 0;
    beats_seen = 0;

    pass = '0;
    pass.kind = PASS_RECON;
    pass.level = LEVEL_W'(level);
    pass_start <= 1'b1;
    @(posedge clk);
    pass_start <= 1'b0;
    for (int s = 0; s < Streams; s++) begin
      src_enable[s] = (s != StreamCoarseE) || (level + 1 < levels);
    end
  endtask

  task automatic run_pass(int level);
    logic [31:0] expect_words[MaxWords];
    longint unsigned started;
    int done_count;
    int samples;

    $readmemh($sformatf("%s/fine_%0d.hex", folder, level), fine_mem);
    $readmemh($sformatf("%s/coarse_%0d.hex", folder, level), coarse_mem);
    if (level + 1 < levels) begin
      $readmemh($sformatf("%s/coarse_e_%0d.hex", folder, level), coarse_e_mem);
    end
    $readmemh($sformatf("%s/expect_%0d.hex", folder, level), expect_words);
    src_rows[StreamFine] = height[level];
    src_row_beats[StreamFine] = (2 * width[level] + 15) / 16;
    src_rows[StreamCoarse] = height[level+1];
    src_row_beats[StreamCoarse] = (2 * width[level+1] + 15) / 16;
    src_rows[StreamCoarseE] = height[level+1];
    src_row_beats[StreamCoarseE] = (4 * width[level+1] + 15) / 16;
    plane_base = e_base[level];
    plane_stride = e_stride[level];
    plane_width = width[level];
    plane_height = height[level];
    samples = width[level] * height[level];

    // a flush in flight returns the unit to its reset state, and the pass runs again
    if (flush_at != 0) begin
      start_pass(level);
      repeat (flush_at) @(posedge clk);
      flush <= 1'b1;
      for (int s = 0; s < Streams; s++) begin
        src_enable[s] = 1'b0;
      end
      @(posedge clk);
      flush <= 1'b0;
      idle_noise(8);
      if (wr_beat_valid || wr_burst_valid || done) begin
        $error("unit busy after a flush");
        errors++;
      end
      flush_at = 0;
    end

    started = cycle;
    start_pass(level);
    done_count = 0;
    while (done_count == 0) begin
      @(posedge clk);
      if (done) begin
        done_count++;
      end
      if (cycle - started > PassTimeout) begin
        $fatal(1, "%s level %0d: no done after %0d cycles", folder, level, PassTimeout);
      end
    end
    $display("%s level %0d: %0d samples in %0d cycles", folder, level, samples, cycle - started);

    // every beat was pushed before the done pulse
    if (burst_queue.size() != 0 || beat_queue.size() != 0) begin
      $error("%s level %0d: %0d bursts and %0d beats unmatched at done", folder, level,
             burst_queue.size(), beat_queue.size());
      errors++;
    end
    for (int s = 0; s < Streams; s++) begin
      if (src_enable[s] && src_index[s] != src_rows[s] * src_row_beats[s]) begin
        $error("%s level %0d: stream %0d delivered %0d of %0d beats", folder, level, s,
               src_index[s], src_rows[s] * src_row_beats[s]);
        errors++;
      end
    end

    // plane words against the model
    for (int y = 0; y < plane_height; y++) begin
      for (int x = 0; x < plane_width; x++) begin
        longint unsigned addr;
        logic [31:0] got;
        bit once;
        addr = plane_base + longint'(y * plane_stride + 4 * x);
        once = 1'b1;
        for (int b = 0; b < 4; b++) begin
          if (!mem_writes.exists(addr + b) || mem_writes[addr+b] != 1) begin
            once = 1'b0;
          end else begin
            got[8*b+:8] = mem[addr+b];
          end
        end
        if (!once) begin
          $error("%s level %0d: sample (%0d, %0d) not written exactly once", folder, level, x, y);
          errors++;
        end else if (got !== expect_words[y*plane_width+x]) begin
          $error("%s level %0d: sample (%0d, %0d) is %h, expected %h", folder, level, x, y, got,
                 expect_words[y*plane_width+x]);
          errors++;
        end
      end
    end

    // no second done pulse
    repeat (40) begin
      @(posedge clk);
      if (done) begin
        $error("%s level %0d: second done pulse", folder, level);
        errors++;
      end
    end
  endtask

  initial begin
    int fd;
    int seed;
    string name;
    string cases[$];

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    src_noise = 1'b0;
    for (int s = 0; s < Streams; s++) begin
      src_enable[s] = 1'b0;
      src_index[s] = 0;
      src_rows[s] = 0;
      src_row_beats[s] = 1;
    end
    src_valid = '0;
    src_beat = '0;
    job = '0;
    curves = '0;
    pass = '0;
    beat_ready_pct = 100;
    burst_ready_pct = 100;
    valid_pct = 100;

    if (!$value$plusargs("cases=%s", root)) begin
      root = tb_ltm_env("LTM_RECON_CASES");
    end
    if (root == "") begin
      root = "build/ltm_recon/cases";
    end
    fd = $fopen({root, "/cases.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/cases.txt", root);
    end
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      cases.push_back(name);
    end
    $fclose(fd);

    // the reset falls after time zero, so the asynchronous reset sees an edge
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    foreach (cases[i]) begin
      read_case(cases[i]);
      idle_noise(6);
      foreach (passes[p]) begin
        run_pass(passes[p]);
        idle_noise(4);
      end
    end

    if (errors != 0) begin
      $fatal(1, "tb_ltm_recon: %0d errors", errors);
    end
    $display("tb_ltm_recon: PASS, %0d cases", cases.size());
    $finish;
  end

endmodule
