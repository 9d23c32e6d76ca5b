module tb_motion_est;

  import tcn_pkg::*;

  localparam int unsigned Watchdog = 3000000;
  localparam int Limit = 64;

  typedef struct {
    string name;
    int width;
    int height;
    int frames;
    int ref_index;
    bit align;
    int ceiling;
    int margin;
    longint unsigned in_base;
    int amplitude;
    int noise;
    int shift_x[MAX_FRAMES];
    int shift_y[MAX_FRAMES];
    int right_shift_x[MAX_FRAMES];
    int lower_extra_y[MAX_FRAMES];
    bit all_seed_counts;
    int flat_cols;
    bit need_g2_kept;
    bit need_g2_later;
    bit need_g2_beaten;
    int saturate_frame;
    int vec_ready_pct;
    int req_ready_pct;
    int dat_valid_pct;
    int flush_cycle;
  } job_cfg_t;

  typedef struct {
    int stride;
    int width;
    int height;
    longint unsigned offset;
  } level_t;

  typedef struct {
    longint unsigned addr;
    int len;
  } req_t;

  logic clk;
  logic rst_ni;
  int unsigned seed;
  longint unsigned cycle;
  int errors;

  // dut ports
  logic jc_mg_start;
  tcn_job_t jc_mg_job;
  logic jc_all_halt;
  logic jc_all_flush;
  logic me_jc_idle;
  logic me_tf_vec_valid;
  logic tf_me_vec_ready;
  tcn_vec_t [MAX_FRAMES-1:0] me_tf_vec;
  logic me_tf_rd_req_valid;
  logic tf_me_rd_req_ready;
  tcn_rreq_t me_tf_rd_req;
  logic tf_me_rd_dat_valid;
  logic me_tf_rd_dat_ready;
  tcn_rdat_t tf_me_rd_dat;

  tcn_motion_est u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .jc_mg_start_i       (jc_mg_start),
      .jc_mg_job_i         (jc_mg_job),
      .jc_all_halt_i       (jc_all_halt),
      .jc_all_flush_i      (jc_all_flush),
      .me_jc_idle_o        (me_jc_idle),
      .me_tf_vec_valid_o   (me_tf_vec_valid),
      .tf_me_vec_ready_i   (tf_me_vec_ready),
      .me_tf_vec_o         (me_tf_vec),
      .me_tf_rd_req_valid_o(me_tf_rd_req_valid),
      .tf_me_rd_req_ready_i(tf_me_rd_req_ready),
      .me_tf_rd_req_o      (me_tf_rd_req),
      .tf_me_rd_dat_valid_i(tf_me_rd_dat_valid),
      .me_tf_rd_dat_ready_o(me_tf_rd_dat_ready),
      .tf_me_rd_dat_i      (tf_me_rd_dat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL: watchdog");
      $fatal(1);
    end
  end

  // memory and job state
  logic [15:0] memory[longint unsigned];
  job_cfg_t cfg;
  level_t level[3];
  longint unsigned region_base[MAX_FRAMES];
  tcn_vec_t [MAX_FRAMES-1:0] expected[$];
  req_t pending[$];
  int received;
  int requests;
  int fallbacks;
  int kept;
  int moved;
  int g2_held;
  int g2_kept;
  int g2_later;
  int g2_beaten;
  int g2_visible;
  int g2_later_visible;
  int distinct[3];
  int window_rows;
  int window_errors;
  int shared_rows;

  function automatic int up64(int value);
    return (value + 63) / 64 * 64;
  endfunction

  function automatic int hash(int a, int b, int c, int d);
    int unsigned h;
    h = 32'h9e3779b9 ^ (a * 32'h85ebca6b) ^ (b * 32'hc2b2ae35) ^ (c * 32'h27d4eb2f) ^ (d * 32'h165667b1);
    h = h ^ (h >> 15);
    h = h * 32'h2c1b3c6d;
    h = h ^ (h >> 12);
    h = h * 32'h297a2d39;
    h = h ^ (h >> 15);
    return int'(h & 32'h7fffffff);
  endfunction

  // gray levels: 0 G1, 1 G2, 2 G3
  function automatic void derive_layout();
    int w1, h1, w2, h2, w3, h3, raw_stride;
    longint unsigned region;
    w1 = cfg.width / 2;
    h1 = cfg.height / 2;
    w2 = (cfg.width + 7) / 8;
    h2 = (cfg.height + 7) / 8;
    w3 = (cfg.width + 31) / 32;
    h3 = (cfg.height + 31) / 32;
    raw_stride = up64(3 * cfg.width / 2);
    level[0] = '{
        stride: up64(2 * w1),
        width: w1,
        height: h1,
        offset: longint'(raw_stride) * cfg.height
    };
    level[1] = '{
        stride: up64(2 * w2),
        width: w2,
        height: h2,
        offset: level[0].offset + longint'(level[0].stride) * h1
    };
    level[2] = '{
        stride: up64(2 * w3),
        width: w3,
        height: h3,
        offset: level[1].offset + longint'(level[1].stride) * h2
    };
    region = level[2].offset + longint'(level[2].stride) * h3;
    region = (region + 255) / 256 * 256 + 256 * (hash(cfg.width, cfg.height, 7, 0) % 3);
    for (int f = 0; f < MAX_FRAMES; f++) begin
      region_base[f] = cfg.in_base + longint'(f) * region;
    end
  endfunction

  function automatic int scene(int f, int l, int r, int c);
    int sx, sy, scale, value, rr, cc, amplitude;
    scale = (l == 0) ? 1 : (l == 1) ? 4 : 16;
    sx = (c < level[l].width / 2) ? cfg.shift_x[f] : cfg.right_shift_x[f];
    sy = cfg.shift_y[f] + ((r < level[l].height / 2) ? 0 : cfg.lower_extra_y[f]);
    sx = (sx >= 0) ? (sx + scale / 2) / scale : -((-sx + scale / 2) / scale);
    sy = (sy >= 0) ? (sy + scale / 2) / scale : -((-sy + scale / 2) / scale);
    rr = r + sy;
    cc = c + sx;
    amplitude = (cfg.amplitude > 0) ? cfg.amplitude : 1;
    // left of flat_cols (G1 columns, unshifted) the scene is flat: noise only
    if (c * scale < cfg.flat_cols) amplitude = 1;
    value = 300 + hash(l, rr, cc, 1) % amplitude;
    if (cfg.noise > 0) begin
      value += hash(l, r, c, 100 + f) % cfg.noise;
    end
    if (hash(l, rr, cc, 2) % 19 == 0) begin
      value = cfg.ceiling;
    end
    if ((f == cfg.saturate_frame) && (r * scale >= 16) && (r * scale < 48)
        && (c * scale >= 32) && (c * scale < 80)) begin
      value = cfg.ceiling + (r % 2);
    end
    if (value > cfg.ceiling) begin
      value = cfg.ceiling;
    end
    return value;
  endfunction

  function automatic void fill_memory();
    memory.delete();
    for (int f = 0; f < cfg.frames; f++) begin
      for (int l = 0; l < 3; l++) begin
        for (int r = 0; r < level[l].height; r++) begin
          for (int c = 0; c < level[l].width; c++) begin
            memory[(region_base[f]+level[l].offset+longint'(r)*level[l].stride+2*c)>>1] =
                16'(scene(f, l, r, c));
          end
        end
      end
    end
  endfunction

  function automatic int pixel(int f, int l, int r, int c);
    longint unsigned addr;
    r = (r < 0) ? 0 : (r >= level[l].height) ? level[l].height - 1 : r;
    c = (c < 0) ? 0 : (c >= level[l].width) ? level[l].width - 1 : c;
    addr = (region_base[f] + level[l].offset + longint'(r) * level[l].stride + 2 * c) >> 1;
    return memory.exists(addr) ? int'(memory[addr]) : 0;
  endfunction

  // reference model of one block search around one or more predictions, visited as one
  // sequence in which a repeated prediction is left out. With has_left (Lv exists and is in the
  // window) left_ok tells that Lv was visited and not rejected, and keep_left that the hysteresis
  // rule with the level's margin keeps Lv against the best candidate B.
  function automatic void search(input int f, input int l, input int r0, input int c0,
                                 input int size, input int px[3], input int py[3],
                                 input int predictions, input int radius, input bit limit,
                                 input bit has_left, input int lx, input int ly, input int margin,
                                 output bit found, output int bx, output int by,
                                 output bit left_ok, output bit keep_left);
    int ref_frame, pixels, rows_in, cols_in;
    longint best_sad, best_n, left_sad, left_n;
    ref_frame = cfg.ref_index;
    rows_in = (level[l].height - r0 < size) ? level[l].height - r0 : size;
    cols_in = (level[l].width - c0 < size) ? level[l].width - c0 : size;
    pixels = rows_in * cols_in;
    found = 0;
    left_ok = 0;
    keep_left = 0;
    bx = 0;
    by = 0;
    best_sad = 0;
    best_n = 0;
    left_sad = 0;
    left_n = 0;
    for (int p = 0; p < predictions; p++) begin
      bit repeated;
      repeated = 0;
      for (int q = 0; q < p; q++) begin
        if ((px[q] == px[p]) && (py[q] == py[p])) repeated = 1;
      end
      if (repeated) continue;
      for (int d = 0; d <= radius; d++) begin
        for (int v = -d; v <= d; v++) begin
          for (int u = -d; u <= d; u++) begin
            longint sad, n;
            int cu, cv;
            if ((u != d) && (u != -d) && (v != d) && (v != -d)) continue;
            cu = px[p] + u;
            cv = py[p] + v;
            if (limit && ((cu > Limit) || (cu < -Limit) || (cv > Limit) || (cv < -Limit))) continue;
            sad = 0;
            n   = 0;
            for (int r = r0; r < r0 + rows_in; r++) begin
              for (int c = c0; c < c0 + cols_in; c++) begin
                int x, y;
                x = pixel(ref_frame, l, r, c);
                y = pixel(f, l, r + cv, c + cu);
                if ((x < cfg.ceiling) && (y < cfg.ceiling)) begin
                  sad += (x > y) ? x - y : y - x;
                  n++;
                end
              end
            end
            if (4 * n < pixels) continue;
            if (has_left && (cu == lx) && (cv == ly)) begin
              left_ok  = 1;
              left_sad = sad;
              left_n   = n;
            end
            if (!found || (sad * best_n < best_sad * n)) begin
              found = 1;
              best_sad = sad;
              best_n = n;
              bx = cu;
              by = cv;
            end
          end
        end
      end
    end
    if (left_ok) begin
      keep_left = !(best_sad * left_n + longint'(margin) * best_n * left_n < left_sad * best_n);
    end
  endfunction

  // G3 block across one side of a G2 block, or the one on the other side, or -1 for none
  function automatic int across(int named, int home, int count);
    if ((named >= 0) && (named < count)) return named;
    if ((2 * home - named >= 0) && (2 * home - named < count)) return 2 * home - named;
    return -1;
  endfunction

  // G2 hysteresis of the model: the specified rule, or one of two wrong rules that only serve to
  // show that a job's vectors depend on the specified one
  typedef enum int {
    G2_SPEC,     // Lv in the window of any seed (the specification)
    G2_NONE,     // no hysteresis at G2
    G2_S0_ONLY   // Lv in the window of s0 only
  } g2_rule_e;

  function automatic void model(g2_rule_e rule = G2_SPEC);
    int tile_cols, tile_rows, g3_cols, g3_rows, g2_cols, g2_rows;
    int g3x[int], g3y[int], g2x[int], g2y[int], g1x[int], g1y[int];
    int px[3], py[3];
    tcn_vec_t [MAX_FRAMES-1:0] set;
    bit found, keep, left_ok;
    int bx, by;
    bit shown;
    expected.delete();
    fallbacks = 0;
    kept = 0;
    moved = 0;
    g2_held = 0;
    g2_kept = 0;
    g2_later = 0;
    g2_beaten = 0;
    shown = 0;
    distinct = '{0, 0, 0};
    tile_cols = (cfg.width + 31) / 32;
    tile_rows = (cfg.height + 31) / 32;
    g3_cols = (level[2].width + 7) / 8;
    g3_rows = (level[2].height + 7) / 8;
    g2_cols = (level[1].width + 7) / 8;
    g2_rows = (level[1].height + 7) / 8;
    for (int f = 0; f < cfg.frames; f++) begin
      if (f == cfg.ref_index) continue;
      // G3: no hysteresis
      for (int a = 0; a < g3_rows; a++) begin
        for (int b = 0; b < g3_cols; b++) begin
          int key;
          key = f * 65536 + a * 256 + b;
          px  = '{0, 0, 0};
          py  = '{0, 0, 0};
          search(f, 2, 8 * a, 8 * b, 8, px, py, 1, 4, 0, 0, 0, 0, 0, found, bx, by, left_ok,
                 keep);
          if (!found) begin
            int from;
            from = (b > 0) ? key - 1 : (a > 0) ? key - 256 : -1;
            bx   = (from >= 0) ? g3x[from] : 0;
            by   = (from >= 0) ? g3y[from] : 0;
          end
          g3x[key] = bx;
          g3y[key] = by;
        end
      end
      // G2: three seeds, hysteresis against G2 block (a, b - 1) with a quarter of MARGIN when
      // Lv lies within 2 of p = 4 x seed for at least one seed
      for (int a = 0; a < g2_rows; a++) begin
        for (int b = 0; b < g2_cols; b++) begin
          int key, a3, b3, beside, above, lx, ly;
          int unique_seeds;
          bit in_window, in_s0;
          key = f * 65536 + a * 256 + b;
          a3 = a / 4;
          b3 = b / 4;
          beside = across((b % 4 < 2) ? b3 - 1 : b3 + 1, b3, g3_cols);
          above = across((a % 4 < 2) ? a3 - 1 : a3 + 1, a3, g3_rows);
          px[0] = 4 * g3x[f*65536+a3*256+b3];
          py[0] = 4 * g3y[f*65536+a3*256+b3];
          px[1] = (beside < 0) ? 0 : 4 * g3x[f*65536+a3*256+beside];
          py[1] = (beside < 0) ? 0 : 4 * g3y[f*65536+a3*256+beside];
          px[2] = (above < 0) ? 0 : 4 * g3x[f*65536+above*256+b3];
          py[2] = (above < 0) ? 0 : 4 * g3y[f*65536+above*256+b3];
          unique_seeds = 1;
          if ((px[1] != px[0]) || (py[1] != py[0])) unique_seeds++;
          if (((px[2] != px[0]) || (py[2] != py[0])) && ((px[2] != px[1]) || (py[2] != py[1])))
            unique_seeds++;
          distinct[unique_seeds-1]++;
          lx = (b > 0) ? g2x[key-1] : 0;
          ly = (b > 0) ? g2y[key-1] : 0;
          in_window = 0;
          for (int q = 0; q < 3; q++) begin
            if ((lx - px[q] <= 2) && (px[q] - lx <= 2) && (ly - py[q] <= 2) && (py[q] - ly <= 2))
              in_window = 1;
          end
          in_s0 = (lx - px[0] <= 2) && (px[0] - lx <= 2) && (ly - py[0] <= 2) && (py[0] - ly <= 2);
          in_window = (b > 0) && in_window;
          in_s0 = (b > 0) && in_s0;
          case (rule)
            G2_NONE: in_window = 0;
            G2_S0_ONLY: in_window = in_s0;
            default: ;
          endcase
          search(f, 1, 8 * a, 8 * b, 8, px, py, 3, 2, 0, in_window, lx, ly, cfg.margin >> 2,
                 found, bx, by, left_ok, keep);
          if (keep) begin
            g2_held++;
            if ((bx != lx) || (by != ly)) begin
              g2_kept++;
              if (!in_s0) begin
                g2_later++;
                if (!shown && (rule == G2_SPEC)) begin
                  $display("  %s: G2 block (%0d, %0d) of frame %0d keeps Lv (%0d, %0d) only in the window of a later seed: p = (%0d, %0d) (%0d, %0d) (%0d, %0d), B (%0d, %0d)",
                           cfg.name, a, b, f, lx, ly, px[0], py[0], px[1], py[1], px[2], py[2],
                           bx, by);
                  shown = 1;
                end
              end
            end
            bx = lx;
            by = ly;
          end else if (left_ok) begin
            // B beats Lv by more than the margin
            g2_beaten++;
          end else if (!found) begin
            int from;
            from = (b > 0) ? key - 1 : (a > 0) ? key - 256 : -1;
            bx   = (from >= 0) ? g2x[from] : 0;
            by   = (from >= 0) ? g2y[from] : 0;
          end
          g2x[key] = bx;
          g2y[key] = by;
        end
      end
      // G1: one prediction, hysteresis against tile (k, j - 1) within 2 of p and +/-64
      for (int k = 0; k < tile_rows; k++) begin
        for (int j = 0; j < tile_cols; j++) begin
          int key, parent, lx, ly;
          bit in_window;
          key = f * 65536 + k * 256 + j;
          parent = f * 65536 + (k >> 1) * 256 + (j >> 1);
          px = '{4 * g2x[parent], 0, 0};
          py = '{4 * g2y[parent], 0, 0};
          lx = (j > 0) ? g1x[key-1] : 0;
          ly = (j > 0) ? g1y[key-1] : 0;
          in_window = (j > 0) && (lx - px[0] <= 2) && (px[0] - lx <= 2) && (ly - py[0] <= 2)
                      && (py[0] - ly <= 2) && (lx <= Limit) && (lx >= -Limit) && (ly <= Limit)
                      && (ly >= -Limit);
          search(f, 0, 16 * k, 16 * j, 16, px, py, 1, 2, 1, in_window, lx, ly, cfg.margin, found,
                 bx, by, left_ok, keep);
          if (keep) begin
            kept += ((bx != lx) || (by != ly)) ? 1 : 0;
            bx = lx;
            by = ly;
          end else if (!found) begin
            int from;
            fallbacks++;
            from = (j > 0) ? key - 1 : (k > 0) ? key - 256 : -1;
            bx   = (from >= 0) ? g1x[from] : 0;
            by   = (from >= 0) ? g1y[from] : 0;
          end
          g1x[key] = bx;
          g1y[key] = by;
          moved += ((bx != 0) || (by != 0)) ? 1 : 0;
        end
      end
    end
    for (int k = 0; k < tile_rows; k++) begin
      for (int j = 0; j < tile_cols; j++) begin
        set = '0;
        for (int f = 0; f < cfg.frames; f++) begin
          if (f == cfg.ref_index) continue;
          set[f].dx = VEC_W'(g1x[f*65536+k*256+j]);
          set[f].dy = VEC_W'(g1y[f*65536+k*256+j]);
        end
        expected.push_back(set);
      end
    end
  endfunction

  // tiles whose vector set differs between two models
  function automatic int differing(ref tcn_vec_t [MAX_FRAMES-1:0] x[$],
                                   ref tcn_vec_t [MAX_FRAMES-1:0] y[$]);
    int count;
    count = 0;
    for (int i = 0; i < x.size(); i++) begin
      if ((i >= y.size()) || (x[i] != y[i])) count++;
    end
    return count;
  endfunction

  // client port of the fetcher
  always @(posedge clk) begin
    tf_me_rd_req_ready <= ($urandom_range(99) < cfg.req_ready_pct);
  end

  always @(posedge clk) begin
    if (!rst_ni || jc_all_flush) begin
      pending.delete();
      tf_me_rd_dat_valid <= 1'b0;
    end else begin
      if (me_tf_rd_req_valid && tf_me_rd_req_ready) begin
        longint unsigned addr;
        int len;
        addr = longint'(me_tf_rd_req.addr);
        len  = int'(me_tf_rd_req.len);
        requests++;
        if (addr[3:0] != 0) begin
          $display("ERROR: unaligned read %h", addr);
          errors++;
        end
        if ((addr >> 12) != ((addr + 16 * len + 15) >> 12)) begin
          $display("ERROR: read %h of %0d beats crosses 4 KB", addr, len + 1);
          errors++;
        end
        if ((addr < cfg.in_base) || (addr >= region_base[cfg.frames-1] + (region_base[1] - region_base[0]))) begin
          $display("ERROR: read %h outside the frames", addr);
          errors++;
        end
        pending.push_back('{addr: addr, len: len});
      end
      if (tf_me_rd_dat_valid && me_tf_rd_dat_ready) begin
        tf_me_rd_dat_valid <= 1'b0;
      end
      if ((!tf_me_rd_dat_valid || me_tf_rd_dat_ready) && (pending.size() > 0) && ($urandom_range(
              99
          ) < cfg.dat_valid_pct)) begin
        req_t head;
        head = pending[0];
        for (int i = 0; i < 8; i++) begin
          tf_me_rd_dat.data[16*i+:16] <= memory.exists((head.addr >> 1) + i) ?
              memory[(head.addr>>1)+i] : 16'h0;
        end
        tf_me_rd_dat.last  <= (head.len == 0);
        tf_me_rd_dat_valid <= 1'b1;
        if (head.len == 0) begin
          void'(pending.pop_front());
        end else begin
          pending[0].addr = head.addr + 16;
          pending[0].len  = head.len - 1;
        end
      end
    end
  end

  // every window row the reader writes, against memory, so that kept beats are checked whether or
  // not they change a vector
  always @(posedge clk) begin
    if (rst_ni && !jc_all_flush && u_dut.u_reader.write_o) begin
      tcn_me_pkg::tcn_me_load_t load;
      int frame;
      int lvl;
      int row;
      load  = u_dut.u_reader.load_q;
      row   = int'(u_dut.u_reader.write_row_o);
      frame = -1;
      lvl   = -1;
      for (int f = 0; f < cfg.frames; f++) begin
        for (int l = 0; l < 3; l++) begin
          if (region_base[f] + level[l].offset == longint'(load.base)) begin
            frame = f;
            lvl   = l;
          end
        end
      end
      if (frame < 0) begin
        $display("ERROR: %s window at %h is no level of a frame", cfg.name, load.base);
        errors++;
      end else begin
        for (int c = 0; c < int'(load.cols); c++) begin
          int want;
          want = pixel(frame, lvl, int'(load.row_start) + row, int'(load.col_start) + c);
          if (int'(u_dut.u_reader.write_data_o[c]) != want) begin
            if (window_errors < 5) begin
              $display("ERROR: %s frame %0d G%0d window row %0d column %0d holds %0d, expected %0d",
                       cfg.name, frame, lvl + 1, row, c, u_dut.u_reader.write_data_o[c], want);
            end
            window_errors++;
            errors++;
          end
        end
      end
      window_rows++;
      if ((load.level == tcn_me_pkg::LEVEL_G2) && (u_dut.u_reader.reuse_q != '0)) begin
        shared_rows++;
      end
    end
  end

  // vector checks
  always @(posedge clk) begin
    tf_me_vec_ready <= ($urandom_range(99) < cfg.vec_ready_pct);
    if (rst_ni && me_tf_vec_valid && tf_me_vec_ready) begin
      if (expected.size() == 0) begin
        $display("ERROR: %s unexpected vector set", cfg.name);
        errors++;
      end else begin
        if (me_tf_vec !== expected[0]) begin
          $display("ERROR: %s tile %0d vectors", cfg.name, received);
          for (int f = 0; f < MAX_FRAMES; f++) begin
            tcn_vec_t got, want;
            got  = me_tf_vec[f];
            want = expected[0][f];
            if (got != want) begin
              $display("  frame %0d got (%0d, %0d) expected (%0d, %0d)", f, got.dx, got.dy,
                       want.dx, want.dy);
            end
          end
          errors++;
        end
        void'(expected.pop_front());
      end
      received++;
    end
  end

  function automatic job_cfg_t base_cfg(string name, int width, int height, int frames,
                                        int ref_index);
    job_cfg_t c;
    c.name = name;
    c.width = width;
    c.height = height;
    c.frames = frames;
    c.ref_index = ref_index;
    c.align = 1;
    c.ceiling = 3000;
    c.margin = 0;
    c.in_base = 64'h12_3400_0000 + 64'h100 * longint'(hash(width, height, frames, 3) % 4096);
    c.amplitude = 2000;
    c.noise = 40;
    for (int f = 0; f < MAX_FRAMES; f++) begin
      c.shift_x[f] = 0;
      c.shift_y[f] = 0;
      c.right_shift_x[f] = 0;
      c.lower_extra_y[f] = 0;
    end
    c.all_seed_counts = 0;
    c.flat_cols = 0;
    c.need_g2_kept = 0;
    c.need_g2_later = 0;
    c.need_g2_beaten = 0;
    c.saturate_frame = -1;
    c.vec_ready_pct = 30;
    c.req_ready_pct = 70;
    c.dat_valid_pct = 80;
    c.flush_cycle = 0;
    return c;
  endfunction

  task automatic start_job();
    tcn_job_t job;
    derive_layout();
    fill_memory();
    g2_visible = 0;
    g2_later_visible = 0;
    if (cfg.need_g2_kept || cfg.need_g2_later) begin
      // the same job under the wrong G2 rules, to count the tiles whose vectors the rule decides
      tcn_vec_t [MAX_FRAMES-1:0] without[$], s0_only[$];
      model(G2_NONE);
      without = expected;
      model(G2_S0_ONLY);
      s0_only = expected;
      model(G2_SPEC);
      g2_visible = differing(expected, without);
      g2_later_visible = differing(expected, s0_only);
    end else begin
      model(G2_SPEC);
    end
    job = '0;
    job.desc.frames = COUNT_W'(cfg.frames);
    job.desc.ref_index = FRAME_W'(cfg.ref_index);
    job.desc.en.align = cfg.align;
    job.desc.en.pyramid = 1'b1;
    job.desc.width = WIDTH_W'(cfg.width);
    job.desc.height = HEIGHT_W'(cfg.height);
    job.desc.ceiling = CEIL_W'(cfg.ceiling);
    job.desc.align_margin = MARGIN_W'(cfg.margin);
    job.desc.in_base = AXI_ADDR_W'(cfg.in_base);
    job.desc.frame_pitch = 32'(region_base[1] - region_base[0]);
    job.layout.g1_stride = 16'(level[0].stride);
    job.layout.g2_stride = 16'(level[1].stride);
    job.layout.g3_stride = 16'(level[2].stride);
    job.layout.g1_width = WIDTH_W'(level[0].width);
    job.layout.g2_width = WIDTH_W'(level[1].width);
    job.layout.g3_width = WIDTH_W'(level[2].width);
    job.layout.g1_height = HEIGHT_W'(level[0].height);
    job.layout.g2_height = HEIGHT_W'(level[1].height);
    job.layout.g3_height = HEIGHT_W'(level[2].height);
    job.layout.g1_offset = 32'(level[0].offset);
    job.layout.g2_offset = 32'(level[1].offset);
    job.layout.g3_offset = 32'(level[2].offset);
    job.layout.tile_cols = (TILE_COL_W + 1)'((cfg.width + 31) / 32);
    job.layout.tile_rows = (TILE_ROW_W + 1)'((cfg.height + 31) / 32);
    received = 0;
    requests = 0;
    window_rows = 0;
    window_errors = 0;
    shared_rows = 0;
    @(posedge clk);
    jc_mg_job   <= job;
    jc_mg_start <= 1'b1;
    @(posedge clk);
    jc_mg_start <= 1'b0;
  endtask

  task automatic run_job(job_cfg_t c);
    int total;
    cfg = c;
    start_job();
    total = expected.size();
    if (!cfg.align) begin
      repeat (2000) @(posedge clk);
      if ((received != 0) || (requests != 0) || !me_jc_idle) begin
        $display("ERROR: %s estimator active without ALIGN", cfg.name);
        errors++;
      end
      expected.delete();
      return;
    end
    if (cfg.flush_cycle > 0) begin
      repeat (cfg.flush_cycle) @(posedge clk);
      jc_all_halt <= 1'b1;
      repeat (20) @(posedge clk);
      while (!me_jc_idle) @(posedge clk);
      jc_all_flush <= 1'b1;
      @(posedge clk);
      jc_all_flush <= 1'b0;
      jc_all_halt  <= 1'b0;
      @(posedge clk);
      expected.delete();
      $display("%s: flushed after %0d of %0d tiles", cfg.name, received, total);
      return;
    end
    while (expected.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!me_jc_idle) begin
      $display("ERROR: %s not idle after the last tile", cfg.name);
      errors++;
    end
    $display("%s: %0d tiles, %0d reads, done at cycle %0d", cfg.name, received, requests, cycle);
    $display("  G1 vectors: %0d moved, %0d kept against a better candidate, %0d fallbacks", moved,
             kept, fallbacks);
    $display("  G2 blocks with one, two and three distinct seeds: %0d %0d %0d", distinct[0],
             distinct[1], distinct[2]);
    $display("  G2 hysteresis: %0d kept Lv, %0d of them against a different B (%0d with Lv only in a later seed's window), %0d beaten by more than the margin",
             g2_held, g2_kept, g2_later, g2_beaten);
    if (cfg.need_g2_kept || cfg.need_g2_later) begin
      $display("  tiles whose vectors change without G2 hysteresis: %0d, with Lv in the window of s0 only: %0d",
               g2_visible, g2_later_visible);
    end
    $display("  window rows checked: %0d, G2 rows with kept beats: %0d", window_rows, shared_rows);
    if (window_rows == 0) begin
      $display("ERROR: %s no window row was checked", cfg.name);
      errors++;
    end
    if (cfg.all_seed_counts && ((distinct[1] == 0) || (distinct[2] == 0))) begin
      $display("ERROR: %s does not reach two and three distinct G2 seeds", cfg.name);
      errors++;
    end
    if (cfg.all_seed_counts && (shared_rows == 0)) begin
      $display("ERROR: %s no G2 window takes kept beats", cfg.name);
      errors++;
    end
    if (cfg.need_g2_kept && ((g2_kept == 0) || (g2_visible == 0))) begin
      $display("ERROR: %s no G2 block keeps Lv against a different best candidate where the tile vectors show it",
               cfg.name);
      errors++;
    end
    if (cfg.need_g2_later && ((g2_later == 0) || (g2_later_visible == 0))) begin
      $display("ERROR: %s no G2 block keeps an Lv that lies only in a later seed's window where the tile vectors show it",
               cfg.name);
      errors++;
    end
    if (cfg.need_g2_beaten && (g2_beaten == 0)) begin
      $display("ERROR: %s no G2 block's best candidate beats Lv by more than the margin", cfg.name);
      errors++;
    end
  endtask

  initial begin
    job_cfg_t c;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    rst_ni = 1'b0;
    jc_mg_start = 1'b0;
    jc_mg_job = '0;
    jc_all_halt = 1'b0;
    jc_all_flush = 1'b0;
    cfg = base_cfg("reset", 64, 64, 2, 0);
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (5) @(posedge clk);

    c = base_cfg("still_pair", 64, 64, 2, 0);
    run_job(c);

    c = base_cfg("shifted_triple", 320, 200, 3, 1);
    c.shift_x[0] = 5;
    c.shift_y[0] = -3;
    c.shift_x[2] = -22;
    c.shift_y[2] = 9;
    c.right_shift_x[0] = 7;
    c.right_shift_x[2] = -18;
    run_job(c);

    c = base_cfg("align_off", 128, 64, 2, 0);
    c.align = 0;
    run_job(c);

    c = base_cfg("flat_margin", 96, 96, 2, 1);
    c.amplitude = 6;
    c.noise = 5;
    c.margin = 3;
    c.shift_x[0] = 2;
    run_job(c);

    c = base_cfg("far_and_saturated", 600, 130, 4, 3);
    c.shift_x[0] = 70;
    c.shift_y[0] = 2;
    c.right_shift_x[0] = 70;
    c.shift_x[1] = -9;
    c.right_shift_x[1] = 33;
    c.shift_y[2] = -6;
    c.saturate_frame = 2;
    c.margin = 40;
    c.vec_ready_pct = 100;
    c.req_ready_pct = 100;
    c.dat_valid_pct = 100;
    run_job(c);

    c = base_cfg("seed_neighbours", 600, 560, 3, 1);
    c.shift_x[0] = 12;
    c.right_shift_x[0] = -36;
    c.shift_y[0] = 6;
    c.lower_extra_y[0] = 30;
    c.shift_x[2] = -20;
    c.right_shift_x[2] = 20;
    c.shift_y[2] = -10;
    c.lower_extra_y[2] = -24;
    c.all_seed_counts = 1;
    run_job(c);

    // flat noisy scene with MARGIN: the G2 vector holds along each row of blocks, also across
    // G3 block boundaries where Lv lies only in the window of s1 (the G3 block to the left).
    // MARGIN 6 is 1 at G2, where a rounded quarter would give 2 and other tile vectors.
    c = base_cfg("g2_flat_noise", 640, 256, 2, 0);
    c.amplitude = 1;
    c.noise = 8;
    c.margin = 6;
    c.need_g2_kept = 1;
    c.need_g2_later = 1;
    run_job(c);

    // flat noisy left part, textured and shifted right part: at the step the textured block's best
    // candidate beats the flat block's Lv by far more than the margin
    c = base_cfg("g2_flat_then_texture", 768, 320, 3, 1);
    c.flat_cols = 160;
    c.noise = 8;
    c.margin = 6;
    c.shift_x[0] = 28;
    c.right_shift_x[0] = 28;
    c.shift_y[0] = -12;
    c.shift_x[2] = -20;
    c.right_shift_x[2] = 44;
    c.shift_y[2] = 8;
    c.need_g2_kept = 1;
    c.need_g2_beaten = 1;
    run_job(c);

    c = base_cfg("flushed", 320, 200, 3, 1);
    c.shift_x[0] = 3;
    c.flush_cycle = 9000;
    run_job(c);

    c = base_cfg("after_flush", 160, 98, 3, 2);
    c.shift_x[0] = -4;
    c.shift_y[1] = 5;
    c.margin = 1000;
    c.noise = 200;
    run_job(c);

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
