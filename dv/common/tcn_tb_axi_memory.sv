module tcn_tb_axi_memory
  import tcn_pkg::*;
  import tcn_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] cycle_i,

    input  logic [  AXI_ID_W-1:0] m_axi_arid_i,
    input  logic [AXI_ADDR_W-1:0] m_axi_araddr_i,
    input  logic [ AXI_LEN_W-1:0] m_axi_arlen_i,
    input  logic                  m_axi_arvalid_i,
    output logic                  m_axi_arready_o,
    output logic [  AXI_ID_W-1:0] m_axi_rid_o,
    output logic [AXI_DATA_W-1:0] m_axi_rdata_o,
    output logic [           1:0] m_axi_rresp_o,
    output logic                  m_axi_rlast_o,
    output logic                  m_axi_rvalid_o,
    input  logic                  m_axi_rready_i,

    input  logic [  AXI_ID_W-1:0] m_axi_awid_i,
    input  logic [AXI_ADDR_W-1:0] m_axi_awaddr_i,
    input  logic [ AXI_LEN_W-1:0] m_axi_awlen_i,
    input  logic                  m_axi_awvalid_i,
    output logic                  m_axi_awready_o,
    input  logic [AXI_DATA_W-1:0] m_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] m_axi_wstrb_i,
    input  logic                  m_axi_wlast_i,
    input  logic                  m_axi_wvalid_i,
    output logic                  m_axi_wready_o,
    output logic [  AXI_ID_W-1:0] m_axi_bid_o,
    output logic [           1:0] m_axi_bresp_o,
    output logic                  m_axi_bvalid_o,
    input  logic                  m_axi_bready_i,

    output logic r_stray_o,
    output logic b_stray_o
);

  localparam int unsigned LineShift = 4;

  typedef logic [AXI_ADDR_W-LineShift-1:0] line_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned address;
    line_t first_line;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
    logic [1:0] resp;
    longint unsigned index;
  } read_burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned address;
    line_t first_line;
    int unsigned beats;
    int unsigned taken;
    logic [1:0] resp;
  } write_burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strobe;
    logic last;
  } write_beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned address;
    logic [1:0] resp;
    longint unsigned due;
  } write_response_t;

  // traffic seen by the first error response since the capture was rearmed
  typedef struct {
    bit valid;
    bit on_b;
    logic [1:0] resp;
    longint unsigned address;
    longint unsigned cycle;
    int unsigned reads;
    int unsigned writes;
    int unsigned owed_beats;
  } error_event_t;

  // settings
  bit pair_errors;
  int unsigned read_latency = 1;
  int unsigned write_latency = 1;
  bit reorder;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  error_rule_t error_rules[$];
  stray_rule_t stray_rules[$];
  range_t unchecked[$];

  // a stray on time goes out on the next free ID when its own is busy, and holds off the
  // address channel of its side while it is presented, so no burst of that ID starts in the
  // cycle the stray is taken
  bit strays_on_time;

  // set by a testbench command: awready and wready stay low in every cycle while it is set,
  // whatever the ready percentages draw
  bit hold_writes;

  // storage
  logic [AXI_DATA_W-1:0] line_data[line_t];
  logic [AXI_STRB_W-1:0] line_written[line_t];

  // traffic in flight
  read_burst_t reads[$];
  int read_presented;
  int response_presented;
  write_burst_t writes[$];
  write_beat_t beats[$];
  write_response_t responses[$];
  logic [AXI_IDS-1:0] write_busy;
  int stray_presented_r;
  int stray_presented_b;
  bit stray_on_r;
  bit stray_on_b;

  // counts
  longint unsigned read_bursts_seen;
  longint unsigned write_bursts_seen;
  longint unsigned rd_bytes;
  longint unsigned wr_bytes;
  longint unsigned rd_bursts;
  longint unsigned wr_bursts;
  int unsigned strays_since_reset;
  int unsigned strays_total;
  int unsigned protocol_notes;
  longint unsigned read_interleaves;
  logic [AXI_ID_W-1:0] previous_rid;
  bit previous_rlast;

  // error and drain bookkeeping
  int unsigned error_responses;
  bit pair_sending;
  bit pair_sent;
  error_event_t first_error;
  longint unsigned last_traffic_cycle;

  // handshake log, off until a file is opened
  int log_fd = 0;

  function automatic void configure(case_config settings);
    read_latency = settings.read_latency;
    write_latency = settings.write_latency;
    reorder = settings.reorder;
    ar_ready_pct = settings.ar_ready_pct;
    aw_ready_pct = settings.aw_ready_pct;
    w_ready_pct = settings.w_ready_pct;
    error_rules = settings.errors;
    stray_rules = settings.strays;
    unchecked = settings.unchecked;
    pair_errors = settings.pair_errors;
  endfunction

  // with paired errors the first error read burst and the first error write response wait for
  // each other and go out in the same cycle.
  function automatic bit error_response_due();
    foreach (responses[i]) if (responses[i].due <= cycle_i && responses[i].resp[1]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit held_for_pair(read_burst_t burst);
    return pair_errors && !pair_sent && burst.resp[1] && burst.sent == 0 && !error_response_due();
  endfunction

  function automatic void add_stray(bit on_b, logic [AXI_ID_W-1:0] id);
    stray_rules.push_back('{on_b: on_b, id: id, cycle: 0, sent: 1'b0});
  endfunction

  // presented at the edge that ends cycle CYCLE, so taken one cycle later when ready is high
  function automatic void add_stray_at(bit on_b, logic [AXI_ID_W-1:0] id, longint unsigned cycle);
    stray_rules.push_back('{on_b: on_b, id: id, cycle: cycle, sent: 1'b0});
  endfunction

  function automatic void rearm_error_capture();
    first_error.valid = 1'b0;
  endfunction

  function automatic int unsigned owed_write_beats();
    int unsigned owed = 0;
    foreach (writes[i]) owed += writes[i].beats - writes[i].taken;
    return owed;
  endfunction

  function automatic int unsigned outstanding();
    return reads.size() + writes.size() + responses.size() + beats.size();
  endfunction

  function automatic bit is_unchecked(longint unsigned address);
    foreach (unchecked[i]) begin
      if (address >= unchecked[i].base && address - unchecked[i].base < unchecked[i].bytes)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void note_error(bit on_b, logic [1:0] resp, longint unsigned address);
    error_responses++;
    if (first_error.valid) return;
    first_error = '{
        valid: 1'b1,
        on_b: on_b,
        resp: resp,
        address: address,
        cycle: cycle_i,
        reads: reads.size(),
        writes: writes.size() + responses.size(),
        owed_beats: owed_write_beats()
    };
  endfunction

  // a response sent at this edge is seen one cycle later
  function automatic longint unsigned due_after(int unsigned latency);
    if (latency == 0) return cycle_i;
    return cycle_i + 64'(latency) - 1;
  endfunction

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // an address rule answers the first burst of its channel that covers the address.
  function automatic logic [1:0] injected_resp(bit on_b, longint unsigned burst,
                                               longint unsigned address, int unsigned length);
    foreach (error_rules[i]) begin
      if (error_rules[i].on_b != on_b || error_rules[i].when_full) continue;
      if (!error_rules[i].by_address && longint'(error_rules[i].burst) == burst)
        return error_rules[i].resp;
      if (error_rules[i].by_address && !error_rules[i].used &&
          error_rules[i].address >= address &&
          error_rules[i].address - address < longint'(length) * BEAT_BYTES) begin
        error_rules[i].used = 1'b1;
        return error_rules[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_line();
    logic [AXI_DATA_W-1:0] value;
    for (int i = 0; i < AXI_DATA_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_line(line_t line);
    if (line_data.exists(line)) return line_data[line];
    return '0;
  endfunction

  function automatic void write_line(line_t line, logic [AXI_DATA_W-1:0] data,
                                     logic [AXI_STRB_W-1:0] strobe);
    logic [AXI_DATA_W-1:0] merged;
    if (strobe == '0) return;
    merged = read_line(line);
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if (strobe[i]) merged[8*i+:8] = data[8*i+:8];
    end
    line_data[line] = merged;
    if (line_written.exists(line)) line_written[line] |= strobe;
    else line_written[line] = strobe;
  endfunction

  function automatic logic [7:0] peek(longint unsigned address);
    logic [AXI_DATA_W-1:0] data;
    data = read_line(line_t'(address >> LineShift));
    return data[8*address[3:0]+:8];
  endfunction

  function automatic void poke(longint unsigned address, logic [7:0] value);
    line_t line;
    logic [AXI_DATA_W-1:0] data;
    line = line_t'(address >> LineShift);
    data = read_line(line);
    data[8*address[3:0]+:8] = value;
    line_data[line] = data;
  endfunction

  function automatic int unsigned strays_pending();
    int unsigned count = 0;
    foreach (stray_rules[i]) if (!stray_rules[i].sent) count++;
    return count;
  endfunction

  function automatic string traffic_state();
    return $sformatf(
        "%0d reads outstanding, %0d writes waiting for data, %0d early W beats, %0d B pending",
        reads.size(),
        writes.size(),
        beats.size(),
        responses.size()
    );
  endfunction

  function automatic bit read_id_busy(logic [AXI_ID_W-1:0] id);
    foreach (reads[i]) if (reads[i].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit stray_id_busy(bit on_b, logic [AXI_ID_W-1:0] id);
    return on_b ? write_busy[id] : read_id_busy(id);
  endfunction

  // first free ID from the given one upwards, or the given one when all are busy
  function automatic logic [AXI_ID_W-1:0] free_stray_id(bit on_b, logic [AXI_ID_W-1:0] id);
    for (int step = 0; step < AXI_IDS; step++) begin
      if (!stray_id_busy(on_b, id + AXI_ID_W'(step))) return id + AXI_ID_W'(step);
    end
    return id;
  endfunction

  // next stray rule of a channel that may go out now
  function automatic int stray_ready(bit on_b);
    foreach (stray_rules[i]) begin
      if (stray_rules[i].sent || stray_rules[i].on_b != on_b) continue;
      if (stray_rules[i].cycle > cycle_i) continue;
      if (strays_on_time) stray_rules[i].id = free_stray_id(on_b, stray_rules[i].id);
      if (stray_id_busy(on_b, stray_rules[i].id)) continue;
      return i;
    end
    return -1;
  endfunction

  // image files hold lines of an address and a run of bytes, lowest first
  typedef logic [7:0] image_bytes_t[$];

  // next well-formed line of an image file, or 0 at its end. the bytes of a line stop before
  // its first bad hex digit, which the caller reports once it has used them.
  function automatic bit next_image_line(int fd, string path, string kind,
                                         output longint unsigned address, output image_bytes_t data,
                                         output bit bad_hex, inout int problems);
    string line;
    string bytes;
    int high;
    int low;
    forever begin
      if ($fgets(line, fd) == 0) return 1'b0;
      line = chomp(line);
      if (is_blank(line)) continue;
      if ($sscanf(line, "%h %s", address, bytes) == 2 && bytes.len() % 2 == 0) break;
      $display("tb: bad %s line in %s: '%s'", kind, path, line);
      problems++;
    end
    data = {};
    bad_hex = 1'b0;
    for (int i = 0; i < bytes.len() / 2; i++) begin
      high = hex_value(bytes[2*i]);
      low  = hex_value(bytes[2*i+1]);
      if (high < 0 || low < 0) begin
        bad_hex = 1'b1;
        break;
      end
      data.push_back(8'(high * 16 + low));
    end
    return 1'b1;
  endfunction

  task automatic load_image(string path, output int problems);
    int fd;
    longint unsigned address;
    image_bytes_t data;
    bit bad_hex;
    problems = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while (next_image_line(
        fd, path, "memory", address, data, bad_hex, problems
    )) begin
      foreach (data[i]) poke(address + longint'(i), data[i]);
      if (bad_hex) begin
        $display("tb: bad hex in %s at %h", path, address);
        problems++;
      end
    end
    $fclose(fd);
  endtask

  task automatic check_image(string path, output longint unsigned mismatches, output int problems);
    int fd;
    longint unsigned address;
    longint unsigned byte_address;
    image_bytes_t data;
    bit bad_hex;
    line_t line_index;
    logic [7:0] expected;
    logic [AXI_STRB_W-1:0] listed[line_t];
    logic [AXI_STRB_W-1:0] stray_bytes;

    mismatches = 0;
    problems = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb: cannot open %s", path);
      problems++;
      return;
    end

    // listed bytes
    while (next_image_line(
        fd, path, "expect", address, data, bad_hex, problems
    )) begin
      foreach (data[i]) begin
        expected = data[i];
        byte_address = address + longint'(i);
        line_index = line_t'(byte_address >> LineShift);
        if (listed.exists(line_index)) listed[line_index][byte_address[3:0]] = 1'b1;
        else listed[line_index] = AXI_STRB_W'(1) << byte_address[3:0];
        if (!line_written.exists(line_index) || !line_written[line_index][byte_address[3:0]]) begin
          if (mismatches < MaxReportedMismatches) begin
            $display("tb: mismatch at %010h: expected %02h, never written", byte_address, expected);
          end
          mismatches++;
        end else if (peek(byte_address) != expected) begin
          if (mismatches < MaxReportedMismatches) begin
            $display("tb: mismatch at %010h: expected %02h, seen %02h", byte_address, expected,
                     peek(byte_address));
          end
          mismatches++;
        end
      end
      if (bad_hex) begin
        $display("tb: bad hex in %s at %h", path, address);
        problems++;
      end
    end
    $fclose(fd);

    // bytes written outside the listed ranges
    foreach (line_written[written_line]) begin
      stray_bytes = line_written[written_line];
      if (listed.exists(written_line)) stray_bytes &= ~listed[written_line];
      for (int i = 0; i < AXI_STRB_W; i++) begin
        if (!stray_bytes[i]) continue;
        byte_address = (longint'(written_line) << LineShift) + longint'(i);
        if (is_unchecked(byte_address)) continue;
        if (mismatches < MaxReportedMismatches) begin
          $display("tb: mismatch at %010h: not expected, written %02h", byte_address, peek(
                   byte_address));
        end
        mismatches++;
      end
    end
  endtask

  function automatic void open_log(string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) $display("tb: cannot write %s", path);
  endfunction

  function automatic void close_log();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endfunction

  // sixteen bytes a line, lowest address first
  task automatic dump_bytes(string path, longint unsigned base, longint unsigned bytes);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("tb: cannot write %s", path);
      return;
    end
    for (longint unsigned offset = 0; offset < bytes; offset++) begin
      $fwrite(fd, "%02h", peek(base + offset));
      if (offset % 16 == 15 || offset + 1 == bytes) $fwrite(fd, "\n");
    end
    $fclose(fd);
  endtask

  task automatic dump_image(string path, dump_rule_t rule);
    int fd;
    longint unsigned row_address;
    longint unsigned pixel_address;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("tb: cannot write %s", path);
      return;
    end
    for (int unsigned y = 0; y < rule.height; y++) begin
      row_address = rule.address + longint'(y) * rule.stride;
      for (int unsigned x = 0; x < rule.width; x++) begin
        pixel_address = row_address + 4 * longint'(x);
        $fwrite(fd, "%02h%02h%02h%02h\n", peek(pixel_address + 3), peek(pixel_address + 2), peek(
                pixel_address + 1), peek(pixel_address));
      end
    end
    $fclose(fd);
  endtask

  // read side
  task automatic present_read();
    int stray;
    int choice;
    int candidates[$];
    read_burst_t burst;

    stray = stray_ready(1'b0);
    if (stray >= 0) begin
      m_axi_rid_o <= stray_rules[stray].id;
      m_axi_rdata_o <= random_line();
      m_axi_rresp_o <= AXI_RESP_OKAY;
      m_axi_rlast_o <= 1'b1;
      m_axi_rvalid_o <= 1'b1;
      r_stray_o <= 1'b1;
      stray_presented_r = stray;
      stray_on_r = 1'b1;
      return;
    end
    stray_on_r = 1'b0;

    if (reorder) begin
      foreach (reads[i]) begin
        if (reads[i].due <= cycle_i && !held_for_pair(reads[i])) candidates.push_back(i);
      end
    end else if (reads.size() > 0 && reads[0].due <= cycle_i && !held_for_pair(reads[0])) begin
      candidates.push_back(0);
    end

    if (candidates.size() == 0) begin
      m_axi_rvalid_o <= 1'b0;
      m_axi_rlast_o <= 1'b0;
      m_axi_rid_o <= AXI_ID_W'($urandom);
      m_axi_rdata_o <= random_line();
      r_stray_o <= 1'b0;
      return;
    end

    choice = candidates[$urandom_range(candidates.size()-1)];

    // a full-occupancy rule answers the first burst from its index on that starts while every
    // read ID is outstanding
    if (reads[choice].sent == 0 && reads.size() >= AXI_IDS) begin
      foreach (error_rules[i]) begin
        if (error_rules[i].when_full && !error_rules[i].used &&
            reads[choice].index >= longint'(error_rules[i].burst)) begin
          error_rules[i].used = 1'b1;
          reads[choice].resp = error_rules[i].resp;
          break;
        end
      end
    end

    burst = reads[choice];
    read_presented = choice;
    if (pair_errors && !pair_sent && burst.resp[1] && burst.sent == 0) pair_sending = 1'b1;
    m_axi_rid_o <= burst.id;
    m_axi_rdata_o <= read_line(burst.first_line + line_t'(burst.sent));
    m_axi_rresp_o <= burst.resp;
    m_axi_rlast_o <= burst.sent + 1 == burst.beats;
    m_axi_rvalid_o <= 1'b1;
    r_stray_o <= 1'b0;
  endtask

  // write side
  task automatic present_response();
    int stray;
    int choice;
    stray = stray_ready(1'b1);
    if (stray >= 0) begin
      m_axi_bid_o <= stray_rules[stray].id;
      m_axi_bresp_o <= AXI_RESP_OKAY;
      m_axi_bvalid_o <= 1'b1;
      b_stray_o <= 1'b1;
      stray_presented_b = stray;
      stray_on_b = 1'b1;
      return;
    end
    stray_on_b = 1'b0;
    // b responses go out in order, except that a held error lets later ones pass
    choice = -1;
    foreach (responses[i]) begin
      if (responses[i].due > cycle_i) continue;
      if (pair_errors && !pair_sent && (pair_sending != responses[i].resp[1])) continue;
      choice = i;
      break;
    end
    if (choice >= 0) begin
      if (pair_sending) pair_sent = 1'b1;
      pair_sending = 1'b0;
      response_presented = choice;
      m_axi_bid_o <= responses[choice].id;
      m_axi_bresp_o <= responses[choice].resp;
      m_axi_bvalid_o <= 1'b1;
    end else begin
      m_axi_bid_o <= AXI_ID_W'($urandom);
      m_axi_bvalid_o <= 1'b0;
    end
    b_stray_o <= 1'b0;
  endtask

  task automatic match_beats();
    write_beat_t beat;
    while (writes.size() > 0 && beats.size() > 0) begin
      beat = beats.pop_front();
      write_line(writes[0].first_line + line_t'(writes[0].taken), beat.data, beat.strobe);
      if (beat.last != (writes[0].taken + 1 == writes[0].beats)) begin
        $display("tb: memory saw wlast %0b on beat %0d of a %0d-beat burst (id %0d)", beat.last,
                 writes[0].taken, writes[0].beats, writes[0].id);
        protocol_notes++;
      end
      writes[0].taken++;
      if (writes[0].taken == writes[0].beats) begin
        responses.push_back('{id: writes[0].id, address: writes[0].address, resp: writes[0].resp,
                            due: due_after(write_latency)});
        void'(writes.pop_front());
      end
    end
  endtask

  // model state is updated in place with blocking assignments, and only the ports are driven with
  // nonblocking ones.
  // verilator lint_off BLKSEQ

  // everything outstanding is dropped in reset, as an interconnect reset together with the block
  // would do. Memory contents and the traffic counts are kept.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      previous_rlast = 1'b1;
      writes.delete();
      beats.delete();
      responses.delete();
      write_busy = '0;
      stray_on_r = 1'b0;
      stray_on_b = 1'b0;
      strays_since_reset = 0;
      error_responses = 0;
      first_error.valid = 1'b0;
      m_axi_arready_o <= 1'b0;
      m_axi_rvalid_o <= 1'b0;
      m_axi_rlast_o <= 1'b0;
      m_axi_rid_o <= '0;
      m_axi_rdata_o <= '0;
      m_axi_rresp_o <= AXI_RESP_OKAY;
      m_axi_awready_o <= 1'b0;
      m_axi_wready_o <= 1'b0;
      m_axi_bvalid_o <= 1'b0;
      m_axi_bid_o <= '0;
      m_axi_bresp_o <= AXI_RESP_OKAY;
      r_stray_o <= 1'b0;
      b_stray_o <= 1'b0;
    end else begin
      // read data taken
      if (m_axi_rvalid_o && m_axi_rready_i) begin
        if (r_stray_o) begin
          stray_rules[stray_presented_r].sent = 1'b1;
          strays_since_reset++;
          strays_total++;
        end else begin
          if (!previous_rlast && m_axi_rid_o != previous_rid) read_interleaves++;
          previous_rid = m_axi_rid_o;
          previous_rlast = m_axi_rlast_o;
          last_traffic_cycle = cycle_i;
          // a failing read burst counts once, on its first beat
          if (m_axi_rresp_o[1] && reads[read_presented].sent == 0) begin
            note_error(1'b0, m_axi_rresp_o, reads[read_presented].address);
          end
          reads[read_presented].sent++;
          rd_bytes += longint'(BEAT_BYTES);
          if (reads[read_presented].sent == reads[read_presented].beats) begin
            if (log_fd != 0) begin
              $fwrite(log_fd, "RL %0d %0d %0d\n", cycle_i, m_axi_rid_o, m_axi_rresp_o);
            end
            reads.delete(read_presented);
          end
        end
      end

      // read address
      if (m_axi_arvalid_i && m_axi_arready_o) begin
        reads.push_back('{id: m_axi_arid_i, address: longint'(m_axi_araddr_i),
                        first_line: line_t'(m_axi_araddr_i >> LineShift),
                        beats: int'(m_axi_arlen_i) + 1, sent: 0, due: due_after(read_latency),
                        resp:
                        injected_resp
                        (
                            1'b0,
                            read_bursts_seen,
                            longint'(
                            m_axi_araddr_i
                            ),
                            int'(
                            m_axi_arlen_i) + 1
                        ),
                        index: read_bursts_seen
                        });
        if (log_fd != 0) begin
          $fwrite(log_fd, "AR %0d %010h %0d %0d\n", cycle_i, m_axi_araddr_i, m_axi_arlen_i,
                  m_axi_arid_i);
        end
        read_bursts_seen++;
        rd_bursts++;
      end

      if (!(m_axi_rvalid_o && !m_axi_rready_i)) present_read();

      // write response taken
      if (m_axi_bvalid_o && m_axi_bready_i) begin
        if (b_stray_o) begin
          stray_rules[stray_presented_b].sent = 1'b1;
          strays_since_reset++;
          strays_total++;
        end else begin
          last_traffic_cycle = cycle_i;
          if (m_axi_bresp_o[1]) begin
            note_error(1'b1, m_axi_bresp_o, responses[response_presented].address);
          end
          if (log_fd != 0) begin
            $fwrite(log_fd, "B %0d %0d %0d\n", cycle_i, m_axi_bid_o, m_axi_bresp_o);
          end
          write_busy[m_axi_bid_o] = 1'b0;
          responses.delete(response_presented);
        end
      end

      // write address and data
      if (m_axi_awvalid_i && m_axi_awready_o) begin
        writes.push_back('{id: m_axi_awid_i, address: longint'(m_axi_awaddr_i),
                         first_line: line_t'(m_axi_awaddr_i >> LineShift),
                         beats: int'(m_axi_awlen_i) + 1, taken: 0,
                         resp:
                         injected_resp
                         (
                             1'b1,
                             write_bursts_seen,
                             longint'(
                             m_axi_awaddr_i
                             ),
                             int'(
                             m_axi_awlen_i) + 1
                         )
                         });
        if (log_fd != 0) begin
          $fwrite(log_fd, "AW %0d %010h %0d %0d\n", cycle_i, m_axi_awaddr_i, m_axi_awlen_i,
                  m_axi_awid_i);
        end
        write_busy[m_axi_awid_i] = 1'b1;
        write_bursts_seen++;
        wr_bursts++;
      end
      if (m_axi_wvalid_i && m_axi_wready_o) begin
        beats.push_back('{data: m_axi_wdata_i, strobe: m_axi_wstrb_i, last: m_axi_wlast_i});
        wr_bytes += longint'(BEAT_BYTES);
        last_traffic_cycle = cycle_i;
      end
      match_beats();

      if (!(m_axi_bvalid_o && !m_axi_bready_i)) present_response();

      // write data is accepted ahead of its address on purpose, so that a W beat sent before its
      // AW reaches the checker instead of being held off by the memory.
      m_axi_arready_o <= chance(ar_ready_pct) && !(strays_on_time && stray_on_r);
      m_axi_awready_o <= chance(aw_ready_pct) && !(strays_on_time && stray_on_b) && !hold_writes;
      m_axi_wready_o  <= chance(w_ready_pct) && !hold_writes;
    end
  end
  // verilator lint_on BLKSEQ

endmodule
