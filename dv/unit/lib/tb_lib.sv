module tb_sram_1p_case #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter bit          MACRO  = 1'b0,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        clk,
    output int unsigned checks,
    output int unsigned errors,
    output logic        done
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             req = 1'b0;
  logic             we = 1'b0;
  logic [AddrW-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model        [DEPTH];
  logic             written      [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             known = 1'b0;

  tcn_sram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH+31)/32)*32-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) begin
      word[b+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  // reference memory, updated at the edge where the RAM samples
  always @(posedge clk) begin
    if (req && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end
    if (req && !we) begin
      expected <= model[addr];
      known    <= written[addr];
    end
  end

  initial begin
    checks = 0;
    errors = 0;
    done   = 1'b0;
    for (int a = 0; a < DEPTH; a++) begin
      written[a] = 1'b0;
    end
    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      if (known) begin
        checks++;
        if (rdata != expected) begin
          errors++;
          if (errors < 5) begin
            $display("ERROR: 1p %0dx%0d read %h expected %h", DEPTH, WIDTH, rdata, expected);
          end
        end
      end
      req   = ($urandom() % 4) != 0;
      we    = (c < DEPTH) || (($urandom() % 2) == 0);
      addr  = AddrW'((c < DEPTH) ? c : ($urandom() % DEPTH));
      wdata = random_word();
    end
    done = 1'b1;
  end

endmodule

module tb_sram_1r1w_case #(
    parameter int unsigned DEPTH     = 256,
    parameter int unsigned WIDTH     = 32,
    parameter int unsigned LANES     = 1,
    parameter bit          READ_HOLD = 1'b1,
    parameter bit          MACRO     = 1'b0,
    parameter int unsigned CYCLES    = 20000
) (
    input  logic        clk,
    output int unsigned checks,
    output int unsigned errors,
    output logic        done
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LaneW = WIDTH / LANES;

  logic                    we = 1'b0;
  logic        [LANES-1:0] wlane = '0;
  logic        [AddrW-1:0] waddr = '0;
  logic        [WIDTH-1:0] wdata = '0;
  logic                    re = 1'b0;
  logic        [AddrW-1:0] raddr = '0;
  logic        [WIDTH-1:0] rdata;
  logic        [WIDTH-1:0] model                  [DEPTH];
  logic                    written                [DEPTH];
  logic                    merged                 [DEPTH];
  logic        [WIDTH-1:0] expected;
  logic                    known = 1'b0;
  logic                    fresh = 1'b0;
  logic                    expected_merged = 1'b0;
  int unsigned             merged_checks;

  tcn_sram_1r1w #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .LANES    (LANES),
      .READ_HOLD(READ_HOLD),
      .MACRO    (MACRO)
  ) u_dut (
      .clk_i  (clk),
      .we_i   (we),
      .wlane_i(wlane),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH+31)/32)*32-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) begin
      word[b+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  // reference memory with per-lane writes
  always @(posedge clk) begin
    if (we) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (wlane[lane]) begin
          model[waddr][lane*LaneW+:LaneW] <= wdata[lane*LaneW+:LaneW];
        end
      end
      if (wlane == '1) begin
        written[waddr] <= 1'b1;
      end
      if ((wlane != '1) && (wlane != '0)) begin
        merged[waddr] <= 1'b1;
      end
    end
    if (re) begin
      expected        <= model[raddr];
      known           <= written[raddr];
      expected_merged <= merged[raddr];
    end
    fresh <= re;
  end

  // a read of the word being written in the same cycle is left undefined, so none is issued.
  // without the hold, data is compared only in the cycle after its read.
  initial begin
    checks        = 0;
    errors        = 0;
    merged_checks = 0;
    done          = 1'b0;
    for (int a = 0; a < DEPTH; a++) begin
      written[a] = 1'b0;
      merged[a]  = 1'b0;
    end
    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      if (known && (READ_HOLD || fresh)) begin
        checks++;
        if (expected_merged) begin
          merged_checks++;
        end
        if (rdata != expected) begin
          errors++;
          if (errors < 5) begin
            $display("ERROR: 1r1w %0dx%0d lanes %0d hold %0d read %h expected %h", DEPTH, WIDTH,
                     LANES, READ_HOLD, rdata, expected);
          end
        end
      end
      we    = (c < DEPTH) || (($urandom() % 2) == 0);
      wlane = (c < DEPTH) ? '1 : LANES'($urandom());
      waddr = AddrW'((c < DEPTH) ? c : ($urandom() % DEPTH));
      wdata = random_word();
      re    = ($urandom() % 3) != 0;
      raddr = AddrW'($urandom() % DEPTH);
      if (we && (wlane != '0) && re && (raddr == waddr)) begin
        re = 1'b0;
      end
    end
    if ((LANES > 1) && (merged_checks == 0)) begin
      $display("ERROR: 1r1w %0dx%0d lanes %0d read no word after a masked write", DEPTH, WIDTH,
               LANES);
      errors++;
    end
    done = 1'b1;
  end

endmodule

module tb_fifo_case #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned WIDTH  = 145,
    parameter int unsigned CYCLES = 40000
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned checks,
    output int unsigned errors,
    output logic        done
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  typedef logic [WIDTH-1:0] word_t;

  logic               flush = 1'b0;
  logic               in_valid = 1'b0;
  word_t              in_data = '0;
  logic               out_ready = 1'b0;
  logic               ram_in_ready;
  logic               ram_out_valid;
  word_t              ram_out_data;
  logic  [CountW-1:0] ram_count;
  logic               flop_in_ready;
  logic               flop_out_valid;
  word_t              flop_out_data;
  logic  [CountW-1:0] flop_count;

  tcn_fifo_ram #(
      .T    (word_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (ram_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(ram_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (ram_out_data),
      .count_o    (ram_count)
  );

  // the flop FIFO is the reference, cycle for cycle
  tcn_fifo #(
      .T    (word_t),
      .DEPTH(DEPTH)
  ) u_reference (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (flop_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(flop_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (flop_out_data),
      .count_o    (flop_count)
  );

  initial begin
    int unsigned in_percent;
    int unsigned out_percent;
    logic [((WIDTH+31)/32)*32-1:0] random_bits;
    static int unsigned rates[] = '{5, 30, 50, 80, 100};
    checks = 0;
    errors = 0;
    done   = 1'b0;
    @(posedge rst_n);
    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      if (c % 400 == 0) begin
        in_percent  = rates[$urandom()%rates.size()];
        out_percent = rates[$urandom()%rates.size()];
      end
      checks++;
      if ((ram_in_ready != flop_in_ready) || (ram_out_valid != flop_out_valid)
          || (ram_count != flop_count) || (flop_out_valid && (ram_out_data != flop_out_data))) begin
        errors++;
        if (errors < 5) begin
          $display("ERROR: fifo %0dx%0d cycle %0d ready %b/%b valid %b/%b count %0d/%0d data %h/%h",
                   DEPTH, WIDTH, c, ram_in_ready, flop_in_ready, ram_out_valid, flop_out_valid,
                   ram_count, flop_count, ram_out_data, flop_out_data);
        end
      end
      flush     = ($urandom() % 2000) == 0;
      in_valid  = ($urandom() % 100) < in_percent;
      out_ready = ($urandom() % 100) < out_percent;
      for (int b = 0; b < WIDTH; b += 32) begin
        random_bits[b+:32] = $urandom();
      end
      in_data = random_bits[WIDTH-1:0];
    end
    done = 1'b1;
  end

endmodule

module tb_lib;

  localparam int unsigned Cases = 36;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned checks[Cases];
  int unsigned errors[Cases];
  logic [Cases-1:0] done;
  int unsigned seed = 1;

  always #1 clk = ~clk;

  // one-port shapes, each landing on a different macro, and flops
  tb_sram_1p_case #(
      .DEPTH(4096),
      .WIDTH(24)
  ) u_1p_0 (
      clk,
      checks[0],
      errors[0],
      done[0]
  );
  tb_sram_1p_case #(
      .DEPTH(200),
      .WIDTH(200)
  ) u_1p_1 (
      clk,
      checks[1],
      errors[1],
      done[1]
  );
  tb_sram_1p_case #(
      .DEPTH(64),
      .WIDTH(256),
      .MACRO(1)
  ) u_1p_2 (
      clk,
      checks[2],
      errors[2],
      done[2]
  );
  tb_sram_1p_case #(
      .DEPTH(200),
      .WIDTH(12),
      .MACRO(1)
  ) u_1p_3 (
      clk,
      checks[3],
      errors[3],
      done[3]
  );
  tb_sram_1p_case #(
      .DEPTH(200),
      .WIDTH(34),
      .MACRO(1)
  ) u_1p_4 (
      clk,
      checks[4],
      errors[4],
      done[4]
  );
  tb_sram_1p_case #(
      .DEPTH(100),
      .WIDTH(30),
      .MACRO(1)
  ) u_1p_5 (
      clk,
      checks[5],
      errors[5],
      done[5]
  );
  tb_sram_1p_case #(
      .DEPTH(16),
      .WIDTH(8),
      .MACRO(1)
  ) u_1p_6 (
      clk,
      checks[6],
      errors[6],
      done[6]
  );
  tb_sram_1p_case #(
      .DEPTH(16),
      .WIDTH(24),
      .MACRO(1)
  ) u_1p_7 (
      clk,
      checks[7],
      errors[7],
      done[7]
  );
  tb_sram_1p_case #(
      .DEPTH(16),
      .WIDTH(28),
      .MACRO(1)
  ) u_1p_8 (
      clk,
      checks[8],
      errors[8],
      done[8]
  );
  tb_sram_1p_case #(
      .DEPTH(200),
      .WIDTH(128)
  ) u_1p_9 (
      clk,
      checks[9],
      errors[9],
      done[9]
  );
  tb_sram_1p_case #(
      .DEPTH(200),
      .WIDTH(39),
      .MACRO(1)
  ) u_1p_10 (
      clk,
      checks[10],
      errors[10],
      done[10]
  );
  tb_sram_1p_case #(
      .DEPTH(200),
      .WIDTH(8),
      .MACRO(1)
  ) u_1p_11 (
      clk,
      checks[11],
      errors[11],
      done[11]
  );
  tb_sram_1p_case #(
      .DEPTH(2048),
      .WIDTH(20)
  ) u_1p_12 (
      clk,
      checks[12],
      errors[12],
      done[12]
  );
  tb_sram_1p_case #(
      .DEPTH(3000),
      .WIDTH(100)
  ) u_1p_13 (
      clk,
      checks[13],
      errors[13],
      done[13]
  );
  tb_sram_1p_case #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_1p_14 (
      clk,
      checks[14],
      errors[14],
      done[14]
  );

  // register-file shapes and flops
  tb_sram_1r1w_case #(
      .DEPTH(100),
      .WIDTH(8),
      .MACRO(1)
  ) u_2p_0 (
      clk,
      checks[15],
      errors[15],
      done[15]
  );
  tb_sram_1r1w_case #(
      .DEPTH(40),
      .WIDTH(8),
      .MACRO(1)
  ) u_2p_1 (
      clk,
      checks[16],
      errors[16],
      done[16]
  );
  tb_sram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(8),
      .MACRO(1)
  ) u_2p_2 (
      clk,
      checks[17],
      errors[17],
      done[17]
  );
  tb_sram_1r1w_case #(
      .DEPTH(2304),
      .WIDTH(128)
  ) u_2p_3 (
      clk,
      checks[18],
      errors[18],
      done[18]
  );
  tb_sram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(145)
  ) u_2p_4 (
      clk,
      checks[19],
      errors[19],
      done[19]
  );
  tb_sram_1r1w_case #(
      .DEPTH(256),
      .WIDTH(24)
  ) u_2p_5 (
      clk,
      checks[20],
      errors[20],
      done[20]
  );
  tb_sram_1r1w_case #(
      .DEPTH(600),
      .WIDTH(100)
  ) u_2p_6 (
      clk,
      checks[21],
      errors[21],
      done[21]
  );
  tb_sram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(132)
  ) u_2p_7 (
      clk,
      checks[22],
      errors[22],
      done[22]
  );
  tb_sram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(40)
  ) u_2p_8 (
      clk,
      checks[23],
      errors[23],
      done[23]
  );

  // write lanes and reads without the hold, on flops and on each register-file macro
  tb_sram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(32),
      .LANES(4)
  ) u_2p_9 (
      clk,
      checks[30],
      errors[30],
      done[30]
  );
  tb_sram_1r1w_case #(
      .DEPTH(40),
      .WIDTH(92),
      .LANES(4),
      .MACRO(1)
  ) u_2p_10 (
      clk,
      checks[31],
      errors[31],
      done[31]
  );
  tb_sram_1r1w_case #(
      .DEPTH(200),
      .WIDTH(128),
      .LANES(8),
      .READ_HOLD(0),
      .MACRO(1)
  ) u_2p_11 (
      clk,
      checks[32],
      errors[32],
      done[32]
  );
  tb_sram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(46),
      .LANES(2),
      .READ_HOLD(0),
      .MACRO(1)
  ) u_2p_12 (
      clk,
      checks[33],
      errors[33],
      done[33]
  );
  tb_sram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(32),
      .LANES(4),
      .READ_HOLD(0)
  ) u_2p_13 (
      clk,
      checks[34],
      errors[34],
      done[34]
  );
  tb_sram_1r1w_case #(
      .DEPTH(100),
      .WIDTH(8),
      .READ_HOLD(0),
      .MACRO(1)
  ) u_2p_14 (
      clk,
      checks[35],
      errors[35],
      done[35]
  );

  // RAM-backed FIFO against the flop FIFO
  tb_fifo_case #(
      .DEPTH(32),
      .WIDTH(145)
  ) u_fifo_0 (
      clk,
      rst_n,
      checks[24],
      errors[24],
      done[24]
  );
  tb_fifo_case #(
      .DEPTH(24),
      .WIDTH(145)
  ) u_fifo_1 (
      clk,
      rst_n,
      checks[25],
      errors[25],
      done[25]
  );
  tb_fifo_case #(
      .DEPTH(4),
      .WIDTH(8)
  ) u_fifo_2 (
      clk,
      rst_n,
      checks[26],
      errors[26],
      done[26]
  );
  tb_fifo_case #(
      .DEPTH(5),
      .WIDTH(40)
  ) u_fifo_3 (
      clk,
      rst_n,
      checks[27],
      errors[27],
      done[27]
  );
  tb_fifo_case #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_fifo_4 (
      clk,
      rst_n,
      checks[28],
      errors[28],
      done[28]
  );
  tb_fifo_case #(
      .DEPTH(2),
      .WIDTH(46)
  ) u_fifo_5 (
      clk,
      rst_n,
      checks[29],
      errors[29],
      done[29]
  );

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int c = 0; c < Cases; c++) begin
      if (checks[c] == 0) begin
        $display("ERROR: case %0d checked nothing", c);
        total_errors++;
      end
      total_checks += checks[c];
      total_errors += errors[c];
    end
    $display("lib: %0d cases, %0d comparisons, %0d mismatches", Cases, total_checks, total_errors);
    if (total_errors != 0) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
