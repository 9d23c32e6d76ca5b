module tb_tile_fetch;

  import tcn_pkg::*;

  localparam int unsigned Latency = 80;
  localparam longint unsigned EstBase = 64'h40_0000_0000;
  localparam longint unsigned EstSize = 64'h1_0000;
  localparam int unsigned Watchdog = 400000;

  typedef struct {
    string name;
    int width;
    int height;
    int frames;
    int ref_index;
    bit align;
    longint unsigned in_base;
    int ar_ready_pct;
    int win_ready_pct;
    int tile_ready_pct;
    bit reorder;
    bit estimator;
    int error_burst[$];
    int error_resp[$];
    int error_estimator;
    int stray_beats;
    int halt_cycle;
    int reset_cycle;
    bit check_rate;
    bit paced;
  } job_cfg_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned ready_cycle;
    int resp;
    bit estimator;
  } burst_t;

  typedef struct {
    longint unsigned addr;
    int len;
  } est_req_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned addr;
    tcn_client_e client;
  } err_t;

  logic                             clk;
  logic                             rst_ni;
  int unsigned                      seed;
  longint unsigned                  cycle;
  int                               errors;

  // dut ports
  logic                             jc_mg_start;
  tcn_job_t                         jc_mg_job;
  logic                             jc_all_halt;
  logic                             jc_all_flush;
  logic                             tf_jc_idle;
  logic                             tf_jc_err_valid;
  tcn_axi_err_t                     tf_jc_err;
  logic                             tf_jc_proto_err;
  logic                             me_tf_vec_valid;
  logic                             tf_me_vec_ready;
  tcn_vec_t        [MAX_FRAMES-1:0] me_tf_vec;
  logic                             me_tf_rd_req_valid;
  logic                             tf_me_rd_req_ready;
  tcn_rreq_t                        me_tf_rd_req;
  logic                             tf_me_rd_dat_valid;
  logic                             me_tf_rd_dat_ready;
  tcn_rdat_t                        tf_me_rd_dat;
  logic                             tf_mg_tile_valid;
  logic                             mg_tf_tile_ready;
  tcn_tile_t                        tf_mg_tile;
  logic                             tf_mg_win_valid;
  logic                             mg_tf_win_ready;
  tcn_win_beat_t                    tf_mg_win;
  logic            [  AXI_ID_W-1:0] m_axi_arid;
  logic            [AXI_ADDR_W-1:0] m_axi_araddr;
  logic            [ AXI_LEN_W-1:0] m_axi_arlen;
  logic            [           2:0] m_axi_arsize;
  logic            [           1:0] m_axi_arburst;
  logic            [           3:0] m_axi_arcache;
  logic            [           2:0] m_axi_arprot;
  logic                             m_axi_arvalid;
  logic                             m_axi_arready;
  logic            [  AXI_ID_W-1:0] m_axi_rid;
  logic            [AXI_DATA_W-1:0] m_axi_rdata;
  logic            [           1:0] m_axi_rresp;
  logic                             m_axi_rlast;
  logic                             m_axi_rvalid;
  logic                             m_axi_rready;

  tcn_tile_fetch u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .jc_mg_start_i       (jc_mg_start),
      .jc_mg_job_i         (jc_mg_job),
      .jc_all_halt_i       (jc_all_halt),
      .jc_all_flush_i      (jc_all_flush),
      .tf_jc_idle_o        (tf_jc_idle),
      .tf_jc_err_valid_o   (tf_jc_err_valid),
      .tf_jc_err_o         (tf_jc_err),
      .tf_jc_proto_err_o   (tf_jc_proto_err),
      .me_tf_vec_valid_i   (me_tf_vec_valid),
      .tf_me_vec_ready_o   (tf_me_vec_ready),
      .me_tf_vec_i         (me_tf_vec),
      .me_tf_rd_req_valid_i(me_tf_rd_req_valid),
      .tf_me_rd_req_ready_o(tf_me_rd_req_ready),
      .me_tf_rd_req_i      (me_tf_rd_req),
      .tf_me_rd_dat_valid_o(tf_me_rd_dat_valid),
      .me_tf_rd_dat_ready_i(me_tf_rd_dat_ready),
      .tf_me_rd_dat_o      (tf_me_rd_dat),
      .tf_mg_tile_valid_o  (tf_mg_tile_valid),
      .mg_tf_tile_ready_i  (mg_tf_tile_ready),
      .tf_mg_tile_o        (tf_mg_tile),
      .tf_mg_win_valid_o   (tf_mg_win_valid),
      .mg_tf_win_ready_i   (mg_tf_win_ready),
      .tf_mg_win_o         (tf_mg_win),
      .m_axi_arid_o        (m_axi_arid),
      .m_axi_araddr_o      (m_axi_araddr),
      .m_axi_arlen_o       (m_axi_arlen),
      .m_axi_arsize_o      (m_axi_arsize),
      .m_axi_arburst_o     (m_axi_arburst),
      .m_axi_arcache_o     (m_axi_arcache),
      .m_axi_arprot_o      (m_axi_arprot),
      .m_axi_arvalid_o     (m_axi_arvalid),
      .m_axi_arready_i     (m_axi_arready),
      .m_axi_rid_i         (m_axi_rid),
      .m_axi_rdata_i       (m_axi_rdata),
      .m_axi_rresp_i       (m_axi_rresp),
      .m_axi_rlast_i       (m_axi_rlast),
      .m_axi_rvalid_i      (m_axi_rvalid),
      .m_axi_rready_o      (m_axi_rready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR @%0d: %s", cycle, message);
    end
  endfunction

  // memory contents are a hash of the address
  function automatic logic [7:0] mem_byte(longint unsigned addr);
    longint unsigned x;
    x = addr ^ (longint'(seed) << 44);
    x = x * 64'h9E3779B97F4A7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58476D1CE4E5B9;
    x = x ^ (x >> 32);
    return x[7:0];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] mem_beat(longint unsigned addr);
    logic [AXI_DATA_W-1:0] data;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      data[8*i+:8] = mem_byte(addr + longint'(i));
    end
    return data;
  endfunction

  // reference model of the window rules
  job_cfg_t cfg;
  int raw_stride;
  longint unsigned frame_pitch;
  int tile_cols;
  int tile_rows;
  int tiles;
  tcn_vec_t vectors[$][MAX_FRAMES];

  function automatic int replicate(int pos, int size);
    if (pos < 0) begin
      return pos & 1;
    end
    if (pos >= size) begin
      return size - 2 + (pos & 1);
    end
    return pos;
  endfunction

  function automatic int frame_of(int order);
    if (order == 0) begin
      return cfg.ref_index;
    end
    return (order - 1 < cfg.ref_index) ? order - 1 : order;
  endfunction

  function automatic logic [PIX_W-1:0] raw_pixel(int frame, int x, int y);
    longint unsigned addr;
    logic [23:0] word;
    addr = cfg.in_base + longint'(frame) * frame_pitch + longint'(y) * raw_stride
           + 3 * longint'(x / 2);
    word = {mem_byte(addr + 2), mem_byte(addr + 1), mem_byte(addr)};
    return (x % 2 == 0) ? word[11:0] : word[23:12];
  endfunction

  function automatic tcn_vec_t vector_of(int tile, int frame);
    tcn_vec_t zero;
    zero = '0;
    if (!cfg.align || frame == cfg.ref_index) begin
      return zero;
    end
    return vectors[tile][frame];
  endfunction

  function automatic logic [PIX_W-1:0] expected_pixel(int tile, int frame, int r, int c);
    int col;
    int row;
    tcn_vec_t vec;
    col = tile % tile_cols;
    row = tile / tile_cols;
    vec = vector_of(tile, frame);
    return raw_pixel(
        frame,
        replicate(
            32 * col - 2 + 2 * int'(vec.dx) + c, cfg.width
        ),
        replicate(
            32 * row - 2 + 2 * int'(vec.dy) + r, cfg.height)
    );
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // beats a window needs with no reuse at all
  function automatic longint unsigned window_bytes(int tile, int frame);
    int x0;
    int y0;
    int lo;
    int hi;
    tcn_vec_t vec;
    vec = vector_of(tile, frame);
    x0  = 32 * (tile % tile_cols) - 2 + 2 * int'(vec.dx);
    y0  = 32 * (tile / tile_cols) - 2 + 2 * int'(vec.dy);
    lo  = clamp(x0, 0, cfg.width - 2);
    hi  = clamp(x0 + 35, 1, cfg.width - 1);
    return longint'(clamp(
        y0 + 35, 1, cfg.height - 1
    ) - clamp(
        y0, 0, cfg.height - 2
    ) + 1) * longint'((3 * (hi / 2) + 2) / 16 - (3 * (lo / 2)) / 16 + 1) * BEAT_BYTES;
  endfunction

  // each needed beat of a frame read once per tile row
  function automatic longint unsigned minimum_bytes();
    longint unsigned total;
    int row_beats;
    total = 0;
    row_beats = (3 * cfg.width / 2 - 1) / 16 + 1;
    for (int r = 0; r < tile_rows; r++) begin
      total += longint'(clamp(32 * r + 33, 1, cfg.height - 1) -
                        clamp(32 * r - 2, 0, cfg.height - 2) + 1) * row_beats * BEAT_BYTES;
    end
    return total * cfg.frames;
  endfunction

  // axi slave
  burst_t bursts[$];
  bit [AXI_IDS-1:0] outstanding;
  int ar_count;
  int est_ar_count;
  longint unsigned window_read_bytes;
  longint unsigned estimator_read_bytes;
  err_t expected_errors[$];
  int stray_pending;
  int stray_sent;
  int proto_seen;
  int ar_during_halt;
  bit slave_active;
  bit ar_waiting;
  bit halt_seen;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      bursts.delete();
      outstanding = '0;
    end else begin
      // address channel
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t burst;
        longint unsigned addr;
        addr = longint'(m_axi_araddr);
        if (outstanding[m_axi_arid]) begin
          fail($sformatf("arid %0d reused while outstanding", m_axi_arid));
        end
        if (m_axi_arlen > 15) fail("arlen above 15");
        if (m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01) fail("arsize or arburst wrong");
        if (m_axi_arcache != 4'b0011 || m_axi_arprot != 3'b000) fail("arcache or arprot wrong");
        if (addr[3:0] != 0) fail("araddr not beat aligned");
        if ((addr >> 12) != ((addr + 16 * (longint'(m_axi_arlen) + 1) - 1) >> 12)) begin
          fail($sformatf("burst at %h crosses 4 KB", addr));
        end
        outstanding[m_axi_arid] = 1'b1;
        burst.id = int'(m_axi_arid);
        burst.addr = addr;
        burst.len = int'(m_axi_arlen);
        burst.beat = 0;
        burst.ready_cycle = cycle + Latency + longint'($urandom_range(0, cfg.reorder ? 40 : 0));
        burst.estimator = (addr >= EstBase) && (addr < EstBase + EstSize);
        burst.resp = 0;
        for (int i = 0; i < cfg.error_burst.size(); i++) begin
          if (cfg.error_burst[i] == ar_count) burst.resp = cfg.error_resp[i];
        end
        if (burst.estimator && est_ar_count++ == cfg.error_estimator) begin
          burst.resp = AXI_RESP_SLVERR;
        end
        if (burst.estimator) begin
          estimator_read_bytes += 16 * (longint'(burst.len) + 1);
        end else begin
          window_read_bytes += 16 * (longint'(burst.len) + 1);
          if (addr < cfg.in_base || addr >= cfg.in_base + cfg.frames * frame_pitch) begin
            fail($sformatf("window read at %h outside the frames", addr));
          end else if (((addr - cfg.in_base) % frame_pitch) % raw_stride
                       + 16 * (longint'(burst.len) + 1) > longint'((3 * cfg.width / 2 + 15) / 16 * 16)) begin
            fail($sformatf("window read at %h beyond the row", addr));
          end else if (((addr - cfg.in_base) % frame_pitch) / raw_stride >= longint'(cfg.height)) begin
            fail($sformatf("window read at %h below the frame", addr));
          end
        end
        ar_count++;
        bursts.push_back(burst);
      end
      m_axi_arready <= slave_active && ($urandom_range(0, 99) < cfg.ar_ready_pct);

      // an AR first presented after the halt was seen
      if (m_axi_arvalid && !ar_waiting && halt_seen) ar_during_halt++;
      ar_waiting = m_axi_arvalid && !m_axi_arready;
      halt_seen  = jc_all_halt;

      // data channel
      if (m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        int eligible[$];
        eligible.delete();
        for (int i = 0; i < bursts.size(); i++) begin
          if (bursts[i].ready_cycle <= cycle) begin
            eligible.push_back(i);
            if (!cfg.reorder) break;
          end
        end
        if (stray_pending > 0 && outstanding != '1 && $urandom_range(0, 19) == 0) begin
          int id;
          do begin
            id = $urandom_range(0, AXI_IDS - 1);
          end while (outstanding[id]);
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= AXI_ID_W'(id);
          m_axi_rdata  <= '0;
          m_axi_rresp  <= AXI_RESP_OKAY;
          m_axi_rlast  <= 1'b1;
          stray_pending--;
          stray_sent++;
        end else if (eligible.size() > 0 && $urandom_range(0, 9) != 0) begin
          int pick;
          pick = eligible[cfg.reorder?$urandom_range(0, eligible.size()-1) : 0];
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= AXI_ID_W'(bursts[pick].id);
          m_axi_rdata  <= mem_beat(bursts[pick].addr + 16 * longint'(bursts[pick].beat));
          m_axi_rresp  <= 2'(bursts[pick].resp);
          m_axi_rlast  <= (bursts[pick].beat == bursts[pick].len);
          if (bursts[pick].resp != 0 && bursts[pick].beat == 0) begin
            err_t expected;
            expected.resp   = 2'(bursts[pick].resp);
            expected.addr   = bursts[pick].addr;
            expected.client = bursts[pick].estimator ? CLIENT_ESTIMATOR : CLIENT_WINDOW;
            expected_errors.push_back(expected);
          end
          if (bursts[pick].beat == bursts[pick].len) begin
            outstanding[bursts[pick].id] = 1'b0;
            bursts.delete(pick);
          end else begin
            bursts[pick].beat++;
          end
        end
      end
    end
  end

  // error and stray response reports
  always @(posedge clk) begin
    if (rst_ni && tf_jc_err_valid) begin
      if (expected_errors.size() == 0) begin
        fail("unexpected error report");
      end else begin
        err_t expected;
        expected = expected_errors.pop_front();
        if (tf_jc_err.write || tf_jc_err.resp != expected.resp || longint'(tf_jc_err.addr) != expected.addr
            || tf_jc_err.client != expected.client || tf_jc_err.tag != jc_mg_job.tag) begin
          fail($sformatf(
               "error report %p, expected resp %0d addr %h client %0d",
               tf_jc_err,
               expected.resp,
               expected.addr,
               expected.client
               ));
        end
      end
    end
    if (rst_ni && tf_jc_proto_err) begin
      proto_seen++;
    end
  end

  // merge tile channel
  int tiles_seen;
  bit merge_active;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mg_tf_tile_ready <= 1'b0;
    end else begin
      if (tf_mg_tile_valid && mg_tf_tile_ready) begin
        int t;
        int tile_width;
        int tile_height;
        t = tiles_seen;
        tile_width = (t % tile_cols == tile_cols - 1 && cfg.width % 32 != 0) ? cfg.width % 32 : 32;
        tile_height = (t / tile_cols == tile_rows - 1 && cfg.height % 32 != 0) ? cfg.height % 32 : 32;
        if (t >= tiles) begin
          fail("tile header beyond the last tile");
        end else begin
          if (int'(tf_mg_tile.index) != t || int'(tf_mg_tile.col) != t % tile_cols
              || int'(tf_mg_tile.row) != t / tile_cols || int'(tf_mg_tile.width) != tile_width
              || int'(tf_mg_tile.height) != tile_height || tf_mg_tile.last != (t == tiles - 1)) begin
            fail($sformatf("tile %0d header %p", t, tf_mg_tile));
          end
          for (int f = 0; f < MAX_FRAMES; f++) begin
            if (tf_mg_tile.vec[f] != ((f < cfg.frames) ? vector_of(t, f) : '0)) begin
              fail($sformatf("tile %0d vector of frame %0d", t, f));
            end
          end
        end
        tiles_seen++;
      end
      mg_tf_tile_ready <= merge_active && ($urandom_range(0, 99) < cfg.tile_ready_pct);
    end
  end

  // merge window channel
  int win_tile;
  int win_order;
  int win_beat;
  longint unsigned windows_seen;
  bit paced_started;
  longint unsigned paced_origin;
  longint unsigned stall_cycles;
  longint unsigned last_beat_cycle;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mg_tf_win_ready <= 1'b0;
    end else begin
      if (tf_mg_win_valid && mg_tf_win_ready) begin
        int frame;
        int r;
        int b;
        frame = frame_of(win_order);
        r = win_beat / WIN_BEATS_PER_ROW;
        b = win_beat % WIN_BEATS_PER_ROW;
        if (win_tile >= tiles) begin
          fail("window beat beyond the last tile");
        end else begin
          if (int'(tf_mg_win.frame) != frame) begin
            fail($sformatf("tile %0d window %0d frame %0d", win_tile, win_order, tf_mg_win.frame));
          end
          if (tf_mg_win.last != (win_beat == WIN_BEATS - 1)) begin
            fail($sformatf("tile %0d window %0d beat %0d last flag", win_tile, win_order, win_beat
                 ));
          end
          for (int k = 0; k < WIN_PX_PER_BEAT; k++) begin
            logic [PIX_W-1:0] expected;
            int c;
            c = WIN_PX_PER_BEAT * b + k;
            expected = (c < WIN) ? expected_pixel(win_tile, frame, r, c) : '0;
            if (tf_mg_win.px[k] != expected) begin
              fail($sformatf(
                   "tile %0d frame %0d row %0d col %0d: %h, expected %h",
                   win_tile,
                   frame,
                   r,
                   c,
                   tf_mg_win.px[k],
                   expected
                   ));
            end
          end
        end
        last_beat_cycle = cycle;
        if (win_beat == WIN_BEATS - 1) begin
          win_beat = 0;
          windows_seen++;
          if (win_order == cfg.frames - 1) begin
            win_order = 0;
            win_tile++;
          end else begin
            win_order++;
          end
        end else begin
          win_beat++;
        end
      end
      // a paced merge takes a tile every (N-1)*512 cycles, the reference at
      // the tile start and alternate j at the start of pass j.
      if (cfg.paced) begin
        longint unsigned wanted;
        if (!paced_started && tf_mg_win_valid) begin
          paced_started = 1'b1;
          paced_origin  = cycle;
        end
        wanted = paced_origin + longint'(win_tile * (cfg.frames - 1) * 512)
                 + longint'((win_order == 0) ? 0 : (win_order - 1) * 512);
        if (paced_started && mg_tf_win_ready && !tf_mg_win_valid && win_tile > 0 && win_tile < tiles) begin
          stall_cycles++;
        end
        mg_tf_win_ready <= merge_active && paced_started && cycle + 1 >= wanted;
      end else begin
        mg_tf_win_ready <= merge_active && ($urandom_range(0, 99) < cfg.win_ready_pct);
      end
    end
  end

  // estimator vectors
  int vec_sent;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      me_tf_vec_valid <= 1'b0;
    end else begin
      if (me_tf_vec_valid && tf_me_vec_ready) begin
        me_tf_vec_valid <= 1'b0;
        vec_sent++;
      end
      if ((!me_tf_vec_valid || tf_me_vec_ready) && merge_active && cfg.align && vec_sent < tiles
          && $urandom_range(
              0, 3
          ) == 0) begin
        int t;
        t = vec_sent;
        me_tf_vec_valid <= 1'b1;
        for (int f = 0; f < MAX_FRAMES; f++) begin
          me_tf_vec[f] <= (f < cfg.frames) ? vector_of(t, f) : '0;
        end
      end
    end
  end

  // estimator reads
  est_req_t est_expected[$];
  int est_beat;
  int est_issued;
  int est_bursts_done;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      me_tf_rd_req_valid <= 1'b0;
      me_tf_rd_dat_ready <= 1'b0;
      est_expected.delete();
      est_beat = 0;
    end else begin
      if (jc_all_flush) begin
        me_tf_rd_req_valid <= 1'b0;
      end else if (me_tf_rd_req_valid && tf_me_rd_req_ready) begin
        est_req_t request;
        request.addr = longint'(me_tf_rd_req.addr);
        request.len  = int'(me_tf_rd_req.len);
        est_expected.push_back(request);
        me_tf_rd_req_valid <= 1'b0;
      end
      if ((!me_tf_rd_req_valid || tf_me_rd_req_ready) && merge_active && cfg.estimator
          && !jc_all_halt && !jc_all_flush && $urandom_range(
              0, 39
          ) == 0) begin
        longint unsigned addr;
        int len;
        addr = EstBase + 16 * longint'($urandom_range(0, 4095));
        len  = $urandom_range(0, 15);
        if ((addr & 4095) + 16 * (len + 1) > 4096) begin
          len = int'((4096 - (addr & 4095)) / 16) - 1;
        end
        me_tf_rd_req_valid <= 1'b1;
        me_tf_rd_req.addr  <= AXI_ADDR_W'(addr);
        me_tf_rd_req.len   <= BURST_LEN_W'(len);
        est_issued++;
      end
      if (tf_me_rd_dat_valid && me_tf_rd_dat_ready) begin
        if (est_expected.size() == 0) begin
          fail("estimator data with no request");
        end else begin
          if (tf_me_rd_dat.data != mem_beat(est_expected[0].addr + 16 * longint'(est_beat))) begin
            fail($sformatf("estimator data at %h beat %0d", est_expected[0].addr, est_beat));
          end
          if (tf_me_rd_dat.last != (est_beat == est_expected[0].len)) begin
            fail("estimator last flag");
          end
          if (est_beat == est_expected[0].len) begin
            void'(est_expected.pop_front());
            est_beat = 0;
            est_bursts_done++;
          end else begin
            est_beat++;
          end
        end
      end
      me_tf_rd_dat_ready <= $urandom_range(0, 3) != 0;
    end
  end

  // job setup
  function automatic tcn_job_t make_job(int tag);
    tcn_job_t job;
    job = '0;
    job.tag = TAG_W'(tag);
    job.desc.mode = MODE_BURST;
    job.desc.frames = COUNT_W'(cfg.frames);
    job.desc.ref_index = FRAME_W'(cfg.ref_index);
    job.desc.en.align = cfg.align;
    job.desc.width = WIDTH_W'(cfg.width);
    job.desc.height = HEIGHT_W'(cfg.height);
    job.desc.in_base = AXI_ADDR_W'(cfg.in_base);
    job.desc.frame_pitch = 32'(frame_pitch);
    job.layout.raw_stride = 16'(raw_stride);
    job.layout.tile_cols = (TILE_COL_W + 1)'(tile_cols);
    job.layout.tile_rows = (TILE_ROW_W + 1)'(tile_rows);
    return job;
  endfunction

  function automatic void make_vectors();
    vectors.delete();
    for (int t = 0; t < tiles; t++) begin
      tcn_vec_t set[MAX_FRAMES];
      for (int f = 0; f < MAX_FRAMES; f++) begin
        int pick;
        pick = $urandom_range(0, 99);
        if (t > 0 && pick < 60) begin
          set[f] = vectors[t-1][f];
        end else if (pick < 90) begin
          set[f].dx = VEC_W'($urandom_range(0, 12) - 6);
          set[f].dy = VEC_W'($urandom_range(0, 12) - 6);
        end else begin
          set[f].dx = VEC_W'($urandom_range(0, 80) - 40);
          set[f].dy = VEC_W'($urandom_range(0, 80) - 40);
        end
      end
      vectors.push_back(set);
    end
  endfunction

  task automatic run_job(job_cfg_t job_cfg, int tag);
    longint unsigned start_cycle;
    longint unsigned limit;
    longint unsigned no_reuse_bytes;
    longint unsigned ideal;
    bit halted;
    cfg = job_cfg;
    raw_stride = ((3 * cfg.width / 2) + 63) / 64 * 64;
    frame_pitch = (longint'(raw_stride) * cfg.height + 255) / 256 * 256 + 256;
    tile_cols = (cfg.width + 31) / 32;
    tile_rows = (cfg.height + 31) / 32;
    tiles = tile_cols * tile_rows;
    make_vectors();
    tiles_seen = 0;
    win_tile = 0;
    win_order = 0;
    win_beat = 0;
    windows_seen = 0;
    paced_started = 1'b0;
    stall_cycles = 0;
    vec_sent = 0;
    ar_count = 0;
    est_ar_count = 0;
    window_read_bytes = 0;
    estimator_read_bytes = 0;
    stray_pending = cfg.stray_beats;
    stray_sent = 0;
    proto_seen = 0;
    ar_during_halt = 0;
    est_issued = 0;
    est_bursts_done = 0;
    halted = 0;

    @(posedge clk);
    jc_mg_job   <= make_job(tag);
    jc_mg_start <= 1'b1;
    slave_active = 1'b1;
    merge_active = 1'b1;
    start_cycle  = cycle;
    @(posedge clk);
    jc_mg_start <= 1'b0;

    limit = start_cycle + Watchdog;
    while (cycle < limit) begin
      @(posedge clk);
      if (cfg.halt_cycle > 0 && cycle == start_cycle + longint'(cfg.halt_cycle)) begin
        jc_all_halt <= 1'b1;
        merge_active = 1'b0;
        halted = 1;
      end
      if (halted && tf_jc_idle && jc_all_halt) begin
        break;
      end
      if (cfg.reset_cycle > 0 && cycle == start_cycle + longint'(cfg.reset_cycle)) begin
        break;
      end
      if (!halted && windows_seen == longint'(tiles * cfg.frames) && tiles_seen == tiles
          && est_expected.size() == 0 && !me_tf_rd_req_valid && tf_jc_idle) begin
        break;
      end
    end
    if (cycle >= limit) begin
      fail($sformatf(
           "%s: timeout with %0d of %0d windows", cfg.name, windows_seen, tiles * cfg.frames));
    end
    merge_active = 1'b0;

    // reset in mid-traffic, together with the memory model
    if (cfg.reset_cycle > 0) begin
      slave_active = 1'b0;
      rst_ni <= 1'b0;
      repeat (5) @(posedge clk);
      if (m_axi_arvalid || tf_mg_win_valid || tf_mg_tile_valid || tf_me_rd_dat_valid || tf_me_rd_req_ready) begin
        fail("valid or ready high during reset");
      end
      if (!m_axi_rready) fail("rready low during reset, ahead of the top's reset gate");
      est_expected.delete();
      est_beat = 0;
      expected_errors.delete();
      rst_ni <= 1'b1;
      @(posedge clk);
      if (!m_axi_rready) fail("rready low in the first cycle after reset");
      if (!tf_jc_idle) fail("not idle after reset");
      $display("%-12s reset after %0d windows", cfg.name, windows_seen);
      return;
    end

    if (halted) begin
      repeat (20) @(posedge clk);
      if (ar_during_halt > 0) fail($sformatf("%0d AR issued during the halt", ar_during_halt));
      if (bursts.size() != 0) fail("bursts still outstanding at idle");
      jc_all_flush <= 1'b1;
      @(posedge clk);
      jc_all_flush <= 1'b0;
      jc_all_halt  <= 1'b0;
      est_expected.delete();
      est_beat = 0;
      expected_errors.delete();
      repeat (5) @(posedge clk);
      if (!tf_jc_idle) fail("not idle after flush");
      $display("%-12s halted after %0d windows, flushed", cfg.name, windows_seen);
      return;
    end

    // byte accounting
    ideal = longint'(cfg.frames) * cfg.height * (3 * cfg.width / 2);
    no_reuse_bytes = 0;
    for (int t = 0; t < tiles; t++) begin
      for (int f = 0; f < cfg.frames; f++) begin
        no_reuse_bytes += window_bytes(t, f);
      end
    end
    if (!cfg.align && window_read_bytes != minimum_bytes()) begin
      fail($sformatf(
           "%s: read %0d bytes, each needed beat once is %0d",
           cfg.name,
           window_read_bytes,
           minimum_bytes()
           ));
    end
    if (window_read_bytes > no_reuse_bytes) begin
      fail($sformatf(
           "%s: read %0d bytes, more than %0d without reuse",
           cfg.name,
           window_read_bytes,
           no_reuse_bytes
           ));
    end
    if (expected_errors.size() != 0) fail("error reports missing");
    if (proto_seen != stray_sent) begin
      fail($sformatf("%0d stray responses, %0d reported", stray_sent, proto_seen));
    end
    if (cfg.paced) begin
      if (stall_cycles > longint'(16 * (tiles - 1) * cfg.frames)) begin
        fail($sformatf("%s: paced merge waited %0d cycles for window data", cfg.name, stall_cycles
             ));
      end
      $display("%-12s paced merge waited %0d cycles in %0d windows after the first tile", cfg.name,
               stall_cycles, (tiles - 1) * cfg.frames);
    end
    if (cfg.check_rate) begin
      longint unsigned per_tile;
      per_tile = (last_beat_cycle - start_cycle) / longint'(tiles);
      if (per_tile > longint'((cfg.frames - 1) * 512)) begin
        fail($sformatf(
             "%s: %0d cycles per tile, merge needs %0d", cfg.name, per_tile, (cfg.frames - 1) * 512
             ));
      end
      $display("%-12s %0d cycles per tile against %0d", cfg.name, per_tile, (cfg.frames - 1) * 512);
    end
    $display(
        "%-12s %0dx%0d n=%0d ref=%0d align=%0d: %0d cycles, read %.3f x ideal (no reuse %.3f), %0d estimator bursts",
        cfg.name, cfg.width, cfg.height, cfg.frames, cfg.ref_index, cfg.align, cycle - start_cycle,
        real'(window_read_bytes) / real'(ideal), real'(no_reuse_bytes) / real'(ideal),
        est_bursts_done);
  endtask

  function automatic job_cfg_t base_cfg(string name, int width, int height, int frames,
                                        int ref_index);
    job_cfg_t c;
    c.name = name;
    c.width = width;
    c.height = height;
    c.frames = frames;
    c.ref_index = ref_index;
    c.align = 0;
    c.in_base = 64'h1_2340_0000;
    c.ar_ready_pct = 70;
    c.win_ready_pct = 60;
    c.tile_ready_pct = 50;
    c.reorder = 1;
    c.estimator = 0;
    c.stray_beats = 0;
    c.error_estimator = -1;
    c.halt_cycle = 0;
    c.reset_cycle = 0;
    c.check_rate = 0;
    c.paced = 0;
    return c;
  endfunction

  initial begin
    job_cfg_t c;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    // pulse so that the asynchronous reset has an edge to act on
    rst_ni = 1'b0;
    #1 rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    jc_mg_start = 1'b0;
    jc_mg_job = '0;
    jc_all_halt = 1'b0;
    jc_all_flush = 1'b0;
    slave_active = 1'b0;
    merge_active = 1'b0;
    cfg = base_cfg("reset", 64, 64, 2, 1);
    repeat (5) @(posedge clk);
    if (m_axi_arvalid || tf_mg_win_valid || tf_mg_tile_valid || tf_me_rd_req_ready) begin
      fail("valid or ready high during reset");
    end
    if (!m_axi_rready) fail("rready low during reset, ahead of the top's reset gate");
    rst_ni <= 1'b1;
    @(posedge clk);
    if (!m_axi_rready) fail("rready low after reset");
    if (!tf_jc_idle) fail("not idle after reset");

    c = base_cfg("aligned", 128, 96, 2, 1);
    run_job(c, 1);

    c = base_cfg("ragged", 100, 70, 3, 2);
    c.estimator = 1;
    run_job(c, 2);

    c = base_cfg("narrow", 98, 66, 5, 3);
    c.win_ready_pct = 30;
    c.estimator = 1;
    run_job(c, 3);

    c = base_cfg("eight", 64, 64, 8, 7);
    c.tile_ready_pct = 10;
    run_job(c, 0);

    c = base_cfg("vectors", 130, 100, 4, 1);
    c.align = 1;
    c.estimator = 1;
    run_job(c, 1);

    c = base_cfg("vectors7", 98, 64, 7, 4);
    c.align = 1;
    c.win_ready_pct = 90;
    run_job(c, 2);

    c = base_cfg("pages", 320, 64, 2, 1);
    c.in_base = 64'h1_0000_0300;
    c.estimator = 1;
    run_job(c, 3);

    c = base_cfg("wide", 4098, 64, 2, 1);
    c.win_ready_pct = 90;
    c.tile_ready_pct = 90;
    run_job(c, 1);

    c = base_cfg("tall", 64, 200, 3, 1);
    c.in_base = 64'hff_fff0_0000;
    run_job(c, 2);

    c = base_cfg("in_order", 96, 96, 3, 1);
    c.reorder = 0;
    c.ar_ready_pct = 100;
    run_job(c, 0);

    c = base_cfg("errors", 96, 64, 3, 2);
    c.estimator = 1;
    c.error_burst = '{5, 40, 41, 77};
    c.error_resp = '{2, 3, 2, 3};
    c.error_estimator = 3;
    c.stray_beats = 3;
    run_job(c, 1);

    c = base_cfg("halt", 256, 128, 4, 2);
    c.estimator = 1;
    c.halt_cycle = 3000;
    run_job(c, 2);

    c = base_cfg("reset", 192, 96, 3, 1);
    c.estimator = 1;
    c.reset_cycle = 2500;
    run_job(c, 3);

    c = base_cfg("after_reset", 128, 64, 2, 0);
    c.estimator = 1;
    run_job(c, 0);

    c = base_cfg("after_halt", 66, 64, 2, 1);
    c.estimator = 1;
    run_job(c, 3);

    c = base_cfg("rate2", 256, 64, 2, 1);
    c.ar_ready_pct = 100;
    c.win_ready_pct = 100;
    c.tile_ready_pct = 100;
    c.check_rate = 1;
    run_job(c, 0);

    c = base_cfg("rate4", 256, 64, 4, 0 + 2);
    c.ar_ready_pct = 100;
    c.win_ready_pct = 100;
    c.tile_ready_pct = 100;
    c.check_rate = 1;
    run_job(c, 1);

    c = base_cfg("paced2", 256, 96, 2, 1);
    c.ar_ready_pct = 90;
    c.tile_ready_pct = 100;
    c.paced = 1;
    run_job(c, 2);

    c = base_cfg("paced5", 160, 64, 5, 3);
    c.ar_ready_pct = 90;
    c.tile_ready_pct = 100;
    c.paced = 1;
    c.estimator = 1;
    run_job(c, 3);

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
