module tb_ltm_axi;

  import tcn_pkg::AXI_ID_W;
  import tcn_pkg::AXI_IDS;
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_LEN_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_STRB_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_pkg::AXI_RESP_OKAY;
  import tcn_pkg::AXI_RESP_SLVERR;
  import tcn_pkg::AXI_RESP_DECERR;
  import tcn_ltm_pkg::*;

  localparam int unsigned Watchdog = 300000;
  localparam int unsigned Page = 4096;

  typedef struct {
    bit enable;
    bit chunked;
    longint unsigned base;
    int stride;
    int row_bytes;
    int rows;
    int ready_pct;
    // the consumer holds ready low until this stream has delivered its last beat
    int wait_for;
  } stream_cfg_t;

  typedef struct {
    bit enable;
    bit chunked;
    longint unsigned base;
    int stride;
    int row_bytes;
    int rows;
    int beat_pct;
    int burst_pct;
    // a fixed beat rate: one beat offered every period cycles
    int period;
    bit holes;
  } client_cfg_t;

  typedef struct {
    string name;
    stream_cfg_t stream[RD_STREAMS];
    client_cfg_t client[WR_CLIENTS];
    int ar_ready_pct;
    int r_latency_min;
    int r_latency_max;
    int r_gap_pct;
    int r_error_bursts[$];
    // the first burst of two beats or more from each of these on has rlast one beat early
    int r_short_bursts[$];
    int r_stray;
    int aw_ready_pct;
    int w_ready_pct;
    int b_latency_max;
    int b_error_bursts[$];
    int b_stray;
    int halt_cycle;
    bit halt_on_full;
    bit halt_on_error;
    int reset_cycle;
    bit measure_raw;
    bit measure_output;
    bit measure_w;
  } cfg_t;

  typedef struct {
    longint unsigned addr;
    bit bottom;
    bit chunk_last;
    bit row_last;
    bit frame_last;
  } exp_beat_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int last;
    int beat;
    longint unsigned ready_cycle;
    logic [1:0] resp;
    int first_error;
    int stream;
  } rburst_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int beat;
    int client;
  } awburst_t;

  typedef struct {
    int id;
    longint unsigned addr;
    longint unsigned ready_cycle;
    logic [1:0] resp;
    int client;
  } bresp_t;

  typedef struct {
    bit write;
    logic [1:0] resp;
    longint unsigned addr;
    int source;
  } err_t;

  logic                              clk;
  logic                              rst_ni;
  int unsigned                       seed;
  longint unsigned                   cycle;
  int                                errors;

  // controls
  logic                              halt;
  logic                              halt_seen;
  logic                              flush;
  logic                              pass_start;
  tcn_ltm_pass_t                     pass;

  // read master
  logic                              rd_done;
  logic                              rd_idle;
  logic             [RD_STREAMS-1:0] rd_valid;
  logic             [RD_STREAMS-1:0] rd_ready;
  tcn_ltm_rd_beat_t [RD_STREAMS-1:0] rd_beat;
  logic                              rd_err_valid;
  tcn_ltm_axi_err_t                  rd_err;
  logic                              rd_proto_err;
  logic             [  AXI_ID_W-1:0] m_axi_arid;
  logic             [AXI_ADDR_W-1:0] m_axi_araddr;
  logic             [ AXI_LEN_W-1:0] m_axi_arlen;
  logic             [           2:0] m_axi_arsize;
  logic             [           1:0] m_axi_arburst;
  logic             [           3:0] m_axi_arcache;
  logic             [           2:0] m_axi_arprot;
  logic                              m_axi_arvalid;
  logic                              m_axi_arready;
  logic             [  AXI_ID_W-1:0] m_axi_rid;
  logic             [AXI_DATA_W-1:0] m_axi_rdata;
  logic             [           1:0] m_axi_rresp;
  logic                              m_axi_rlast;
  logic                              m_axi_rvalid;
  logic                              m_axi_rready;

  // write master
  logic             [WR_CLIENTS-1:0] wr_beat_valid;
  logic             [WR_CLIENTS-1:0] wr_beat_ready;
  tcn_ltm_wbeat_t   [WR_CLIENTS-1:0] wr_beat;
  logic             [WR_CLIENTS-1:0] wr_burst_valid;
  logic             [WR_CLIENTS-1:0] wr_burst_ready;
  tcn_ltm_wburst_t  [WR_CLIENTS-1:0] wr_burst;
  logic                              wr_idle;
  logic                              wr_err_valid;
  tcn_ltm_axi_err_t                  wr_err;
  logic                              wr_proto_err;
  logic             [  AXI_ID_W-1:0] m_axi_awid;
  logic             [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic             [ AXI_LEN_W-1:0] m_axi_awlen;
  logic             [           2:0] m_axi_awsize;
  logic             [           1:0] m_axi_awburst;
  logic             [           3:0] m_axi_awcache;
  logic             [           2:0] m_axi_awprot;
  logic                              m_axi_awvalid;
  logic                              m_axi_awready;
  logic             [AXI_DATA_W-1:0] m_axi_wdata;
  logic             [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                              m_axi_wlast;
  logic                              m_axi_wvalid;
  logic                              m_axi_wready;
  logic             [  AXI_ID_W-1:0] m_axi_bid;
  logic             [           1:0] m_axi_bresp;
  logic                              m_axi_bvalid;
  logic                              m_axi_bready;

  tcn_ltm_rd u_rd (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .halt_i         (halt),
      .flush_i        (flush),
      .pass_start_i   (pass_start),
      .pass_i         (pass),
      .done_o         (rd_done),
      .idle_o         (rd_idle),
      .beat_valid_o   (rd_valid),
      .beat_ready_i   (rd_ready),
      .beat_ready_shared_i('0),
      .beat_o         (rd_beat),
      .err_valid_o    (rd_err_valid),
      .err_o          (rd_err),
      .proto_err_o    (rd_proto_err),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arcache_o(m_axi_arcache),
      .m_axi_arprot_o (m_axi_arprot),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_rid_i    (m_axi_rid),
      .m_axi_rdata_i  (m_axi_rdata),
      .m_axi_rresp_i  (m_axi_rresp),
      .m_axi_rlast_i  (m_axi_rlast),
      .m_axi_rvalid_i (m_axi_rvalid),
      .m_axi_rready_o (m_axi_rready)
  );

  tcn_ltm_wr u_wr (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .halt_i         (halt),
      .flush_i        (flush),
      .beat_valid_i   (wr_beat_valid),
      .beat_ready_o   (wr_beat_ready),
      .beat_i         (wr_beat),
      .burst_valid_i  (wr_burst_valid),
      .burst_ready_o  (wr_burst_ready),
      .burst_i        (wr_burst),
      .idle_o         (wr_idle),
      .err_valid_o    (wr_err_valid),
      .err_o          (wr_err),
      .proto_err_o    (wr_proto_err),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_bid_i    (m_axi_bid),
      .m_axi_bresp_i  (m_axi_bresp),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR @%0d: %s", cycle, message);
    end
  endfunction

  // read memory contents are a hash of the address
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

  cfg_t cfg;
  bit slave_active;
  bit traffic_active;

  // expected read streams
  exp_beat_t expected[RD_STREAMS][$];
  int beats_read[longint unsigned];
  int stream_beats[RD_STREAMS];

  function automatic void add_row_beats(int s, longint unsigned row_addr, int first, int count,
                                        bit bottom, bit row_end, bit frame_end);
    for (int b = 0; b < count; b++) begin
      exp_beat_t beat;
      beat.addr = row_addr + 16 * longint'(first + b);
      beat.bottom = bottom;
      beat.chunk_last = (b == count - 1);
      beat.row_last = row_end && (b == count - 1);
      beat.frame_last = frame_end && (b == count - 1);
      expected[s].push_back(beat);
      beats_read[beat.addr] = 0;
    end
  endfunction

  // stream order: rows in sixteen-beat chunks, a chunked stream pairing rows 2y and 2y + 1
  function automatic void build_stream(int s);
    stream_cfg_t st;
    int row_beats;
    int chunks;
    int groups;
    st = cfg.stream[s];
    expected[s].delete();
    if (!st.enable) return;
    row_beats = (st.row_bytes + 15) / 16;
    chunks = (row_beats + 15) / 16;
    groups = st.chunked ? st.rows / 2 : st.rows;
    for (int g = 0; g < groups; g++) begin
      for (int c = 0; c < chunks; c++) begin
        int count;
        count = (row_beats - 16 * c < 16) ? row_beats - 16 * c : 16;
        for (int h = 0; h < (st.chunked ? 2 : 1); h++) begin
          int row;
          bit row_end;
          row = st.chunked ? 2 * g + h : g;
          row_end = (c == chunks - 1) && (h == (st.chunked ? 1 : 0));
          add_row_beats(s, st.base + longint'(row) * st.stride, 16 * c, count, h == 1, row_end,
                        row_end && (g == groups - 1));
        end
      end
    end
    stream_beats[s] = expected[s].size();
  endfunction

  function automatic int stream_of_addr(longint unsigned addr);
    for (int s = 0; s < RD_STREAMS; s++) begin
      if (cfg.stream[s].enable && addr >= cfg.stream[s].base
          && addr < cfg.stream[s].base + longint'(cfg.stream[s].rows) * cfg.stream[s].stride) begin
        return s;
      end
    end
    return -1;
  endfunction

  // read slave
  rburst_t rbursts[$];
  bit [AXI_IDS-1:0] r_busy;
  int ar_count;
  int r_outstanding;
  int r_outstanding_max;
  int r_stray_left;
  int r_stray_sent;
  int r_short_left[$];
  int r_short_sent;
  bit short_beats[longint unsigned];
  int rd_proto_seen;
  err_t rd_errors_expected[$];
  int ar_after_halt;
  bit ar_waiting;
  bit halt_seen_r;
  bit r_stray_bus;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      rbursts.delete();
      r_busy = '0;
      r_outstanding = 0;
    end else begin
      if (!m_axi_rready) fail("rready low out of reset");
      if (rd_idle && (r_outstanding != 0 || m_axi_arvalid)) begin
        fail($sformatf("read idle with %0d bursts outstanding", r_outstanding));
      end

      // read data accepted at this edge
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast && !r_stray_bus) begin
          r_busy[m_axi_rid] = 1'b0;
          r_outstanding--;
        end
        m_axi_rvalid <= 1'b0;
      end

      // address channel
      if (m_axi_arvalid && m_axi_arready) begin
        rburst_t burst;
        longint unsigned addr;
        int s;
        addr = longint'(m_axi_araddr);
        if (r_busy[m_axi_arid]) fail($sformatf("arid %0d reused while outstanding", m_axi_arid));
        if (m_axi_arlen > 15) fail("arlen above 15");
        if (m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01) fail("arsize or arburst wrong");
        if (m_axi_arcache != 4'b0011 || m_axi_arprot != 3'b000) fail("arcache or arprot wrong");
        if (addr[3:0] != 0) fail("araddr not beat aligned");
        if ((addr >> 12) != ((addr + 16 * (longint'(m_axi_arlen) + 1) - 1) >> 12)) begin
          fail($sformatf("read burst at %h crosses 4 KB", addr));
        end
        s = stream_of_addr(addr);
        for (int b = 0; b <= int'(m_axi_arlen); b++) begin
          longint unsigned beat_addr;
          beat_addr = addr + 16 * longint'(b);
          if (!beats_read.exists(beat_addr)) begin
            fail($sformatf("read of %h, which no stream needs", beat_addr));
          end else begin
            if (beats_read[beat_addr] != 0) fail($sformatf("beat %h read twice", beat_addr));
            beats_read[beat_addr]++;
          end
        end
        r_busy[m_axi_arid] = 1'b1;
        r_outstanding++;
        if (r_outstanding > r_outstanding_max) r_outstanding_max = r_outstanding;
        burst.id = int'(m_axi_arid);
        burst.addr = addr;
        burst.len = int'(m_axi_arlen);
        burst.last = burst.len;
        burst.beat = 0;
        burst.ready_cycle = cycle + longint'($urandom_range(cfg.r_latency_min, cfg.r_latency_max));
        burst.resp = AXI_RESP_OKAY;
        burst.first_error = -1;
        burst.stream = s;
        foreach (cfg.r_error_bursts[i]) begin
          if (cfg.r_error_bursts[i] == ar_count) begin
            burst.resp = ($urandom_range(0, 1) == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
            burst.first_error = $urandom_range(0, burst.len);
          end
        end
        if (r_short_left.size() > 0 && ar_count >= r_short_left[0] && burst.len > 0) begin
          burst.last = burst.len - 1;
          short_beats[addr+16*longint'(burst.len)] = 1'b1;
          void'(r_short_left.pop_front());
          r_short_sent++;
        end
        ar_count++;
        rbursts.push_back(burst);
      end
      m_axi_arready <= slave_active && ($urandom_range(0, 99) < cfg.ar_ready_pct);

      // an AR first presented after the halt was seen
      if (m_axi_arvalid && !ar_waiting && halt_seen_r) ar_after_halt++;
      ar_waiting  = m_axi_arvalid && !m_axi_arready;
      halt_seen_r = halt;

      // next read beat, bursts interleaved in any order
      if (!m_axi_rvalid || m_axi_rready) begin
        int eligible[$];
        eligible.delete();
        for (int i = 0; i < rbursts.size(); i++) begin
          if (rbursts[i].ready_cycle <= cycle) eligible.push_back(i);
        end
        if (r_stray_left > 0 && r_busy != '1 && $urandom_range(0, 29) == 0) begin
          int id;
          do begin
            id = $urandom_range(0, AXI_IDS - 1);
          end while (r_busy[id]);
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= AXI_ID_W'(id);
          m_axi_rdata  <= '0;
          m_axi_rresp  <= AXI_RESP_OKAY;
          m_axi_rlast  <= 1'b1;
          r_stray_bus = 1'b1;
          r_stray_left--;
          r_stray_sent++;
        end else if (eligible.size() > 0 && $urandom_range(0, 99) >= cfg.r_gap_pct) begin
          int pick;
          bit error_beat;
          pick = eligible[$urandom_range(0, eligible.size()-1)];
          r_stray_bus = 1'b0;
          error_beat = rbursts[pick].first_error >= 0 && rbursts[pick].beat >= rbursts[pick].first_error
                       && ($urandom_range(0, 1) == 0 ||
              rbursts[pick].beat == rbursts[pick].first_error);
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= AXI_ID_W'(rbursts[pick].id);
          m_axi_rdata  <= mem_beat(rbursts[pick].addr + 16 * longint'(rbursts[pick].beat));
          m_axi_rresp  <= error_beat ? rbursts[pick].resp : AXI_RESP_OKAY;
          m_axi_rlast  <= (rbursts[pick].beat == rbursts[pick].last);
          if (rbursts[pick].beat == rbursts[pick].first_error) begin
            err_t expected_error;
            expected_error.write  = 1'b0;
            expected_error.resp   = rbursts[pick].resp;
            expected_error.addr   = rbursts[pick].addr;
            expected_error.source = rbursts[pick].stream;
            rd_errors_expected.push_back(expected_error);
          end
          if (rbursts[pick].beat == rbursts[pick].last) begin
            rbursts.delete(pick);
          end else begin
            rbursts[pick].beat++;
          end
        end
      end
    end
  end

  // read streams
  int delivered[RD_STREAMS];
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  int rd_done_count;
  bit read_running;

  for (genvar s = 0; s < RD_STREAMS; s++) begin : g_consumer
    always @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ready[s] <= 1'b0;
      end else begin
        if (rd_valid[s] && rd_ready[s]) begin
          if (expected[s].size() == 0) begin
            fail($sformatf("stream %0d beat beyond its last", s));
          end else begin
            exp_beat_t want;
            want = expected[s].pop_front();
            // the beat missing from a short burst is drained from a stale reorder word, so only
            // its flags are checked
            if (rd_beat[s].data !== mem_beat(want.addr) && !short_beats.exists(want.addr)) begin
              fail($sformatf(
                   "stream %0d beat %0d of %h: data %h", s, delivered[s], want.addr, rd_beat[s].data
                   ));
            end
            if (rd_beat[s].bottom !== want.bottom || rd_beat[s].chunk_last !== want.chunk_last
                || rd_beat[s].row_last !== want.row_last
                || rd_beat[s].frame_last !== want.frame_last) begin
              fail($sformatf(
                   "stream %0d beat %0d of %h: flags %b%b%b%b, expected %b%b%b%b",
                   s,
                   delivered[s],
                   want.addr,
                   rd_beat[s].bottom,
                   rd_beat[s].chunk_last,
                   rd_beat[s].row_last,
                   rd_beat[s].frame_last,
                   want.bottom,
                   want.chunk_last,
                   want.row_last,
                   want.frame_last
                   ));
            end
          end
          if (s == RD_RAW) begin
            if (delivered[s] == 0) first_beat_cycle = cycle;
            last_beat_cycle = cycle;
          end
          delivered[s]++;
        end
        rd_ready[s] <= traffic_active && ($urandom_range(
            0, 99
        ) < cfg.stream[s].ready_pct) && !waiting(
            s
        );
      end
    end
  end

  function automatic bit waiting(int s);
    if (cfg.stream[s].wait_for < 0) return 1'b0;
    return expected[cfg.stream[s].wait_for].size() != 0;
  endfunction

  always @(posedge clk) begin
    if (rst_ni && rd_done) begin
      rd_done_count++;
      if (!read_running) fail("read done outside a pass");
      for (int s = 0; s < RD_STREAMS; s++) begin
        if (expected[s].size() != 0 && !halt) begin
          fail($sformatf("read done with %0d beats of stream %0d to come", expected[s].size(), s));
        end
      end
    end
  end

  // write clients
  tcn_ltm_wbeat_t client_beats[WR_CLIENTS][$];
  tcn_ltm_wburst_t client_bursts[WR_CLIENTS][$];
  int beat_index[WR_CLIENTS];
  int burst_index[WR_CLIENTS];
  int client_credit[WR_CLIENTS];
  int client_backlog_max[WR_CLIENTS];
  longint unsigned client_first[WR_CLIENTS];
  longint unsigned client_last[WR_CLIENTS];
  logic [7:0] expected_mem[longint unsigned];
  int written[longint unsigned];

  function automatic void add_write_burst(int c, longint unsigned row_addr, int row_bytes,
                                          int first_beat, int count);
    tcn_ltm_wburst_t burst;
    burst.addr = AXI_ADDR_W'(row_addr + 16 * longint'(first_beat));
    burst.len  = 4'(count - 1);
    client_bursts[c].push_back(burst);
    for (int b = 0; b < count; b++) begin
      tcn_ltm_wbeat_t beat;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        int offset;
        offset = 16 * (first_beat + b) + i;
        beat.data[8*i+:8] = 8'($urandom);
        beat.strb[i] = (offset < row_bytes) && (!cfg.client[c].holes || $urandom_range(0, 3) != 0);
        if (beat.strb[i]) begin
          expected_mem[row_addr+longint'(offset)] = beat.data[8*i+:8];
        end
      end
      client_beats[c].push_back(beat);
    end
  endfunction

  // one piece of a row, cut into bursts at 4 KB as every client does
  function automatic void add_write_piece(int c, longint unsigned row_addr, int row_bytes,
                                          int first_beat, int count);
    while (count > 0) begin
      longint unsigned addr;
      int page_beats;
      int n;
      addr = row_addr + 16 * longint'(first_beat);
      page_beats = int'((Page - (addr % Page)) / 16);
      n = (count < page_beats) ? count : page_beats;
      add_write_burst(c, row_addr, row_bytes, first_beat, n);
      first_beat += n;
      count -= n;
    end
  endfunction

  function automatic void build_client(int c);
    client_cfg_t cl;
    int row_beats;
    cl = cfg.client[c];
    client_beats[c].delete();
    client_bursts[c].delete();
    beat_index[c] = 0;
    burst_index[c] = 0;
    client_credit[c] = 0;
    client_backlog_max[c] = 0;
    if (!cl.enable) return;
    row_beats = (cl.row_bytes + 15) / 16;
    if (cl.chunked) begin
      for (int y = 0; y < cl.rows / 2; y++) begin
        for (int first = 0; first < row_beats; first += 16) begin
          int count;
          count = (row_beats - first < 16) ? row_beats - first : 16;
          for (int h = 0; h < 2; h++) begin
            add_write_piece(c, cl.base + longint'(2 * y + h) * cl.stride, cl.row_bytes, first,
                            count);
          end
        end
      end
    end else begin
      for (int r = 0; r < cl.rows; r++) begin
        int first;
        first = 0;
        while (first < row_beats) begin
          int count;
          count = (row_beats - first < 16) ? row_beats - first : 16;
          add_write_piece(c, cl.base + longint'(r) * cl.stride, cl.row_bytes, first, count);
          first += count;
        end
      end
    end
  endfunction

  function automatic int client_of_addr(longint unsigned addr);
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (cfg.client[c].enable && addr >= cfg.client[c].base
          && addr < cfg.client[c].base + longint'(cfg.client[c].rows) * cfg.client[c].stride) begin
        return c;
      end
    end
    return -1;
  endfunction

  // the write master stages with the halt of the cycle before
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_seen <= 1'b0;
    end else begin
      halt_seen <= halt;
    end
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_client
    always @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_beat_valid[c]  <= 1'b0;
        wr_burst_valid[c] <= 1'b0;
      end else if (flush) begin
        wr_beat_valid[c]  <= 1'b0;
        wr_burst_valid[c] <= 1'b0;
      end else begin
        bit beat_free;
        bit burst_free;
        if (halt && halt_seen && wr_beat_valid[c] && !wr_beat_ready[c])
          fail("client beat refused during a halt");
        beat_free  = !wr_beat_valid[c] || wr_beat_ready[c];
        burst_free = !wr_burst_valid[c] || wr_burst_ready[c];
        if (wr_beat_valid[c] && wr_beat_ready[c]) begin
          beat_index[c]++;
          if (cfg.client[c].period > 0) client_credit[c]--;
          client_last[c] = cycle;
        end
        if (wr_burst_valid[c] && wr_burst_ready[c]) begin
          burst_index[c]++;
        end

        // a paced client produces one beat every period cycles and pushes its backlog
        if (traffic_active && cfg.client[c].period > 0 && beat_index[c] + client_credit[c] < client_beats[c].size()
            && cycle % longint'(cfg.client[c].period) == 0) begin
          if (client_credit[c] == 0 && beat_index[c] == 0) client_first[c] = cycle;
          client_credit[c]++;
        end
        if (client_credit[c] > client_backlog_max[c]) client_backlog_max[c] = client_credit[c];

        if (beat_free) begin
          bit offer;
          offer = traffic_active && beat_index[c] < client_beats[c].size()
                  && ((cfg.client[c].period > 0) ? client_credit[c] > 0
                                                 : $urandom_range(0, 99) < cfg.client[c].beat_pct);
          wr_beat_valid[c] <= offer;
          if (offer) wr_beat[c] <= client_beats[c][beat_index[c]];
        end
        if (burst_free) begin
          bit offer;
          offer = traffic_active && burst_index[c] < client_bursts[c].size() &&
              $urandom_range(0, 99) < cfg.client[c].burst_pct;
          wr_burst_valid[c] <= offer;
          if (offer) wr_burst[c] <= client_bursts[c][burst_index[c]];
        end
      end
    end
  end

  // write slave
  awburst_t aw_list[$];
  bresp_t b_list[$];
  bit [AXI_IDS-1:0] w_busy;
  int aw_count;
  int w_outstanding;
  int b_stray_left;
  int b_stray_sent;
  int wr_proto_seen;
  err_t wr_errors_expected[$];
  int aw_after_halt;
  int w_beats;
  int w_beats_halted;
  bit aw_waiting;
  bit w_waiting;
  bit halt_seen_w;
  bit b_stray_bus;
  bit w_in_burst;
  longint unsigned w_first_cycle;
  longint unsigned w_last_cycle;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      aw_list.delete();
      b_list.delete();
      w_busy = '0;
      w_outstanding = 0;
      w_in_burst = 1'b0;
      w_waiting = 1'b0;
    end else begin
      if (!m_axi_bready) fail("bready low out of reset");
      if (wr_idle && (w_outstanding != 0 || m_axi_awvalid || m_axi_wvalid || aw_list.size() != 0)) begin
        fail($sformatf("write idle with %0d bursts outstanding", w_outstanding));
      end
      if (w_in_burst && !m_axi_wvalid) fail("wvalid dropped inside a burst");

      // response accepted at this edge
      if (m_axi_bvalid && m_axi_bready) begin
        if (!b_stray_bus) begin
          w_busy[m_axi_bid] = 1'b0;
          w_outstanding--;
          bursts_done++;
        end
        m_axi_bvalid <= 1'b0;
      end

      // address channel
      if (m_axi_awvalid && m_axi_awready) begin
        awburst_t burst;
        longint unsigned addr;
        addr = longint'(m_axi_awaddr);
        if (w_busy[m_axi_awid]) fail($sformatf("awid %0d reused while outstanding", m_axi_awid));
        if (m_axi_awlen > 15) fail("awlen above 15");
        if (m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01) fail("awsize or awburst wrong");
        if (m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000) fail("awcache or awprot wrong");
        if (addr[3:0] != 0) fail("awaddr not beat aligned");
        if ((addr >> 12) != ((addr + 16 * (longint'(m_axi_awlen) + 1) - 1) >> 12)) begin
          fail($sformatf("write burst at %h crosses 4 KB", addr));
        end
        w_busy[m_axi_awid] = 1'b1;
        w_outstanding++;
        burst.id = int'(m_axi_awid);
        burst.addr = addr;
        burst.len = int'(m_axi_awlen);
        burst.beat = 0;
        burst.client = client_of_addr(addr);
        aw_list.push_back(burst);
      end
      m_axi_awready <= slave_active && ($urandom_range(0, 99) < cfg.aw_ready_pct);

      if (m_axi_awvalid && !aw_waiting && halt_seen_w) aw_after_halt++;
      aw_waiting = m_axi_awvalid && !m_axi_awready;

      // a beat loaded while halted carries no strobes
      if (m_axi_wvalid && !w_waiting && halt_seen_w && m_axi_wstrb != '0) begin
        fail("W beat presented after the halt with strobes set");
      end
      w_waiting   = m_axi_wvalid && !m_axi_wready;
      halt_seen_w = halt;

      // data channel
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_list.size() == 0) begin
          fail("W beat before its AW");
        end else begin
          longint unsigned base;
          base = aw_list[0].addr + 16 * longint'(aw_list[0].beat);
          if (m_axi_wlast != (aw_list[0].beat == aw_list[0].len)) begin
            fail($sformatf(
                 "wlast %0b on beat %0d of a %0d-beat burst",
                 m_axi_wlast,
                 aw_list[0].beat,
                 aw_list[0].len + 1
                 ));
          end
          for (int i = 0; i < BEAT_BYTES; i++) begin
            if (m_axi_wstrb[i]) begin
              longint unsigned a;
              a = base + longint'(i);
              if (!expected_mem.exists(a)) begin
                fail($sformatf("byte %h written, which no client strobed", a));
              end else if (expected_mem[a] != m_axi_wdata[8*i+:8]) begin
                fail($sformatf(
                     "byte %h written as %h, expected %h", a, m_axi_wdata[8*i+:8], expected_mem[a]
                     ));
              end
              if (written.exists(a)) begin
                fail($sformatf("byte %h written twice", a));
                written[a]++;
              end else begin
                written[a] = 1;
              end
            end
          end
          if (halt) w_beats_halted++;
          if (w_beats == 0) w_first_cycle = cycle;
          w_last_cycle = cycle;
          w_beats++;
          if (aw_list[0].beat == aw_list[0].len) begin
            bresp_t response;
            response.id = aw_list[0].id;
            response.addr = aw_list[0].addr;
            response.client = aw_list[0].client;
            response.ready_cycle = cycle + longint'($urandom_range(1, cfg.b_latency_max));
            response.resp = AXI_RESP_OKAY;
            foreach (cfg.b_error_bursts[i]) begin
              if (cfg.b_error_bursts[i] == aw_count) begin
                response.resp = ($urandom_range(0, 1) == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
              end
            end
            aw_count++;
            b_list.push_back(response);
            void'(aw_list.pop_front());
          end else begin
            aw_list[0].beat++;
          end
        end
      end
      w_in_burst = m_axi_wvalid && !(m_axi_wready && m_axi_wlast);
      m_axi_wready <= slave_active && ($urandom_range(0, 99) < cfg.w_ready_pct);

      // responses in any order
      if (!m_axi_bvalid || m_axi_bready) begin
        int eligible[$];
        eligible.delete();
        for (int i = 0; i < b_list.size(); i++) begin
          if (b_list[i].ready_cycle <= cycle) eligible.push_back(i);
        end
        if (b_stray_left > 0 && w_busy != '1 && $urandom_range(0, 29) == 0) begin
          int id;
          do begin
            id = $urandom_range(0, AXI_IDS - 1);
          end while (w_busy[id]);
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= AXI_ID_W'(id);
          m_axi_bresp  <= AXI_RESP_OKAY;
          b_stray_bus = 1'b1;
          b_stray_left--;
          b_stray_sent++;
        end else if (eligible.size() > 0 && $urandom_range(0, 3) != 0) begin
          int pick;
          pick = eligible[$urandom_range(0, eligible.size()-1)];
          b_stray_bus = 1'b0;
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= AXI_ID_W'(b_list[pick].id);
          m_axi_bresp  <= b_list[pick].resp;
          if (b_list[pick].resp != AXI_RESP_OKAY) begin
            err_t expected_error;
            expected_error.write  = 1'b1;
            expected_error.resp   = b_list[pick].resp;
            expected_error.addr   = b_list[pick].addr;
            expected_error.source = b_list[pick].client;
            wr_errors_expected.push_back(expected_error);
          end
          b_list.delete(pick);
        end
      end
    end
  end

  // an idle write master has sent every beat and burst its clients pushed and has every response
  int bursts_done;
  bit idle_check;

  always @(negedge clk) begin
    if (rst_ni && wr_idle && idle_check) begin
      int beats_pushed;
      int bursts_pushed;
      beats_pushed  = 0;
      bursts_pushed = 0;
      for (int c = 0; c < WR_CLIENTS; c++) begin
        beats_pushed += beat_index[c];
        bursts_pushed += burst_index[c];
      end
      if (beats_pushed != w_beats || bursts_pushed != bursts_done) begin
        fail($sformatf(
             "write idle with %0d of %0d beats and %0d of %0d bursts done",
             w_beats,
             beats_pushed,
             bursts_done,
             bursts_pushed
             ));
      end
    end
  end

  // error and stray response reports
  int rd_err_seen;
  int wr_err_seen;

  function automatic void check_error(string side, tcn_ltm_axi_err_t got, ref err_t queue[$]);
    err_t want;
    if (queue.size() == 0) begin
      fail($sformatf("unexpected %s error report %p", side, got));
      return;
    end
    want = queue.pop_front();
    if (got.write !== want.write || got.resp !== want.resp || longint'(got.addr) != want.addr
        || int'(got.source) != want.source) begin
      fail($sformatf(
           "%s error report %p, expected resp %0d addr %h source %0d",
           side,
           got,
           want.resp,
           want.addr,
           want.source
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_ni) begin
      if (rd_err_valid) begin
        rd_err_seen++;
        check_error("read", rd_err, rd_errors_expected);
      end
      if (wr_err_valid) begin
        wr_err_seen++;
        check_error("write", wr_err, wr_errors_expected);
      end
      if (rd_proto_err) rd_proto_seen++;
      if (wr_proto_err) wr_proto_seen++;
    end
  end

  // scenario
  function automatic cfg_t base_cfg(string name);
    cfg_t c;
    c.name = name;
    for (int s = 0; s < RD_STREAMS; s++) begin
      c.stream[s].enable = 1'b0;
      c.stream[s].chunked = 1'b0;
      c.stream[s].base = 64'h10_0000_0000 + 64'h1000_0000 * longint'(s);
      c.stream[s].stride = 0;
      c.stream[s].row_bytes = 0;
      c.stream[s].rows = 0;
      c.stream[s].ready_pct = 60;
      c.stream[s].wait_for = -1;
    end
    for (int k = 0; k < WR_CLIENTS; k++) begin
      c.client[k].enable = 1'b0;
      c.client[k].chunked = 1'b0;
      c.client[k].base = 64'h20_0000_0000 + 64'h1000_0000 * longint'(k);
      c.client[k].stride = 0;
      c.client[k].row_bytes = 0;
      c.client[k].rows = 0;
      c.client[k].beat_pct = 70;
      c.client[k].burst_pct = 30;
      c.client[k].period = 0;
      c.client[k].holes = 1'b0;
    end
    c.ar_ready_pct = 70;
    c.r_latency_min = 1;
    c.r_latency_max = 120;
    c.r_gap_pct = 10;
    c.r_short_bursts = '{};
    c.r_stray = 0;
    c.aw_ready_pct = 70;
    c.w_ready_pct = 70;
    c.b_latency_max = 120;
    c.b_stray = 0;
    c.halt_cycle = 0;
    c.halt_on_full = 1'b0;
    c.halt_on_error = 1'b0;
    c.reset_cycle = 0;
    c.measure_raw = 1'b0;
    c.measure_output = 1'b0;
    c.measure_w = 1'b0;
    return c;
  endfunction

  function automatic int roundup16(int n);
    return (n + 15) / 16 * 16;
  endfunction

  function automatic void set_stream(ref cfg_t c, input int s, input bit chunked,
                                     input longint unsigned base, input int stride,
                                     input int row_bytes, input int rows);
    c.stream[s].enable = 1'b1;
    c.stream[s].chunked = chunked;
    c.stream[s].base = base;
    c.stream[s].stride = stride;
    c.stream[s].row_bytes = row_bytes;
    c.stream[s].rows = rows;
  endfunction

  function automatic void set_client(ref cfg_t c, input int k, input bit chunked,
                                     input longint unsigned base, input int stride,
                                     input int row_bytes, input int rows);
    c.client[k].enable = 1'b1;
    c.client[k].chunked = chunked;
    c.client[k].base = base;
    c.client[k].stride = stride;
    c.client[k].row_bytes = row_bytes;
    c.client[k].rows = rows;
  endfunction

  function automatic bit writes_complete();
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (beat_index[c] != client_beats[c].size() || burst_index[c] != client_bursts[c].size()) begin
        return 1'b0;
      end
    end
    return aw_list.size() == 0 && b_list.size() == 0 && w_outstanding == 0;
  endfunction

  function automatic bit any_read();
    for (int s = 0; s < RD_STREAMS; s++) begin
      if (cfg.stream[s].enable) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic clear_state();
    for (int s = 0; s < RD_STREAMS; s++) begin
      expected[s].delete();
      delivered[s] = 0;
      stream_beats[s] = 0;
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      client_beats[c].delete();
      client_bursts[c].delete();
      beat_index[c] = 0;
      burst_index[c] = 0;
      client_credit[c] = 0;
    end
    beats_read.delete();
    short_beats.delete();
    expected_mem.delete();
    written.delete();
    rd_errors_expected.delete();
    wr_errors_expected.delete();
  endtask

  task automatic run(cfg_t c);
    longint unsigned start;
    longint unsigned limit;
    longint unsigned halt_at;
    bit halted;
    bit reads_on;
    cfg = c;
    clear_state();
    for (int s = 0; s < RD_STREAMS; s++) build_stream(s);
    for (int k = 0; k < WR_CLIENTS; k++) build_client(k);
    reads_on = any_read();
    ar_count = 0;
    aw_count = 0;
    r_outstanding_max = 0;
    r_stray_left = cfg.r_stray;
    r_stray_sent = 0;
    r_short_left = cfg.r_short_bursts;
    r_short_sent = 0;
    b_stray_left = cfg.b_stray;
    b_stray_sent = 0;
    rd_proto_seen = 0;
    wr_proto_seen = 0;
    rd_err_seen = 0;
    wr_err_seen = 0;
    rd_done_count = 0;
    ar_after_halt = 0;
    aw_after_halt = 0;
    w_beats = 0;
    bursts_done = 0;
    w_beats_halted = 0;
    halted = 1'b0;
    halt_at = 0;

    @(posedge clk);
    pass <= '0;
    for (int s = 0; s < RD_STREAMS; s++) begin
      pass.rd[s].enable    <= cfg.stream[s].enable;
      pass.rd[s].chunked   <= cfg.stream[s].chunked;
      pass.rd[s].base      <= AXI_ADDR_W'(cfg.stream[s].base);
      pass.rd[s].stride    <= STRIDE_W'(cfg.stream[s].stride);
      pass.rd[s].row_bytes <= 16'(cfg.stream[s].row_bytes);
      pass.rd[s].rows      <= LTM_HEIGHT_W'(cfg.stream[s].rows);
    end
    pass_start <= reads_on;
    read_running = reads_on;
    slave_active = 1'b1;
    traffic_active = 1'b1;
    idle_check = 1'b1;
    start = cycle;
    @(posedge clk);
    pass_start <= 1'b0;

    limit = start + Watchdog;
    while (cycle < limit) begin
      @(posedge clk);
      if (!halted && cfg.halt_cycle > 0 && cycle == start + longint'(cfg.halt_cycle))
        halt_at = cycle;
      if (!halted && halt_at == 0 && cfg.halt_on_full && r_outstanding == AXI_IDS) halt_at = cycle;
      if (!halted && halt_at == 0 && cfg.halt_on_error && (rd_err_seen + wr_err_seen) > 0) begin
        halt_at = cycle + 3;
      end
      if (!halted && halt_at != 0 && cycle >= halt_at) begin
        halt <= 1'b1;
        halted = 1'b1;
        idle_check = 1'b0;
        $display(
            "%-14s halt at cycle %0d with %0d reads and %0d writes outstanding, %0d W bursts owed",
            cfg.name, cycle - start, r_outstanding, w_outstanding, aw_list.size());
      end
      if (halted && halt && rd_idle && wr_idle) break;
      if (cfg.reset_cycle > 0 && cycle == start + longint'(cfg.reset_cycle)) break;
      if (!halted && (!reads_on || rd_done_count > 0) && writes_complete() && wr_idle && rd_idle) begin
        break;
      end
    end
    if (cycle >= limit) begin
      fail($sformatf(
           "%s: timeout, delivered %0d/%0d %0d/%0d %0d/%0d, %0d W beats",
           cfg.name,
           delivered[0],
           stream_beats[0],
           delivered[1],
           stream_beats[1],
           delivered[2],
           stream_beats[2],
           w_beats
           ));
      // a hung master would stall every later scenario too, so the run ends here
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end

    // reset in mid-traffic, together with the memory model
    if (cfg.reset_cycle > 0) begin
      idle_check = 1'b0;
      traffic_active = 1'b0;
      slave_active = 1'b0;
      rst_ni <= 1'b0;
      halt   <= 1'b0;
      repeat (3) @(posedge clk);
      // the response readies are constant here and gated with the reset in the block top
      if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || rd_valid != '0) begin
        fail("valid high during reset");
      end
      $display("%-14s reset after %0d and %0d read beats and %0d W beats", cfg.name, delivered[0],
               delivered[1], w_beats);
      clear_state();
      rst_ni <= 1'b1;
      @(posedge clk);
      #1;
      if (!m_axi_rready || !m_axi_bready)
        fail("rready or bready low in the first cycle after reset");
      if (!rd_idle || !wr_idle) fail("not idle after reset");
      read_running = 1'b0;
      return;
    end

    if (halted) begin
      repeat (20) @(posedge clk);
      if (ar_after_halt > 0) fail($sformatf("%0d AR issued during the halt", ar_after_halt));
      if (aw_after_halt > 0) fail($sformatf("%0d AW issued during the halt", aw_after_halt));
      if (r_outstanding != 0 || rbursts.size() != 0) fail("reads outstanding at idle");
      if (w_outstanding != 0 || aw_list.size() != 0) fail("writes outstanding at idle");
      if (cfg.halt_on_full && r_outstanding_max != AXI_IDS)
        fail("halt without sixteen reads outstanding");
      flush <= 1'b1;
      traffic_active = 1'b0;
      @(posedge clk);
      flush <= 1'b0;
      halt  <= 1'b0;
      repeat (5) @(posedge clk);
      if (!rd_idle || !wr_idle) fail("not idle after the flush");
      if (rd_valid != '0 || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) begin
        fail("traffic after the flush");
      end
      if (rd_errors_expected.size() != 0 || wr_errors_expected.size() != 0)
        fail("error reports missing");
      read_running = 1'b0;
      $display("%-14s flushed after %0d/%0d raw beats, %0d W beats (%0d during the halt)",
               cfg.name, delivered[0], stream_beats[0], w_beats, w_beats_halted);
      clear_state();
      return;
    end

    // a second done would show within a few cycles
    repeat (10) @(posedge clk);
    traffic_active = 1'b0;
    read_running = 1'b0;
    idle_check = 1'b0;
    if (reads_on && rd_done_count != 1) fail($sformatf("%0d read done pulses", rd_done_count));
    for (int s = 0; s < RD_STREAMS; s++) begin
      if (expected[s].size() != 0)
        fail($sformatf("stream %0d: %0d beats missing", s, expected[s].size()));
    end
    foreach (beats_read[a]) begin
      if (beats_read[a] != 1) fail($sformatf("beat %h read %0d times", a, beats_read[a]));
    end
    foreach (expected_mem[a]) begin
      if (!written.exists(a)) fail($sformatf("byte %h never written", a));
    end
    if (rd_errors_expected.size() != 0 || wr_errors_expected.size() != 0)
      fail("error reports missing");
    if (r_short_left.size() != 0) fail($sformatf("%0d short bursts not made", r_short_left.size()));
    if (rd_proto_seen != r_stray_sent) begin
      fail($sformatf("%0d stray R beats, %0d reported", r_stray_sent, rd_proto_seen));
    end
    if (wr_proto_seen != b_stray_sent) begin
      fail($sformatf("%0d stray B responses, %0d reported", b_stray_sent, wr_proto_seen));
    end
    $display(
        "%-14s %0d cycles, read beats %0d/%0d/%0d, most reads outstanding %0d, W beats %0d, errors %0d/%0d, strays %0d/%0d, short bursts %0d",
        cfg.name, cycle - start, delivered[0], delivered[1], delivered[2], r_outstanding_max,
        w_beats, rd_err_seen, wr_err_seen, rd_proto_seen, wr_proto_seen, r_short_sent);
    if (cfg.measure_raw) begin
      real rate;
      rate = real'(delivered[0]) / real'(last_beat_cycle - first_beat_cycle + 1);
      $display("%-14s raw stream sustained %.3f beats per cycle over %0d beats", cfg.name, rate,
               delivered[0]);
      if (rate < 0.9) fail($sformatf("raw stream rate %.3f below 0.9 beats per cycle", rate));
    end
    if (cfg.measure_output) begin
      real rate;
      rate = real'(client_beats[WR_OUTPUT].size())
           / real'(client_last[WR_OUTPUT] - client_first[WR_OUTPUT] + 1);
      $display("%-14s output client %.3f beats per cycle (offered %.3f), backlog at most %0d beats",
               cfg.name, rate, 1.0 / real'(cfg.client[WR_OUTPUT].period),
               client_backlog_max[WR_OUTPUT]);
      if (client_backlog_max[WR_OUTPUT] > 24) begin
        fail($sformatf("output client backlog reached %0d beats", client_backlog_max[WR_OUTPUT]));
      end
    end
    if (cfg.measure_w) begin
      real rate;
      rate = real'(w_beats) / real'(w_last_cycle - w_first_cycle + 1);
      $display("%-14s W channel %.3f beats per cycle over %0d beats", cfg.name, rate, w_beats);
      if (rate < 0.9) fail($sformatf("W rate %.3f below 0.9 beats per cycle", rate));
    end
  endtask

  // random stream shapes: chunked raw and plane rows of any width
  function automatic void random_shapes(ref cfg_t c);
    int width;
    int bytes;
    width = 2 * $urandom_range(32, 700);
    bytes = ($urandom_range(0, 1) == 0) ? 4 * width : 2 * width;
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0000 + 16 * longint'($urandom_range(0, 1023)),
               roundup16(bytes) + 16 * $urandom_range(0, 40), bytes, 2 * $urandom_range(1, 8));
    if ($urandom_range(0, 1) == 0) begin
      int w1;
      w1 = $urandom_range(1, 400);
      set_stream(c, RD_PLANE, 1'b0, 64'h11_0000_0000 + 16 * longint'($urandom_range(0, 1023)),
                 roundup16(4 * w1), 4 * w1, $urandom_range(1, 8));
    end
    if ($urandom_range(0, 1) == 0) begin
      int w2;
      w2 = $urandom_range(1, 300);
      set_stream(c, RD_COARSE_E, 1'b0, 64'h12_0000_0000 + 16 * longint'($urandom_range(0, 1023)),
                 roundup16(2 * w2), 2 * w2, $urandom_range(1, 8));
    end
    for (int s = 0; s < RD_STREAMS; s++) c.stream[s].ready_pct = $urandom_range(20, 100);
  endfunction

  function automatic void random_clients(ref cfg_t c);
    for (int k = 0; k < WR_CLIENTS; k++) begin
      if ($urandom_range(0, 3) != 0) begin
        int bytes;
        bytes = (k == WR_HIST) ? 272 : 2 * $urandom_range(1, 600);
        set_client(c, k, k == WR_OUTPUT,
                   64'h20_0000_0000 + 64'h1000_0000 * longint'(k) + 16 * longint'($urandom_range(
                   0, 1023)), roundup16(bytes) + 16 * $urandom_range(0, 3), bytes,
                   (k == WR_HIST) ? 1 : 2 * $urandom_range(1, 4));
        c.client[k].beat_pct = $urandom_range(20, 100);
        c.client[k].burst_pct = $urandom_range(10, 100);
        c.client[k].holes = $urandom_range(0, 1);
      end
    end
  endfunction

  initial begin
    cfg_t c;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    // pulse so that the asynchronous reset has an edge to act on
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    halt = 1'b0;
    flush = 1'b0;
    pass_start = 1'b0;
    pass = '0;
    slave_active = 1'b0;
    idle_check = 1'b0;
    traffic_active = 1'b0;
    read_running = 1'b0;
    wr_beat = '0;
    wr_burst = '0;
    cfg = base_cfg("reset");
    repeat (5) @(posedge clk);
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) begin
      fail("valid high during reset");
    end
    rst_ni <= 1'b1;
    @(posedge clk);
    #1;
    if (!m_axi_rready || !m_axi_bready) fail("rready or bready low after reset");
    if (!rd_idle || !wr_idle) fail("not idle after reset");

    // chunked raw, 32-bit containers, a width that is not a multiple of the chunk, chunks across 4 KB
    c = base_cfg("raw32");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0f40, 848, 4 * 200, 12);
    run(c);

    c = base_cfg("raw16");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0a00, 2 * 300 + 56, 2 * 300, 10);
    c.stream[RD_RAW].ready_pct = 30;
    run(c);

    // apply pass: raw and gain plane, the raw consumer waiting for all of the plane
    c = base_cfg("raw_waits");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0000, 2048, 4 * 512, 24);
    set_stream(c, RD_PLANE, 1'b1, 64'h11_0000_0ff0, roundup16(4 * 129), 4 * 129, 12);
    c.stream[RD_RAW].wait_for = RD_PLANE;
    run(c);

    // and the other way round
    c = base_cfg("plane_waits");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0000, 2048, 4 * 500, 20);
    set_stream(c, RD_PLANE, 1'b1, 64'h11_0000_0100, roundup16(4 * 129), 4 * 129, 6);
    c.stream[RD_PLANE].wait_for = RD_RAW;
    run(c);

    // reconstruction pass: three plain planes with odd widths
    c = base_cfg("recon");
    set_stream(c, RD_RAW, 1'b0, 64'h10_0000_0fe0, roundup16(2 * 37), 2 * 37, 19);
    set_stream(c, RD_PLANE, 1'b0, 64'h11_0000_0ff0, roundup16(2 * 19), 2 * 19, 10);
    set_stream(c, RD_COARSE_E, 1'b0, 64'h12_0000_0f00, roundup16(4 * 19), 4 * 19, 10);
    run(c);

    // an enabled stream without rows delivers nothing and does not hold up the done
    c = base_cfg("empty_stream");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0f40, 848, 4 * 100, 4);
    set_stream(c, RD_COARSE_E, 1'b0, 64'h12_0000_0000, 64, 64, 0);
    run(c);

    // a wide frame, many chunks per row and every fourth one cut at 4 KB
    c = base_cfg("wide");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0080, 32768 + 16, 32768 - 8, 4);
    c.stream[RD_RAW].ready_pct = 90;
    run(c);

    // every write client at once, with partial strobes
    c = base_cfg("writes");
    set_client(c, WR_OUTPUT, 1'b1, 64'h20_0000_0f80, roundup16(2 * 300) + 32, 2 * 300, 8);
    set_client(c, WR_LEVELS, 1'b0, 64'h21_0000_0fe0, roundup16(2 * 75), 2 * 75, 9);
    set_client(c, WR_RECON, 1'b0, 64'h22_0000_0ff0, roundup16(4 * 38), 4 * 38, 7);
    set_client(c, WR_HIST, 1'b0, 64'h23_0000_0f80, 272, 272, 1);
    c.client[WR_OUTPUT].holes = 1'b1;
    run(c);

    // reads and writes together, errors and stray responses
    c = base_cfg("errors");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0f40, 848, 4 * 200, 10);
    set_stream(c, RD_PLANE, 1'b0, 64'h11_0000_0ff0, roundup16(4 * 50), 4 * 50, 5);
    set_client(c, WR_OUTPUT, 1'b1, 64'h20_0000_0f80, roundup16(2 * 200), 2 * 200, 6);
    set_client(c, WR_LEVELS, 1'b0, 64'h21_0000_0fe0, roundup16(2 * 75), 2 * 75, 5);
    c.r_error_bursts = '{2, 9, 10, 31};
    c.b_error_bursts = '{1, 7, 8};
    c.r_stray = 5;
    c.b_stray = 5;
    run(c);

    // rlast one beat early on six bursts spread over the three streams
    c = base_cfg("short_bursts");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0f40, 848, 4 * 200, 8);
    set_stream(c, RD_PLANE, 1'b0, 64'h11_0000_0ff0, roundup16(4 * 50), 4 * 50, 6);
    set_stream(c, RD_COARSE_E, 1'b0, 64'h12_0000_0f00, roundup16(2 * 75), 2 * 75, 6);
    c.stream[RD_PLANE].ready_pct = 20;
    c.r_short_bursts = '{0, 3, 5, 11, 17, 30};
    c.r_error_bursts = '{12};
    run(c);

    // an error followed by the halt, as the controller does it
    c = base_cfg("error_halt");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0000, 2048, 4 * 500, 20);
    set_stream(c, RD_PLANE, 1'b0, 64'h11_0000_0100, roundup16(4 * 129), 4 * 129, 6);
    set_client(c, WR_OUTPUT, 1'b1, 64'h20_0000_0f80, roundup16(2 * 500), 2 * 500, 10);
    c.r_error_bursts = '{20};
    c.halt_on_error  = 1'b1;
    run(c);

    c = base_cfg("after_halt");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0f40, 848, 4 * 200, 6);
    set_client(c, WR_OUTPUT, 1'b1, 64'h20_0000_0f80, roundup16(2 * 200), 2 * 200, 4);
    run(c);

    // halt with sixteen reads outstanding and W beats owed
    c = base_cfg("halt16");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0000, 4096, 4 * 1000, 20);
    set_stream(c, RD_PLANE, 1'b0, 64'h11_0000_0100, roundup16(4 * 500), 4 * 500, 6);
    set_stream(c, RD_COARSE_E, 1'b0, 64'h12_0000_0100, roundup16(4 * 500), 4 * 500, 6);
    set_client(c, WR_OUTPUT, 1'b1, 64'h20_0000_0f80, roundup16(2 * 800), 2 * 800, 10);
    set_client(c, WR_LEVELS, 1'b0, 64'h21_0000_0fe0, roundup16(2 * 400), 2 * 400, 9);
    for (int s = 0; s < RD_STREAMS; s++) c.stream[s].ready_pct = 15;
    c.r_latency_min = 100;
    c.r_latency_max = 120;
    c.w_ready_pct   = 20;
    c.halt_on_full  = 1'b1;
    run(c);

    // halt at a fixed time with both masters busy, then a reset in mid-traffic
    c = base_cfg("halt_busy");
    random_shapes(c);
    random_clients(c);
    c.halt_cycle = 700;
    run(c);

    c = base_cfg("reset_busy");
    random_shapes(c);
    random_clients(c);
    c.reset_cycle = 900;
    run(c);

    // rates
    c = base_cfg("raw_rate");
    set_stream(c, RD_RAW, 1'b1, 64'h10_0000_0000, 4096, 4096, 32);
    c.stream[RD_RAW].ready_pct = 100;
    c.ar_ready_pct = 100;
    c.r_latency_min = 80;
    c.r_latency_max = 80;
    c.r_gap_pct = 0;
    c.measure_raw = 1'b1;
    run(c);

    c = base_cfg("output_rate");
    set_client(c, WR_OUTPUT, 1'b1, 64'h20_0000_0000, 2048, 2048, 32);
    set_client(c, WR_LEVELS, 1'b0, 64'h21_0000_0f00, roundup16(2 * 300), 2 * 300, 20);
    set_client(c, WR_RECON, 1'b0, 64'h22_0000_0f00, roundup16(4 * 100), 4 * 100, 8);
    c.client[WR_OUTPUT].period = 4;
    c.client[WR_LEVELS].beat_pct = 10;
    c.client[WR_RECON].beat_pct = 5;
    c.measure_output = 1'b1;
    run(c);

    c = base_cfg("w_rate");
    set_client(c, WR_OUTPUT, 1'b1, 64'h20_0000_0000, 2048, 2048, 16);
    set_client(c, WR_LEVELS, 1'b0, 64'h21_0000_0000, 2048, 2048, 16);
    set_client(c, WR_RECON, 1'b0, 64'h22_0000_0000, 2048, 2048, 16);
    for (int k = 0; k < WR_CLIENTS; k++) begin
      c.client[k].beat_pct  = 100;
      c.client[k].burst_pct = 100;
    end
    c.aw_ready_pct = 100;
    c.w_ready_pct = 100;
    c.measure_w = 1'b1;
    run(c);

    // random shapes
    for (int i = 0; i < 30; i++) begin
      c = base_cfg($sformatf("random%0d", i));
      random_shapes(c);
      random_clients(c);
      if (i % 3 == 1) begin
        c.r_error_bursts = '{$urandom_range(0, 20)};
        c.b_error_bursts = '{$urandom_range(0, 10)};
      end
      if (i % 5 == 2) c.halt_cycle = $urandom_range(50, 1500);
      if (i % 7 == 3) c.reset_cycle = $urandom_range(50, 1500);
      if (i % 4 == 0) c.r_short_bursts = '{$urandom_range(0, 1)};
      c.r_stray = $urandom_range(0, 3);
      c.b_stray = $urandom_range(0, 3);
      run(c);
    end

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
