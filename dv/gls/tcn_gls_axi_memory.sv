`timescale 1ps / 1ps

module tcn_gls_axi_memory (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  3:0] m_axi_arid_i,
    input  logic [ 39:0] m_axi_araddr_i,
    input  logic [  7:0] m_axi_arlen_i,
    input  logic [  2:0] m_axi_arsize_i,
    input  logic [  1:0] m_axi_arburst_i,
    input  logic         m_axi_arvalid_i,
    output logic         m_axi_arready_o,
    output logic [  3:0] m_axi_rid_o,
    output logic [127:0] m_axi_rdata_o,
    output logic [  1:0] m_axi_rresp_o,
    output logic         m_axi_rlast_o,
    output logic         m_axi_rvalid_o,
    input  logic         m_axi_rready_i,

    input  logic [  3:0] m_axi_awid_i,
    input  logic [ 39:0] m_axi_awaddr_i,
    input  logic [  7:0] m_axi_awlen_i,
    input  logic [  2:0] m_axi_awsize_i,
    input  logic [  1:0] m_axi_awburst_i,
    input  logic         m_axi_awvalid_i,
    output logic         m_axi_awready_o,
    input  logic [127:0] m_axi_wdata_i,
    input  logic [ 15:0] m_axi_wstrb_i,
    input  logic         m_axi_wlast_i,
    input  logic         m_axi_wvalid_i,
    output logic         m_axi_wready_o,
    output logic [  3:0] m_axi_bid_o,
    output logic [  1:0] m_axi_bresp_o,
    output logic         m_axi_bvalid_o,
    input  logic         m_axi_bready_i
);

  localparam int Pages = 256;
  localparam int LinesPerPage = 256;
  localparam int Lines = Pages * LinesPerPage;
  localparam int Slots = 64;
  localparam int BeatSlots = 1024;
  localparam int MaxReported = 20;

  // settings
  int read_latency = 1;
  int write_latency = 1;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  integer random_state = 1;

  // storage, 4 KB pages allocated on first touch
  logic [127:0] line_data[Lines];
  logic [15:0] line_written[Lines];
  logic [15:0] line_listed[Lines];
  logic [27:0] page_tag[Pages];
  bit page_used[Pages];
  int pages_used = 0;

  // unchecked ranges
  longint unsigned unchecked_base[16];
  longint unsigned unchecked_bytes[16];
  int unchecked_count = 0;

  // read bursts, oldest first
  logic [3:0] read_id[Slots];
  longint unsigned read_line[Slots];
  int read_beats[Slots];
  int read_sent[Slots];
  longint unsigned read_due[Slots];
  int read_head = 0;
  int read_count = 0;

  // write bursts waiting for data, then their responses
  logic [3:0] write_id[Slots];
  longint unsigned write_line[Slots];
  int write_beats[Slots];
  int write_taken[Slots];
  int write_head = 0;
  int write_count = 0;
  logic [3:0] response_id[Slots];
  longint unsigned response_due[Slots];
  int response_head = 0;
  int response_count = 0;

  // W beats ahead of their AW
  logic [127:0] beat_data[BeatSlots];
  logic [15:0] beat_strobe[BeatSlots];
  logic beat_last[BeatSlots];
  int beat_head = 0;
  int beat_count = 0;

  // counts
  longint unsigned cycle = 0;
  longint unsigned rd_bytes = 0;
  longint unsigned wr_bytes = 0;
  longint unsigned rd_bursts = 0;
  longint unsigned wr_bursts = 0;
  int protocol_errors = 0;
  int overflows = 0;

  // inputs as seen just before the clock edge
  logic [3:0] arid_held;
  logic [39:0] araddr_held;
  logic [7:0] arlen_held;
  logic [2:0] arsize_held;
  logic [1:0] arburst_held;
  logic arvalid_held;
  logic rready_held;
  logic [3:0] awid_held;
  logic [39:0] awaddr_held;
  logic [7:0] awlen_held;
  logic [2:0] awsize_held;
  logic [1:0] awburst_held;
  logic awvalid_held;
  logic [127:0] wdata_held;
  logic [15:0] wstrb_held;
  logic wlast_held;
  logic wvalid_held;
  logic bready_held;

  function automatic int chance(int percent);
    int draw;
    draw = $unsigned($random(random_state)) % 100;
    return draw < percent ? 1 : 0;
  endfunction

  function automatic logic [127:0] random_line();
    logic [127:0] value;
    for (int i = 0; i < 4; i++) value[32*i+:32] = $random(random_state);
    return value;
  endfunction

  function automatic int find_page(longint unsigned line);
    logic [27:0] tag;
    tag = 28'(line >> 8);
    for (int i = 0; i < pages_used; i++) if (page_tag[i] == tag) return i;
    return -1;
  endfunction

  function automatic int touch_page(longint unsigned line);
    int page;
    page = find_page(line);
    if (page >= 0) return page;
    if (pages_used == Pages) begin
      overflows++;
      return -1;
    end
    page = pages_used;
    pages_used++;
    page_tag[page] = 28'(line >> 8);
    for (int i = 0; i < LinesPerPage; i++) begin
      line_data[page*LinesPerPage+i] = '0;
      line_written[page*LinesPerPage+i] = '0;
      line_listed[page*LinesPerPage+i] = '0;
    end
    return page;
  endfunction

  function automatic int line_slot(longint unsigned line, bit allocate);
    int page;
    page = allocate ? touch_page(line) : find_page(line);
    if (page < 0) return -1;
    return page * LinesPerPage + int'(line % LinesPerPage);
  endfunction

  function automatic logic [127:0] load_line(longint unsigned line);
    int slot;
    slot = line_slot(line, 1'b0);
    if (slot < 0) return '0;
    return line_data[slot];
  endfunction

  function automatic void store_line(longint unsigned line, logic [127:0] data,
                                     logic [15:0] strobe);
    int slot;
    if (strobe == '0) return;
    slot = line_slot(line, 1'b1);
    if (slot < 0) return;
    for (int i = 0; i < 16; i++) begin
      if (strobe[i] !== 1'b0) line_data[slot][8*i+:8] = data[8*i+:8];
    end
    line_written[slot] = line_written[slot] | strobe;
  endfunction

  function automatic logic [7:0] peek(longint unsigned address);
    logic [127:0] data;
    data = load_line(address >> 4);
    return data[8*(address%16)+:8];
  endfunction

  function automatic void poke(longint unsigned address, logic [7:0] value);
    int slot;
    slot = line_slot(address >> 4, 1'b1);
    if (slot >= 0) line_data[slot][8*(address%16)+:8] = value;
  endfunction

  function automatic bit is_unchecked(longint unsigned address);
    for (int i = 0; i < unchecked_count; i++) begin
      if (address >= unchecked_base[i] && address - unchecked_base[i] < unchecked_bytes[i])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void add_unchecked(longint unsigned base, longint unsigned bytes);
    if (unchecked_count == 16) begin
      overflows++;
      return;
    end
    unchecked_base[unchecked_count]  = base;
    unchecked_bytes[unchecked_count] = bytes;
    unchecked_count++;
  endfunction

  function automatic int outstanding();
    return read_count + write_count + response_count + beat_count;
  endfunction

  function automatic int hex_digit(logic [7:0] character);
    if (character >= "0" && character <= "9") return int'(character - "0");
    if (character >= "a" && character <= "f") return int'(character - "a") + 10;
    if (character >= "A" && character <= "F") return int'(character - "A") + 10;
    return -1;
  endfunction

  // image files hold lines of an address and a run of bytes, lowest address first
  task automatic load_image(input string path, output int problems);
    int fd;
    int high;
    int low;
    string text;
    string bytes;
    longint unsigned address;
    problems = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fgets(
        text, fd
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%h %s", address, bytes) != 2 || bytes.len() % 2 != 0) begin
        problems++;
        continue;
      end
      for (int i = 0; i < bytes.len() / 2; i++) begin
        high = hex_digit(bytes[2*i]);
        low  = hex_digit(bytes[2*i+1]);
        if (high < 0 || low < 0) begin
          problems++;
          break;
        end
        poke(address + longint'(i), 8'(high * 16 + low));
      end
    end
    $fclose(fd);
  endtask

  // every listed byte must be written with its value, and no other byte written
  task automatic check_image(input string path, output longint unsigned mismatches,
                             output int problems);
    int fd;
    int high;
    int low;
    int slot;
    string text;
    string bytes;
    longint unsigned address;
    longint unsigned byte_address;
    logic [7:0] expected;
    logic [7:0] seen;
    logic [15:0] extra;

    mismatches = 0;
    problems = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb: cannot open %s", path);
      problems = 1;
      return;
    end

    // listed bytes
    while ($fgets(
        text, fd
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%h %s", address, bytes) != 2 || bytes.len() % 2 != 0) begin
        problems++;
        continue;
      end
      for (int i = 0; i < bytes.len() / 2; i++) begin
        high = hex_digit(bytes[2*i]);
        low  = hex_digit(bytes[2*i+1]);
        if (high < 0 || low < 0) begin
          problems++;
          break;
        end
        expected = 8'(high * 16 + low);
        byte_address = address + longint'(i);
        slot = line_slot(byte_address >> 4, 1'b0);
        if (slot >= 0) line_listed[slot][byte_address%16] = 1'b1;
        if (slot < 0 || line_written[slot][byte_address%16] !== 1'b1) begin
          if (mismatches < MaxReported)
            $display("tb: mismatch at %010h: expected %02h, never written", byte_address, expected);
          mismatches++;
        end else begin
          seen = peek(byte_address);
          if (seen !== expected) begin
            if (mismatches < MaxReported)
              $display(
                  "tb: mismatch at %010h: expected %02h, seen %02h", byte_address, expected, seen
              );
            mismatches++;
          end
        end
      end
    end
    $fclose(fd);

    // bytes written outside the listed ranges
    for (int page = 0; page < pages_used; page++) begin
      for (int line = 0; line < LinesPerPage; line++) begin
        slot  = page * LinesPerPage + line;
        extra = line_written[slot] & ~line_listed[slot];
        if (extra == '0) continue;
        for (int i = 0; i < 16; i++) begin
          if (extra[i] !== 1'b1) continue;
          byte_address = ((longint'(page_tag[page]) << 8) + longint'(line)) * 16 + longint'(i);
          if (is_unchecked(byte_address)) continue;
          if (mismatches < MaxReported)
            $display(
                "tb: mismatch at %010h: not expected, written %02h",
                byte_address,
                peek(
                    byte_address
                )
            );
          mismatches++;
        end
      end
    end
  endtask

  task automatic dump_image(input string path, input longint unsigned base, input int width,
                            input int height, input longint unsigned stride);
    int fd;
    longint unsigned pixel;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("tb: cannot write %s", path);
      return;
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        pixel = base + longint'(y) * stride + 4 * longint'(x);
        $fwrite(fd, "%02h%02h%02h%02h\n", peek(pixel + 3), peek(pixel + 2), peek(pixel + 1), peek(
                pixel));
      end
    end
    $fclose(fd);
  endtask

  function automatic void note_protocol(string message);
    if (protocol_errors < MaxReported)
      $display("tb: AXI rule broken at cycle %0d: %s", cycle, message);
    protocol_errors++;
  endfunction

  function automatic void check_burst(string channel, logic [39:0] address, logic [7:0] length,
                                      logic [2:0] size, logic [1:0] burst);
    if (^{address, length, size, burst} === 1'bx) begin
      note_protocol($sformatf("%s request with unknown fields", channel));
    end else begin
      if (size != 3'd4 || burst != 2'd1 || length > 8'd15 || address[3:0] != 4'd0)
        note_protocol($sformatf(
                      "%s burst at %010h: size %0d, type %0d, %0d beats",
                      channel,
                      address,
                      size,
                      burst,
                      int'(length) + 1
                      ));
      if ((address % 4096) + (longint'(length) + 1) * 16 > 4096)
        note_protocol($sformatf("%s burst at %010h crosses 4 KB", channel, address));
    end
  endfunction

  // W beats are matched to bursts in AW order
  function automatic void match_beats();
    int burst;
    int beat;
    while (write_count > 0 && beat_count > 0) begin
      burst = write_head;
      beat  = beat_head;
      store_line(write_line[burst] + longint'(write_taken[burst]), beat_data[beat],
                 beat_strobe[beat]);
      if (beat_last[beat] !== (write_taken[burst] + 1 == write_beats[burst])) begin
        note_protocol($sformatf(
                      "wlast %b on beat %0d of a %0d-beat burst",
                      beat_last[beat],
                      write_taken[burst],
                      write_beats[burst]
                      ));
      end
      beat_head = (beat_head + 1) % BeatSlots;
      beat_count--;
      write_taken[burst]++;
      if (write_taken[burst] == write_beats[burst]) begin
        if (response_count == Slots) overflows++;
        else begin
          response_id[(response_head+response_count)%Slots]  = write_id[burst];
          response_due[(response_head+response_count)%Slots] = cycle + longint'(write_latency);
          response_count++;
        end
        write_head = (write_head + 1) % Slots;
        write_count--;
      end
    end
  endfunction

  always @(negedge clk_i) begin
    arid_held    <= m_axi_arid_i;
    araddr_held  <= m_axi_araddr_i;
    arlen_held   <= m_axi_arlen_i;
    arsize_held  <= m_axi_arsize_i;
    arburst_held <= m_axi_arburst_i;
    arvalid_held <= m_axi_arvalid_i;
    rready_held  <= m_axi_rready_i;
    awid_held    <= m_axi_awid_i;
    awaddr_held  <= m_axi_awaddr_i;
    awlen_held   <= m_axi_awlen_i;
    awsize_held  <= m_axi_awsize_i;
    awburst_held <= m_axi_awburst_i;
    awvalid_held <= m_axi_awvalid_i;
    wdata_held   <= m_axi_wdata_i;
    wstrb_held   <= m_axi_wstrb_i;
    wlast_held   <= m_axi_wlast_i;
    wvalid_held  <= m_axi_wvalid_i;
    bready_held  <= m_axi_bready_i;
  end

  // Model state is updated in place with blocking assignments, and only the ports are driven with
  // nonblocking ones. Everything outstanding is dropped in reset, as an interconnect reset
  // together with the block would do.
  always @(posedge clk_i or negedge rst_ni) begin
    int slot;
    if (!rst_ni) begin
      read_count = 0;
      write_count = 0;
      response_count = 0;
      beat_count = 0;
      m_axi_arready_o <= 1'b0;
      m_axi_rvalid_o <= 1'b0;
      m_axi_rlast_o <= 1'b0;
      m_axi_rid_o <= '0;
      m_axi_rdata_o <= '0;
      m_axi_rresp_o <= 2'b00;
      m_axi_awready_o <= 1'b0;
      m_axi_wready_o <= 1'b0;
      m_axi_bvalid_o <= 1'b0;
      m_axi_bid_o <= '0;
      m_axi_bresp_o <= 2'b00;
    end else begin
      cycle++;

      // read data taken
      if (m_axi_rvalid_o && rready_held === 1'b1) begin
        read_sent[read_head]++;
        rd_bytes += 16;
        if (read_sent[read_head] == read_beats[read_head]) begin
          read_head = (read_head + 1) % Slots;
          read_count--;
        end
      end

      // read address
      if (arvalid_held === 1'b1 && m_axi_arready_o) begin
        check_burst("AR", araddr_held, arlen_held, arsize_held, arburst_held);
        if (read_count == Slots) overflows++;
        else begin
          slot = (read_head + read_count) % Slots;
          read_id[slot] = arid_held;
          read_line[slot] = longint'(araddr_held) >> 4;
          read_beats[slot] = int'(arlen_held) + 1;
          read_sent[slot] = 0;
          read_due[slot] = cycle + longint'(read_latency);
          read_count++;
          rd_bursts++;
        end
      end

      if (!(m_axi_rvalid_o && rready_held !== 1'b1)) begin
        if (read_count > 0 && read_due[read_head] <= cycle) begin
          m_axi_rid_o <= read_id[read_head];
          m_axi_rdata_o <= load_line(read_line[read_head] + longint'(read_sent[read_head]));
          m_axi_rresp_o <= 2'b00;
          m_axi_rlast_o <= read_sent[read_head] + 1 == read_beats[read_head];
          m_axi_rvalid_o <= 1'b1;
        end else begin
          m_axi_rid_o <= 4'($random(random_state));
          m_axi_rdata_o <= random_line();
          m_axi_rlast_o <= 1'b0;
          m_axi_rvalid_o <= 1'b0;
        end
      end

      // write response taken
      if (m_axi_bvalid_o && bready_held === 1'b1) begin
        response_head = (response_head + 1) % Slots;
        response_count--;
      end

      // write address and data
      if (awvalid_held === 1'b1 && m_axi_awready_o) begin
        check_burst("AW", awaddr_held, awlen_held, awsize_held, awburst_held);
        if (write_count == Slots) overflows++;
        else begin
          slot = (write_head + write_count) % Slots;
          write_id[slot] = awid_held;
          write_line[slot] = longint'(awaddr_held) >> 4;
          write_beats[slot] = int'(awlen_held) + 1;
          write_taken[slot] = 0;
          write_count++;
          wr_bursts++;
        end
      end
      if (wvalid_held === 1'b1 && m_axi_wready_o) begin
        if (^{wstrb_held, wlast_held} === 1'bx) note_protocol("W beat with unknown strobes");
        if (beat_count == BeatSlots) overflows++;
        else begin
          slot = (beat_head + beat_count) % BeatSlots;
          beat_data[slot] = wdata_held;
          beat_strobe[slot] = wstrb_held;
          beat_last[slot] = wlast_held;
          beat_count++;
          wr_bytes += 16;
        end
      end
      match_beats();

      if (!(m_axi_bvalid_o && bready_held !== 1'b1)) begin
        if (response_count > 0 && response_due[response_head] <= cycle) begin
          m_axi_bid_o <= response_id[response_head];
          m_axi_bresp_o <= 2'b00;
          m_axi_bvalid_o <= 1'b1;
        end else begin
          m_axi_bid_o <= 4'($random(random_state));
          m_axi_bvalid_o <= 1'b0;
        end
      end

      // write data is taken ahead of its address, as an interconnect may do
      m_axi_arready_o <= chance(ar_ready_pct);
      m_axi_awready_o <= chance(aw_ready_pct);
      m_axi_wready_o  <= chance(w_ready_pct);
    end
  end

endmodule
