package tcn_tb_pkg;

  localparam longint unsigned MaxReportedMismatches = 20;

  typedef struct {
    bit on_b;
    bit by_address;
    bit when_full;
    int unsigned burst;
    longint unsigned address;
    bit used;
    logic [1:0] resp;
  } error_rule_t;

  typedef struct {
    bit on_b;
    logic [3:0] id;
    longint unsigned cycle;
    bit sent;
  } stray_rule_t;

  // a job's buffer, so that a captured error can be traced to its client and job
  typedef struct {
    longint unsigned base;
    longint unsigned bytes;
    int unsigned job_id;
    int unsigned tag;
    int read_client;
    int write_client;
  } region_rule_t;

  typedef struct {
    longint unsigned base;
    longint unsigned bytes;
  } range_t;

  typedef struct {
    int unsigned job;
    longint unsigned address;
    int unsigned width;
    int unsigned height;
    longint unsigned stride;
  } dump_rule_t;

  // hex digit value, or -1
  function automatic int hex_value(byte character);
    if (character >= "0" && character <= "9") return int'(character) - int'("0");
    if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
    if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
    return -1;
  endfunction

  // strip a trailing newline or carriage return
  function automatic string chomp(string text);
    int last;
    last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == 8'h0d || text[last] == " ")) last--;
    if (last < 0) return "";
    return text.substr(0, last);
  endfunction

  // blank lines and comments carry nothing
  function automatic bit is_blank(string text);
    foreach (text[i]) begin
      if (text[i] == "#") return 1'b1;
      if (text[i] != " " && text[i] != "\t") return 1'b0;
    end
    return 1'b1;
  endfunction

  // the settings class lives in the package because the memory model and the top both take it.
  // verilator lint_off DECLFILENAME
  // verilator lint_off UNUSEDSIGNAL
  class case_config;
    int unsigned seed = 1;
    int unsigned read_latency = 1;
    int unsigned write_latency = 1;
    bit reorder = 1'b0;
    int unsigned ar_ready_pct = 100;
    int unsigned aw_ready_pct = 100;
    int unsigned w_ready_pct = 100;
    longint unsigned max_cycles = 64'd1_000_000;
    bit pair_errors = 1'b0;
    error_rule_t errors[$];
    stray_rule_t strays[$];
    region_rule_t regions[$];
    range_t unchecked[$];
    dump_rule_t dumps[$];
    string problems[$];

    // a block's testbench extends the class for lines of its own; 1 when the key was taken
    virtual function bit parse_block_line(string key, string line, string location);
      return 1'b0;
    endfunction

    function automatic void load(string path);
      int fd;
      int line_number;
      string line;
      string key;
      string channel;
      longint unsigned value;
      longint unsigned first;
      longint unsigned second;
      longint unsigned third;
      longint unsigned fourth;
      int fields;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        problems.push_back($sformatf("cannot open %s", path));
        return;
      end

      forever begin
        if ($fgets(line, fd) == 0) break;
        line_number++;
        line = chomp(line);
        if (is_blank(line)) continue;
        fields = $sscanf(line, "%s", key);

        case (key)
          "error": begin
            error_rule_t rule;
            fields = $sscanf(line, "%s %s %d %d", key, channel, first, second);
            if (fields != 4 || !(channel inside {"R", "B"}) || !(second inside {2, 3})) begin
              problems.push_back($sformatf("%s:%0d: bad error line '%s'", path, line_number, line));
              continue;
            end
            rule.on_b = channel == "B";
            rule.by_address = 1'b0;
            rule.when_full = 1'b0;
            rule.burst = int'(first);
            rule.address = 0;
            rule.used = 1'b0;
            rule.resp = second[1:0];
            errors.push_back(rule);
          end

          "error_at": begin
            error_rule_t rule;
            fields = $sscanf(line, "%s %s %d %d", key, channel, first, second);
            if (fields != 4 || !(channel inside {"R", "B"}) || !(second inside {2, 3})) begin
              problems.push_back($sformatf("%s:%0d: bad error_at line '%s'", path, line_number, line
                                 ));
              continue;
            end
            rule.on_b = channel == "B";
            rule.by_address = 1'b1;
            rule.when_full = 1'b0;
            rule.burst = 0;
            rule.address = first;
            rule.used = 1'b0;
            rule.resp = second[1:0];
            errors.push_back(rule);
          end

          "error_full": begin
            error_rule_t rule;
            fields = $sscanf(line, "%s %s %d %d", key, channel, first, second);
            if (fields != 4 || channel != "R" || !(second inside {2, 3})) begin
              problems.push_back($sformatf("%s:%0d: bad error_full line '%s'", path, line_number,
                                           line));
              continue;
            end
            rule.on_b = 1'b0;
            rule.by_address = 1'b0;
            rule.when_full = 1'b1;
            rule.burst = int'(first);
            rule.address = 0;
            rule.used = 1'b0;
            rule.resp = second[1:0];
            errors.push_back(rule);
          end

          "region": begin
            region_rule_t rule;
            longint unsigned fifth;
            longint unsigned sixth;
            fields = $sscanf(line, "%s %d %d %d %d %d %d", key, first, second, third, fourth, fifth,
                             sixth);
            if (fields != 7) begin
              problems.push_back($sformatf("%s:%0d: bad region line '%s'", path, line_number, line
                                 ));
              continue;
            end
            rule.base = first;
            rule.bytes = second;
            rule.job_id = int'(third);
            rule.tag = int'(fourth);
            rule.read_client = int'(fifth);
            rule.write_client = int'(sixth);
            regions.push_back(rule);
          end

          "unchecked": begin
            range_t rule;
            fields = $sscanf(line, "%s %d %d", key, first, second);
            if (fields != 3) begin
              problems.push_back($sformatf(
                                 "%s:%0d: bad unchecked line '%s'", path, line_number, line));
              continue;
            end
            rule.base  = first;
            rule.bytes = second;
            unchecked.push_back(rule);
          end

          "stray": begin
            stray_rule_t rule;
            fields = $sscanf(line, "%s %s %d %d", key, channel, first, second);
            if (fields != 4 || !(channel inside {"R", "B"}) || first > 15) begin
              problems.push_back($sformatf("%s:%0d: bad stray line '%s'", path, line_number, line));
              continue;
            end
            rule.on_b = channel == "B";
            rule.id = first[3:0];
            rule.cycle = second;
            rule.sent = 1'b0;
            strays.push_back(rule);
          end

          "dump_out": begin
            dump_rule_t rule;
            longint unsigned fifth;
            fields = $sscanf(line, "%s %d %d %d %d %d", key, first, second, third, fourth, fifth);
            if (fields != 6) begin
              problems.push_back($sformatf("%s:%0d: bad dump_out line '%s'", path, line_number, line
                                 ));
              continue;
            end
            rule.job = int'(first);
            rule.address = second;
            rule.width = int'(third);
            rule.height = int'(fourth);
            rule.stride = fifth;
            dumps.push_back(rule);
          end

          default: begin
            if (parse_block_line(key, line, $sformatf("%s:%0d", path, line_number))) continue;
            fields = $sscanf(line, "%s %d", key, value);
            if (fields != 2) begin
              problems.push_back($sformatf("%s:%0d: bad line '%s'", path, line_number, line));
              continue;
            end
            case (key)
              "seed": seed = int'(value);
              "rd_latency": read_latency = int'(value);
              "wr_latency": write_latency = int'(value);
              "reorder": reorder = value != 0;
              "ar_ready_pct": ar_ready_pct = int'(value);
              "aw_ready_pct": aw_ready_pct = int'(value);
              "w_ready_pct": w_ready_pct = int'(value);
              "max_cycles": max_cycles = value;
              "pair_errors": pair_errors = value != 0;
              default:
              problems.push_back($sformatf("%s:%0d: unknown key '%s'", path, line_number, key));
            endcase
          end
        endcase
      end
      $fclose(fd);

      // a ready that is never high would only show up as a watchdog expiry
      if (ar_ready_pct == 0 || aw_ready_pct == 0 || w_ready_pct == 0) begin
        problems.push_back($sformatf("%s: a ready percentage of 0 stalls the bus", path));
      end
    endfunction
  endclass
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on DECLFILENAME

endpackage
