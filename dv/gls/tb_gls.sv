`timescale 1ps / 1ps

module tb_gls;

  localparam int HalfPeriod = 1300;
  localparam int ResetCycles = 8;
  localparam int ApbMaxWait = 1000;
  localparam int MaxReported = 20;
  localparam int MaxDumps = 8;
  localparam int ProgressCycles = 1000;
  localparam int InitTime = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  // pixel stream
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic [3:0] s_axis_tuser;
  logic s_axis_tlast;

  // apb
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic irq;

  // axi
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;

  // case state
  string case_dir;
  int failures = 0;
  string first_failure = "";
  longint unsigned max_cycles = 1_000_000;
  bit started = 1'b0;
  bit finished = 1'b0;
  bit in_reset = 1'b0;
  int unknown_outputs = 0;
  int macro_unknowns = 0;
  int dump_count = 0;
  int dump_job[MaxDumps];
  longint unsigned dump_base[MaxDumps];
  int dump_width[MaxDumps];
  int dump_height[MaxDumps];
  longint unsigned dump_stride[MaxDumps];

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  tcn_hdr_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .s_apb_psel_i   (s_apb_psel),
      .s_apb_penable_i(s_apb_penable),
      .s_apb_pwrite_i (s_apb_pwrite),
      .s_apb_paddr_i  (s_apb_paddr),
      .s_apb_pwdata_i (s_apb_pwdata),
      .s_apb_pstrb_i  (s_apb_pstrb),
      .s_apb_pprot_i  (s_apb_pprot),
      .s_apb_prdata_o (s_apb_prdata),
      .s_apb_pready_o (s_apb_pready),
      .s_apb_pslverr_o(s_apb_pslverr),
      .irq_o          (irq),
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
      .m_axi_rready_o (m_axi_rready),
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

  tcn_gls_axi_memory u_memory (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .m_axi_arid_i   (m_axi_arid),
      .m_axi_araddr_i (m_axi_araddr),
      .m_axi_arlen_i  (m_axi_arlen),
      .m_axi_arsize_i (m_axi_arsize),
      .m_axi_arburst_i(m_axi_arburst),
      .m_axi_arvalid_i(m_axi_arvalid),
      .m_axi_arready_o(m_axi_arready),
      .m_axi_rid_o    (m_axi_rid),
      .m_axi_rdata_o  (m_axi_rdata),
      .m_axi_rresp_o  (m_axi_rresp),
      .m_axi_rlast_o  (m_axi_rlast),
      .m_axi_rvalid_o (m_axi_rvalid),
      .m_axi_rready_i (m_axi_rready),
      .m_axi_awid_i   (m_axi_awid),
      .m_axi_awaddr_i (m_axi_awaddr),
      .m_axi_awlen_i  (m_axi_awlen),
      .m_axi_awsize_i (m_axi_awsize),
      .m_axi_awburst_i(m_axi_awburst),
      .m_axi_awvalid_i(m_axi_awvalid),
      .m_axi_awready_o(m_axi_awready),
      .m_axi_wdata_i  (m_axi_wdata),
      .m_axi_wstrb_i  (m_axi_wstrb),
      .m_axi_wlast_i  (m_axi_wlast),
      .m_axi_wvalid_i (m_axi_wvalid),
      .m_axi_wready_o (m_axi_wready),
      .m_axi_bid_o    (m_axi_bid),
      .m_axi_bresp_o  (m_axi_bresp),
      .m_axi_bvalid_o (m_axi_bvalid),
      .m_axi_bready_i (m_axi_bready)
  );

  tcn_gls_stream_source u_source (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_o(s_axis_tvalid),
      .s_axis_tready_i(s_axis_tready),
      .s_axis_tdata_o (s_axis_tdata),
      .s_axis_tuser_o (s_axis_tuser),
      .s_axis_tlast_o (s_axis_tlast)
  );

  tcn_gls_apb_host u_host (
      .clk_i          (clk),
      .s_apb_psel_o   (s_apb_psel),
      .s_apb_penable_o(s_apb_penable),
      .s_apb_pwrite_o (s_apb_pwrite),
      .s_apb_paddr_o  (s_apb_paddr),
      .s_apb_pwdata_o (s_apb_pwdata),
      .s_apb_pstrb_o  (s_apb_pstrb),
      .s_apb_pprot_o  (s_apb_pprot),
      .s_apb_prdata_i (s_apb_prdata),
      .s_apb_pready_i (s_apb_pready),
      .s_apb_pslverr_i(s_apb_pslverr)
  );

  function automatic void fail(string message);
    if (failures < MaxReported) $display("tb: FAIL at cycle %0d: %s", cycle, message);
    if (failures == 0) first_failure = message;
    failures++;
  endfunction

  // called by the macro models
  function automatic void macro_unknown(string message);
    if ($time < InitTime) return;
    if (macro_unknowns < MaxReported)
      $display("tb: unknown macro control at cycle %0d: %s", cycle, message);
    macro_unknowns++;
  endfunction

  function automatic void unknown_output(string message);
    if (unknown_outputs < MaxReported)
      $display("tb: unknown output at cycle %0d: %s", cycle, message);
    unknown_outputs++;
  endfunction

  logic [7:0] handshakes;

  assign handshakes = {
    s_axis_tready,
    s_apb_pready,
    irq,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready
  };

  function automatic string handshake_text();
    return $sformatf(
        "tready %b pready %b irq %b arvalid %b rready %b awvalid %b wvalid %b bready %b",
        s_axis_tready,
        s_apb_pready,
        irq,
        m_axi_arvalid,
        m_axi_rready,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready
    );
  endfunction

  // outputs at the falling edge, where they hold the values the next rising edge will see
  always @(negedge clk) begin
    if (in_reset) begin
      if (handshakes !== 8'b0) unknown_output({"in reset: ", handshake_text()});
    end else if (started && !finished) begin
      if (^handshakes === 1'bx) unknown_output(handshake_text());
      if (s_apb_psel && s_apb_penable && s_apb_pready === 1'b1 &&
          ^{s_apb_pslverr, s_apb_prdata} === 1'bx) begin
        unknown_output($sformatf("APB response pslverr %b prdata %h", s_apb_pslverr, s_apb_prdata));
      end
      if (m_axi_arvalid === 1'b1 && ^{m_axi_arid, m_axi_araddr, m_axi_arlen,
                                                m_axi_arsize, m_axi_arburst, m_axi_arcache,
                                                m_axi_arprot} === 1'bx) begin
        unknown_output($sformatf("AR id %h addr %h len %h", m_axi_arid, m_axi_araddr, m_axi_arlen));
      end
      if (m_axi_awvalid === 1'b1 && ^{m_axi_awid, m_axi_awaddr, m_axi_awlen,
                                                m_axi_awsize, m_axi_awburst, m_axi_awcache,
                                                m_axi_awprot} === 1'bx) begin
        unknown_output($sformatf("AW id %h addr %h len %h", m_axi_awid, m_axi_awaddr, m_axi_awlen));
      end
      if (m_axi_wvalid === 1'b1 && ^{m_axi_wstrb, m_axi_wlast} === 1'bx) begin
        unknown_output($sformatf("W strobe %h last %b", m_axi_wstrb, m_axi_wlast));
      end
      for (int i = 0; i < 16; i++) begin
        if (m_axi_wvalid === 1'b1 && m_axi_wstrb[i] === 1'b1 && ^m_axi_wdata[8*i+:8] === 1'bx)
          unknown_output($sformatf("W data byte %0d is %h", i, m_axi_wdata[8*i+:8]));
      end
    end
  end

  function automatic bit is_blank(string text);
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "#") return 1'b1;
      if (text[i] != " " && text[i] != "\t" && text[i] != "\n" && text[i] != 8'h0d) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic load_config(input string path);
    int fd;
    int fields;
    string text;
    string key;
    longint unsigned first;
    longint unsigned second;
    longint unsigned third;
    longint unsigned fourth;
    longint unsigned fifth;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      if (is_blank(text)) continue;
      void'($sscanf(text, "%s", key));
      if (key == "dump_out")
        fields = $sscanf(text, "%s %d %d %d %d %d", key, first, second, third, fourth, fifth);
      else if (key == "unchecked") fields = $sscanf(text, "%s %d %d", key, first, second);
      else fields = $sscanf(text, "%s %d", key, first);

      if (key == "seed" && fields == 2) begin
        u_memory.random_state = int'(first);
        u_source.random_state = int'(first) + 1;
        u_host.random_state   = int'(first) + 2;
      end else if (key == "rd_latency" && fields == 2) u_memory.read_latency = int'(first);
      else if (key == "wr_latency" && fields == 2) u_memory.write_latency = int'(first);
      else if (key == "ar_ready_pct" && fields == 2) u_memory.ar_ready_pct = int'(first);
      else if (key == "aw_ready_pct" && fields == 2) u_memory.aw_ready_pct = int'(first);
      else if (key == "w_ready_pct" && fields == 2) u_memory.w_ready_pct = int'(first);
      else if (key == "max_cycles" && fields == 2) max_cycles = first;
      // the memory returns bursts in order, which every case allows
      else
      if (key == "reorder" && fields == 2) begin
      end  // buffers of a job, used for error capture only
      else
      if (key == "region") begin
      end else if (key == "unchecked" && fields == 3) u_memory.add_unchecked(first, second);
      else if (key == "dump_out" && fields == 6 && dump_count < MaxDumps) begin
        dump_job[dump_count] = int'(first);
        dump_base[dump_count] = second;
        dump_width[dump_count] = int'(third);
        dump_height[dump_count] = int'(fourth);
        dump_stride[dump_count] = fifth;
        dump_count++;
      end else begin
        fail($sformatf("config line not supported here: %s", text));
      end
    end
    $fclose(fd);
  endtask

  task automatic apply_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input bit expect_error);
    logic [31:0] unused;
    logic error;
    bit timed_out;
    u_host.transfer(1'b1, address, data, ApbMaxWait, unused, error, timed_out);
    if (timed_out) fail($sformatf("APB write to %03h never completed", address));
    else if (error !== expect_error)
      fail($sformatf("APB write %08h to %03h answered pslverr %b", data, address, error));
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data, output bit ok);
    logic error;
    bit   timed_out;
    u_host.transfer(1'b0, address, 32'h0, ApbMaxWait, data, error, timed_out);
    ok = 1'b0;
    if (timed_out) fail($sformatf("APB read of %03h never completed", address));
    else if (error !== 1'b0)
      fail($sformatf("APB read of %03h answered pslverr %b", address, error));
    else if (^data === 1'bx) fail($sformatf("APB read of %03h returned %h", address, data));
    else ok = 1'b1;
  endtask

  task automatic run_commands(input string path);
    int fd;
    int line_number;
    int problems;
    string text;
    string command;
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] third;
    logic [31:0] fourth;
    logic [31:0] data;
    longint unsigned start;
    bit ok;
    bit ended;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    ended = 1'b0;
    line_number = 0;
    while (!ended && !finished && $fgets(
        text, fd
    ) != 0) begin
      line_number++;
      if (is_blank(text)) continue;
      void'($sscanf(text, "%s", command));

      if (command == "W" || command == "WE") begin
        if ($sscanf(text, "%s %h %h", command, first, second) != 3) fail("bad W");
        else apb_write(first[11:0], second, command == "WE");

      end else if (command == "R") begin
        if ($sscanf(text, "%s %h %h %h", command, first, second, third) != 4) fail("bad R");
        else begin
          apb_read(first[11:0], data, ok);
          if (ok && (data & third) != second)
            fail($sformatf(
                 "apb.txt:%0d: read %08h from %03h, expected %08h under mask %08h",
                 line_number,
                 data,
                 first[11:0],
                 second,
                 third
                 ));
        end

      end else if (command == "POLL") begin
        if ($sscanf(text, "%s %h %h %h %d", command, first, second, third, fourth) != 5)
          fail("bad POLL");
        else begin
          start = cycle;
          do
          apb_read(first[11:0], data, ok);
          while (ok && (data & second) != third && cycle - start < longint'(fourth));
          if (ok && (data & second) != third)
            fail($sformatf(
                 "apb.txt:%0d: %03h still reads %08h after %0d cycles",
                 line_number,
                 first[11:0],
                 data,
                 fourth
                 ));
        end

      end else if (command == "WAIT_IRQ") begin
        if ($sscanf(text, "%s %d", command, first) != 2) fail("bad WAIT_IRQ");
        else begin
          start = cycle;
          while (irq !== 1'b1 && cycle - start < longint'(first)) @(posedge clk);
          if (irq !== 1'b1) fail($sformatf("apb.txt:%0d: no interrupt", line_number));
        end

      end else if (command == "DELAY") begin
        if ($sscanf(text, "%s %d", command, first) != 2) fail("bad DELAY");
        else repeat (first) @(posedge clk);

      end else if (command == "STREAM") begin
        if ($sscanf(text, "%s %d", command, first) != 2) fail("bad STREAM");
        else begin
          u_source.append_file($sformatf("%s/stream_%0d.txt", case_dir, first), problems);
          if (problems != 0) fail($sformatf("stream_%0d.txt has %0d bad lines", first, problems));
        end

      end else if (command == "STREAM_WAIT") begin
        while (u_source.busy()) @(posedge clk);

      end else if (command == "END") begin
        ended = 1'b1;

      end else begin
        fail($sformatf("apb.txt:%0d: command not supported here: %s", line_number, text));
      end
    end
    $fclose(fd);
    if (!ended && !finished) fail("apb.txt has no END");
  endtask

  task automatic write_results(input longint unsigned mismatches, input bit passed);
    int fd;
    fd = $fopen({case_dir, "/results.txt"}, "w");
    if (fd == 0) begin
      $display("tb: cannot write %s/results.txt", case_dir);
      return;
    end
    $fwrite(fd, "cycles %0d\n", cycle);
    $fwrite(fd, "rd_bytes %0d\n", u_memory.rd_bytes);
    $fwrite(fd, "wr_bytes %0d\n", u_memory.wr_bytes);
    $fwrite(fd, "rd_bursts %0d\n", u_memory.rd_bursts);
    $fwrite(fd, "wr_bursts %0d\n", u_memory.wr_bursts);
    $fwrite(fd, "unknown_outputs %0d\n", unknown_outputs);
    $fwrite(fd, "macro_unknowns %0d\n", macro_unknowns);
    $fwrite(fd, "mismatches %0d\n", mismatches);
    $fwrite(fd, "status %s\n", passed ? "PASS" : "FAIL");
    $fclose(fd);
  endtask

  task automatic finish_case();
    longint unsigned mismatches;
    int problems;
    bit passed;

    finished = 1'b1;
    if (u_memory.outstanding() != 0)
      fail($sformatf("%0d bursts or beats still outstanding at the end", u_memory.outstanding()));
    if (u_memory.protocol_errors != 0)
      fail($sformatf("%0d AXI rules broken", u_memory.protocol_errors));
    if (u_memory.overflows != 0)
      fail($sformatf("the memory model ran out of room %0d times", u_memory.overflows));
    if (unknown_outputs != 0) fail($sformatf("%0d unknown or unquiet outputs", unknown_outputs));
    if (macro_unknowns != 0) fail($sformatf("%0d unknown macro controls", macro_unknowns));

    u_memory.check_image({case_dir, "/expect.txt"}, mismatches, problems);
    if (problems != 0) fail($sformatf("expect.txt is missing or has %0d bad lines", problems));
    if (mismatches != 0) fail($sformatf("%0d bytes differ from expect.txt", mismatches));

    for (int i = 0; i < dump_count; i++) begin
      u_memory.dump_image($sformatf("%s/out_%0d.hex", case_dir, dump_job[i]), dump_base[i],
                          dump_width[i], dump_height[i], dump_stride[i]);
    end

    passed = failures == 0;
    write_results(mismatches, passed);
    if (passed) begin
      $display("tb: PASS %s in %0d cycles", case_dir, cycle);
      $finish;
    end else begin
      $display("tb: FAIL %s (%0d failures, first: %s)", case_dir, failures, first_failure);
      $fatal(1, "case failed");
    end
  endtask

  // an unknown output ends the case at once, since nothing after it can be trusted
  always @(posedge clk) begin
    if (started && !finished) begin
      if (cycle >= max_cycles) begin
        fail($sformatf("watchdog after %0d cycles", max_cycles));
        finish_case();
      end else if (unknown_outputs != 0) begin
        finish_case();
      end
      if (cycle % ProgressCycles == 0) begin
        $display("tb: cycle %0d", cycle);
        $fflush();
      end
    end
  end

  initial begin
    int fd;
    int problems;

    // reset falls after the flops without a reset have been loaded, when that is done
    u_host.idle();
    #(InitTime);
    rst_n = 1'b0;
    in_reset = 1'b1;

    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("tb: FAIL no +case=DIR given");
      $fatal(1, "no case");
    end
    fd = $fopen({case_dir, "/results.txt"}, "w");
    if (fd != 0) begin
      $fwrite(fd, "status FAIL\n");
      $fclose(fd);
    end

    load_config({case_dir, "/config.txt"});
    u_memory.load_image({case_dir, "/mem_init.txt"}, problems);
    if (problems != 0) fail($sformatf("mem_init.txt has %0d bad lines", problems));

    apply_reset(ResetCycles);
    started = 1'b1;
    run_commands({case_dir, "/apb.txt"});
    if (!finished) finish_case();
  end

endmodule
