module tb_ltm_apply;

  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_ltm_pkg::*;

  import "DPI-C" function string tb_ltm_env(input string name);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = AXI_DATA_W / 8;
  localparam int unsigned WordsPerBeat = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // device under test
  logic             flush = 1'b0;
  tcn_ltm_job_t     job = '0;
  tcn_ltm_curves_t  curves = '0;
  logic             pass_start = 1'b0;
  tcn_ltm_pass_t    pass = '0;
  logic             done;
  logic             quad_valid = 1'b0;
  logic             quad_ready;
  tcn_ltm_quad_t    quad = '0;
  logic             plane_valid = 1'b0;
  logic             plane_ready;
  tcn_ltm_rd_beat_t plane_beat = '0;
  logic             wr_beat_valid;
  logic             wr_beat_ready = 1'b0;
  tcn_ltm_wbeat_t   wr_beat;
  logic             wr_burst_valid;
  logic             wr_burst_ready = 1'b0;
  tcn_ltm_wburst_t  wr_burst;

  tcn_ltm_apply u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .job_i           (job),
      .curves_i        (curves),
      .pass_start_i    (pass_start),
      .pass_i          (pass),
      .done_o          (done),
      .quad_valid_i    (quad_valid),
      .quad_ready_o    (quad_ready),
      .quad_i          (quad),
      .plane_valid_i   (plane_valid),
      .plane_ready_o   (plane_ready),
      .plane_beat_i    (plane_beat),
      .wr_beat_valid_o (wr_beat_valid),
      .wr_beat_ready_i (wr_beat_ready),
      .wr_beat_o       (wr_beat),
      .wr_burst_valid_o(wr_burst_valid),
      .wr_burst_ready_i(wr_burst_ready),
      .wr_burst_o      (wr_burst)
  );

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("%%Error at cycle %0d: %s", cycle, message);
    end
  endfunction

  // case settings
  typedef struct {
    string name;
    int kind;
    int width;
    int height;
    int in_16;
    int out_14;
    int p_in;
    int p_out;
    int shift;
    int gain_min;
    int gain_max;
    int gain_in;
    longint out_base;
    longint out_stride;
    int range_table[RANGE_POINTS];
  } setting_t;

  setting_t                      setting;
  logic     [G_W-1:0]            quad_g0    [$];
  logic     [    3:0][RAW_W-1:0] quad_px    [$];
  logic     [   31:0]            plane_words[$];
  logic     [   15:0]            expected   [$];

  function automatic void read_case(string folder);
    int    file;
    string key;
    int    code;
    file = $fopen({folder, "/config.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/config.txt", folder);
    end
    setting.name = folder;
    while ($fscanf(
        file, "%s", key
    ) == 1) begin
      case (key)
        "kind": code = $fscanf(file, "%d", setting.kind);
        "width": code = $fscanf(file, "%d", setting.width);
        "height": code = $fscanf(file, "%d", setting.height);
        "in_16": code = $fscanf(file, "%d", setting.in_16);
        "out_14": code = $fscanf(file, "%d", setting.out_14);
        "p_in": code = $fscanf(file, "%d", setting.p_in);
        "p_out": code = $fscanf(file, "%d", setting.p_out);
        "shift": code = $fscanf(file, "%d", setting.shift);
        "gain_min": code = $fscanf(file, "%d", setting.gain_min);
        "gain_max": code = $fscanf(file, "%d", setting.gain_max);
        "gain_in": code = $fscanf(file, "%d", setting.gain_in);
        "out_base": code = $fscanf(file, "%d", setting.out_base);
        "out_stride": code = $fscanf(file, "%d", setting.out_stride);
        "range": begin
          for (int i = 0; i < RANGE_POINTS; i++) begin
            code = $fscanf(file, "%d", setting.range_table[i]);
          end
        end
        default: $fatal(1, "%s/config.txt: unknown setting %s", folder, key);
      endcase
      if (code != 1) begin
        $fatal(1, "%s/config.txt: no value for %s", folder, key);
      end
    end
    $fclose(file);

    quad_g0.delete();
    quad_px.delete();
    file = $fopen({folder, "/quads.hex"}, "r");
    forever begin
      int g0;
      int p0;
      int p1;
      int p2;
      int p3;
      if ($fscanf(file, "%h %h %h %h %h", g0, p0, p1, p2, p3) != 5) begin
        break;
      end
      quad_g0.push_back(G_W'(g0));
      quad_px.push_back({RAW_W'(p3), RAW_W'(p2), RAW_W'(p1), RAW_W'(p0)});
    end
    $fclose(file);

    plane_words.delete();
    if (setting.gain_in != 0) begin
      file = $fopen({folder, "/plane.hex"}, "r");
      forever begin
        int word;
        if ($fscanf(file, "%h", word) != 1) begin
          break;
        end
        plane_words.push_back(word);
      end
      $fclose(file);
    end

    expected.delete();
    file = $fopen({folder, "/expect.hex"}, "r");
    forever begin
      int value;
      if ($fscanf(file, "%h", value) != 1) begin
        break;
      end
      expected.push_back(16'(value));
    end
    $fclose(file);

    if (quad_g0.size() != setting.width * setting.height / 4
        || expected.size() != setting.width * setting.height
        || plane_words.size() != setting.gain_in * ((setting.width + 2) / 4)
                                                 * ((setting.height + 2) / 4)) begin
      $fatal(1, "%s: %0d quads, %0d plane words and %0d pixels do not fit %0d x %0d", folder,
             quad_g0.size(), plane_words.size(), expected.size(), setting.width, setting.height);
    end
  endfunction

  // timing of the channels
  int   quad_gap_pct;
  int   plane_gap_pct;
  int   beat_ready_pct;
  int   burst_ready_pct;
  logic stop_drivers = 1'b0;

  logic quad_ready_seen;
  logic plane_ready_seen;

  always @(posedge clk) begin
    quad_ready_seen  <= quad_ready;
    plane_ready_seen <= plane_ready;
  end

  initial begin
    forever begin
      @(negedge clk);
      wr_beat_ready  = ($urandom % 100) < beat_ready_pct;
      wr_burst_ready = ($urandom % 100) < burst_ready_pct;
    end
  end

  // quads in raster order, closing a chunk every 64 or 128 pixels and at the row end
  longint unsigned first_quad_cycle;
  longint unsigned last_quad_cycle;

  task automatic send_quads(int count_limit);
    int quad_width = setting.width / 2;
    int quad_height = setting.height / 2;
    int chunk_quads = (setting.in_16 != 0) ? CHUNK_QUADS_16 : CHUNK_QUADS_32;
    int index = 0;
    for (int y = 0; y < quad_height; y++) begin
      for (int x = 0; x < quad_width; x++) begin
        if (stop_drivers || index == count_limit) begin
          return;
        end
        while (($urandom % 100) < quad_gap_pct) begin
          @(negedge clk);
        end
        quad.px         = quad_px[index];
        quad.g0         = quad_g0[index];
        quad.x          = QX_W'(x);
        quad.y          = QY_W'(y);
        quad.x_last     = (x == quad_width - 1);
        quad.y_last     = (y == quad_height - 1);
        quad.chunk_last = quad.x_last || ((x % chunk_quads) == chunk_quads - 1);
        quad_valid      = 1'b1;
        do begin
          @(negedge clk);
        end while (!quad_ready_seen && !stop_drivers);
        if (index == 0) begin
          first_quad_cycle = cycle;
        end
        last_quad_cycle = cycle;
        quad_valid = 1'b0;
        index++;
      end
    end
  endtask

  // gain-plane rows, padded to whole beats with junk
  task automatic send_plane();
    int plane_width = (setting.width + 2) / 4;
    int plane_height = (setting.height + 2) / 4;
    int row_beats = (plane_width + WordsPerBeat - 1) / WordsPerBeat;
    for (int y = 0; y < plane_height; y++) begin
      for (int b = 0; b < row_beats; b++) begin
        if (stop_drivers) begin
          return;
        end
        while (($urandom % 100) < plane_gap_pct) begin
          @(negedge clk);
        end
        for (int w = 0; w < WordsPerBeat; w++) begin
          int col = b * WordsPerBeat + w;
          plane_beat.data[32*w+:32] = (col < plane_width) ? plane_words[y*plane_width+col]
                                                          : $urandom;
        end
        plane_beat.bottom     = 1'b0;
        plane_beat.row_last   = (b == row_beats - 1);
        plane_beat.chunk_last = plane_beat.row_last || ((b % CHUNK_BEATS) == CHUNK_BEATS - 1);
        plane_beat.frame_last = plane_beat.row_last && (y == plane_height - 1);
        plane_valid           = 1'b1;
        do begin
          @(negedge clk);
        end while (!plane_ready_seen && !stop_drivers);
        plane_valid = 1'b0;
      end
    end
  endtask

  // write client monitor
  tcn_ltm_wbeat_t  beats             [$];
  tcn_ltm_wburst_t bursts            [$];
  longint unsigned last_burst_cycle;
  longint unsigned done_cycle;
  int              done_count = 0;
  int              done_base;
  logic            monitor_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (wr_beat_valid && wr_beat_ready) begin
        if (!monitor_on) begin
          fail("write beat outside a pass");
        end
        beats.push_back(wr_beat);
      end
      if (wr_burst_valid && wr_burst_ready) begin
        if (!monitor_on) begin
          fail("burst outside a pass");
        end
        bursts.push_back(wr_burst);
        last_burst_cycle <= cycle;
      end
      if (done) begin
        done_count <= done_count + 1;
        done_cycle <= cycle;
      end
      if (!monitor_on && (quad_valid && quad_ready || plane_valid && plane_ready)) begin
        fail("input taken outside a pass");
      end
    end
  end

  // pass control
  task automatic start_pass();
    @(negedge clk);
    job                   = '0;
    job.desc.ctrl.seq     = (setting.kind == PASS_FUSED) ? SEQ_FUSED : SEQ_THREE_PASS;
    job.desc.ctrl.in_16   = setting.in_16[0];
    job.desc.ctrl.out_14  = setting.out_14[0];
    job.desc.ctrl.gain_in = setting.gain_in[0];
    job.desc.width        = LTM_WIDTH_W'(setting.width);
    job.desc.height       = LTM_HEIGHT_W'(setting.height);
    job.desc.in_pedestal  = RAW_W'(setting.p_in);
    job.desc.out_pedestal = OUT_MAX_W'(setting.p_out);
    job.desc.out_shift    = OUT_SHIFT_W'(setting.shift);
    job.desc.gain_min     = LOG_GAIN_W'(setting.gain_min);
    job.desc.gain_max     = LOG_GAIN_W'(setting.gain_max);
    job.desc.out_base     = AXI_ADDR_W'(setting.out_base);
    job.desc.out_stride   = STRIDE_W'(setting.out_stride);
    curves                = '0;
    for (int i = 0; i < RANGE_POINTS; i++) begin
      curves.range[i] = RANGE_W'(setting.range_table[i]);
    end
    pass                     = '0;
    pass.kind                = tcn_ltm_pass_e'(setting.kind);
    pass.gain_in             = setting.gain_in[0];
    pass.last                = (setting.kind == PASS_APPLY);
    pass.rd[RD_RAW].enable   = 1'b1;
    pass.rd[RD_RAW].chunked  = 1'b1;
    pass.rd[RD_PLANE].enable = setting.gain_in[0];
    beats.delete();
    bursts.delete();
    done_base    = done_count;
    monitor_on   = 1'b1;
    stop_drivers = 1'b0;
    pass_start   = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;
  endtask

  // bursts the specification asks for, in chunk order
  typedef struct {
    longint addr;
    int beats;
  } want_t;

  function automatic void expected_bursts(ref want_t wants[$]);
    int chunk_px = (setting.in_16 != 0) ? 2 * CHUNK_QUADS_16 : 2 * CHUNK_QUADS_32;
    int chunks = (setting.width + chunk_px - 1) / chunk_px;
    wants.delete();
    for (int y = 0; y < setting.height / 2; y++) begin
      for (int c = 0; c < chunks; c++) begin
        for (int r = 0; r < 2; r++) begin
          int     first = c * chunk_px;
          int     count = (setting.width - first < chunk_px) ? setting.width - first : chunk_px;
          longint addr = setting.out_base + (2 * y + r) * setting.out_stride + 2 * first;
          int     left = (2 * count + BeatBytes - 1) / BeatBytes;
          while (left > 0) begin
            int page = int'((PageBytes - (addr % PageBytes)) / BeatBytes);
            int len = (left < page) ? left : page;
            wants.push_back('{addr: addr, beats: len});
            addr += len * BeatBytes;
            left -= len;
          end
        end
      end
    end
  endfunction

  // compare the bursts and bytes with the model's output
  task automatic check_output();
    want_t wants[$];
    bit    written[longint];
    int    beat_index = 0;
    int    data_errors = 0;
    int    strobe_errors = 0;
    longint row_bytes = 2 * setting.width;

    expected_bursts(wants);
    if (bursts.size() != wants.size()) begin
      fail($sformatf("%s: %0d bursts, %0d expected", setting.name, bursts.size(), wants.size()));
    end
    for (int i = 0; i < bursts.size() && i < wants.size(); i++) begin
      if (64'(bursts[i].addr) != wants[i].addr || int'(bursts[i].len) + 1 != wants[i].beats) begin
        fail($sformatf(
             "%s: burst %0d at %h of %0d beats, expected %h of %0d",
             setting.name,
             i,
             bursts[i].addr,
             bursts[i].len + 1,
             wants[i].addr,
             wants[i].beats
             ));
        break;
      end
    end

    foreach (bursts[i]) begin
      for (int k = 0; k <= int'(bursts[i].len); k++) begin
        tcn_ltm_wbeat_t beat;
        longint addr = longint'(bursts[i].addr) + k * BeatBytes;
        if (beat_index >= beats.size()) begin
          fail($sformatf("%s: burst %0d has no beat %0d", setting.name, i, k));
          break;
        end
        beat = beats[beat_index++];
        for (int b = 0; b < BeatBytes; b++) begin
          longint byte_addr = addr + b;
          longint offset = byte_addr - setting.out_base;
          longint row = offset / setting.out_stride;
          longint col = offset % setting.out_stride;
          bit     in_row = (offset >= 0) && (row < setting.height) && (col < row_bytes);
          if (beat.strb[b] != in_row) begin
            strobe_errors++;
            if (strobe_errors <= 5) begin
              fail($sformatf("%s: strobe of byte %h is %0d", setting.name, byte_addr, beat.strb[b]
                   ));
            end
          end else if (in_row) begin
            logic [15:0] want;
            want = expected[row*setting.width+col/2];
            if (written.exists(byte_addr)) begin
              fail($sformatf("%s: byte %h written twice", setting.name, byte_addr));
            end
            written[byte_addr] = 1'b1;
            if (beat.data[8*b+:8] != want[8*(col%2)+:8]) begin
              data_errors++;
              if (data_errors <= 10) begin
                fail($sformatf(
                     "%s: pixel (%0d, %0d) byte %0d is %h, model %h",
                     setting.name,
                     col / 2,
                     row,
                     col % 2,
                     beat.data[8*b+:8],
                     want[8*(col%2)+:8]
                     ));
              end
            end
          end
        end
      end
    end

    if (beat_index != beats.size()) begin
      fail($sformatf("%s: %0d beats for bursts of %0d", setting.name, beats.size(), beat_index));
    end
    if (written.num() != 2 * setting.width * setting.height) begin
      fail($sformatf(
           "%s: %0d of %0d output bytes written",
           setting.name,
           written.num(),
           2 * setting.width * setting.height
           ));
    end
    if (data_errors != 0 || strobe_errors != 0) begin
      fail($sformatf(
           "%s: %0d bytes differ from the model, %0d strobes wrong",
           setting.name,
           data_errors,
           strobe_errors
           ));
    end
    if (done_count - done_base != 1 || done_cycle <= last_burst_cycle) begin
      fail($sformatf(
           "%s: %0d done pulses, at %0d after the last burst at %0d",
           setting.name,
           done_count - done_base,
           done_cycle,
           last_burst_cycle
           ));
    end
  endtask

  task automatic run_case(string folder);
    longint unsigned start_cycle;
    int              limit_cycles;
    read_case(folder);
    limit_cycles = 20000 + 20 * setting.width * setting.height / 4;
    start_pass();
    start_cycle = cycle;
    fork
      send_quads(-1);
      if (setting.gain_in != 0) begin
        send_plane();
      end
      begin
        while (done_count == done_base && cycle - start_cycle < longint'(limit_cycles)) begin
          @(negedge clk);
        end
        if (done_count == done_base) begin
          fail($sformatf("%s: no done after %0d cycles", setting.name, limit_cycles));
          stop_drivers = 1'b1;
        end
      end
    join
    repeat (20) @(negedge clk);
    monitor_on = 1'b0;
    check_output();
    $display(
        "%-16s %5d x %-4d %s %0d cycles, %.3f cycles per quad", setting.name, setting.width,
        setting.height, (setting.gain_in != 0) ? "plane   " : "no plane", done_cycle - start_cycle,
        real'(last_quad_cycle - first_quad_cycle) / real'(setting.width * setting.height / 4));
  endtask

  // a pass the unit takes no part in leaves its ports quiet
  task automatic foreign_pass(tcn_ltm_pass_e kind);
    int base;
    @(negedge clk);
    base        = done_count;
    pass        = '0;
    pass.kind   = kind;
    pass_start  = 1'b1;
    quad_valid  = 1'b1;
    plane_valid = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;
    repeat (50) @(negedge clk);
    quad_valid  = 1'b0;
    plane_valid = 1'b0;
    if (done_count != base) begin
      fail("done in a pass without the apply");
    end
  endtask

  // a flush in the middle of a pass returns the unit to its reset state
  task automatic flush_pass(string folder, int quads);
    read_case(folder);
    start_pass();
    fork
      send_quads(quads);
      if (setting.gain_in != 0) begin
        send_plane();
      end
      begin
        repeat (4 * quads) @(negedge clk);
        stop_drivers = 1'b1;
      end
    join
    @(negedge clk);
    quad_valid  = 1'b0;
    plane_valid = 1'b0;
    flush       = 1'b1;
    monitor_on  = 1'b0;
    @(negedge clk);
    flush = 1'b0;
    repeat (10) @(negedge clk);
    if (quad_ready || plane_ready || wr_beat_valid || wr_burst_valid) begin
      fail("unit busy after a flush");
    end
    $display("%-16s flushed after %0d quads", setting.name, quads);
  endtask

  string cases_folder;
  string names[$];

  initial begin
    int seed;
    int file;
    string name;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("cases=%s", cases_folder)) begin
      cases_folder = tb_ltm_env("LTM_APPLY_CASES");
    end
    if (cases_folder == "") begin
      cases_folder = "build/ltm_apply/cases";
    end
    file = $fopen({cases_folder, "/cases.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/cases.txt", cases_folder);
    end
    while ($fscanf(
        file, "%s", name
    ) == 1) begin
      names.push_back(name);
    end
    $fclose(file);

    // the reset falls at the start, as at power-up, so flops behind a closed clock gate see it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // full rate first, then random gaps and backpressure
    quad_gap_pct    = 0;
    plane_gap_pct   = 0;
    beat_ready_pct  = 100;
    burst_ready_pct = 100;
    foreach (names[i]) begin
      run_case({cases_folder, "/", names[i]});
    end

    quad_gap_pct    = 40;
    plane_gap_pct   = 30;
    beat_ready_pct  = 70;
    burst_ready_pct = 70;
    foreach (names[i]) begin
      if (i % 2 == 1) begin
        foreign_pass(PASS_RECON);
      end
      run_case({cases_folder, "/", names[i]});
    end

    foreign_pass(PASS_PYRAMID);
    flush_pass({cases_folder, "/", names[0]}, 300);
    run_case({cases_folder, "/", names[0]});
    flush_pass({cases_folder, "/", names[1]}, 7);
    run_case({cases_folder, "/", names[1]});

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
