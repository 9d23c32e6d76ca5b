module tb_ltm_upsample;

  import tcn_ltm_pkg::*;

  import "DPI-C" function string tb_ltm_env(input string name);

  localparam int unsigned MaxVectors = 65536;
  localparam int unsigned TapValidW = 12;
  localparam int unsigned WordW = 24;
  localparam int unsigned LineW = RANGE_POINTS * RANGE_W + G_W + TapValidW + TAPS * G_W +
      TAPS * WordW + WordW;
  localparam int unsigned Timeout = 2000000;
  localparam int unsigned DivideChecks = 400000;
  localparam int unsigned QuotientW = WEIGHTED_SUM_W - 7;
  localparam longint SumMax = (64'sd1 <<< (WEIGHTED_SUM_W - 1)) - 1;
  localparam longint SumMin = -(64'sd1 <<< (WEIGHTED_SUM_W - 1));
  localparam longint WeightMin = 256;
  localparam longint WeightMax = (64'sd1 <<< WEIGHT_SUM_W) - 1;

  typedef struct packed {
    logic [RANGE_POINTS-1:0][RANGE_W-1:0] range;
    logic [G_W-1:0] fine_g;
    logic [TapValidW-1:0] tap_valid;
    logic [TAPS-1:0][G_W-1:0] tap_g;
    logic [TAPS-1:0][WordW-1:0] tap_e;
    logic [WordW-1:0] expected;
  } vector_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic flush = 1'b0;
  logic in_valid = 1'b0;
  logic [G_W-1:0] fine_g = '0;
  logic [TAPS-1:0] tap_valid = '0;
  logic [TAPS-1:0][G_W-1:0] tap_g = '0;
  logic signed [TAPS-1:0][E_W-1:0] tap_e = '0;
  logic [RANGE_POINTS-1:0][RANGE_W-1:0] range_table = '0;
  logic out_valid;
  logic signed [E_W-1:0] value;

  always #1 clk = ~clk;

  tcn_ltm_upsample u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .fine_g_i   (fine_g),
      .tap_valid_i(tap_valid),
      .tap_g_i    (tap_g),
      .tap_e_i    (tap_e),
      .range_i    (range_table),
      .out_valid_o(out_valid),
      .value_o    (value)
  );

  bind tcn_ltm_upsample tcn_ltm_upsample_checker u_checker (.*);

  // the divider alone, over its whole input range
  logic divide_valid = 1'b0;
  logic signed [WEIGHTED_SUM_W-1:0] divide_sum = '0;
  logic [WEIGHT_SUM_W-1:0] divide_weight = '0;
  logic divide_out_valid;
  logic signed [QuotientW-1:0] divide_quotient;

  tcn_ltm_divide u_divide (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (divide_valid),
      .sum_i      (divide_sum),
      .weight_i   (divide_weight),
      .out_valid_o(divide_out_valid),
      .quotient_o (divide_quotient)
  );

  logic [LineW-1:0] vectors[MaxVectors];
  int unsigned count;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned result_errors;
  int unsigned checked;
  int unsigned dropped;

  // expected results in issue order
  logic signed [E_W-1:0] expect_value[$];
  longint unsigned expect_cycle[$];
  int unsigned expect_index[$];

  longint divide_expect[$];
  int unsigned divide_checked;
  int unsigned divide_errors;
  bit divide_finished;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // quotient rounded half up, from 64-bit integer division
  function automatic longint rounded_mean(longint sum, longint weight);
    longint numerator;
    longint quotient;
    numerator = 2 * sum + weight;
    quotient  = numerator / (2 * weight);
    if (numerator % (2 * weight) != 0 && numerator < 0) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && divide_out_valid) begin
      if (divide_expect.size() == 0) begin
        $error("divider result with nothing in flight");
        divide_errors <= divide_errors + 1;
      end else begin
        if (longint'(divide_quotient) != divide_expect[0]) begin
          $error("divider: quotient %0d, expected %0d", divide_quotient, divide_expect[0]);
          divide_errors <= divide_errors + 1;
        end
        divide_checked <= divide_checked + 1;
        void'(divide_expect.pop_front());
      end
    end
  end

  function automatic longint draw_weight();
    longint weight;
    case ($urandom % 6)
      0: weight = WeightMin + longint'($urandom % 4);
      1: weight = WeightMax - longint'($urandom % 4);
      2: weight = (64'sd1 <<< ($urandom % (WEIGHT_SUM_W - 8) + 8)) + longint'($urandom % 3) - 1;
      default: weight = WeightMin + longint'($urandom % (WeightMax - WeightMin + 1));
    endcase
    return (weight < WeightMin) ? WeightMin : weight;
  endfunction

  function automatic longint draw_sum(longint weight);
    longint sum;
    longint quotient;
    case ($urandom % 5)
      0: sum = longint'({$urandom, $urandom}) >>> (64 - WEIGHTED_SUM_W);
      1: begin
        quotient = (longint'({$urandom, $urandom}) >>> 16) % (SumMax / weight);
        sum = quotient * weight + (weight >>> 1) - 1 + longint'($urandom % 3);
      end
      2: begin
        quotient = longint'($signed($urandom)) >>> ($urandom % 32);
        sum = quotient * weight - (weight >>> 1) + 1 - longint'($urandom % 3);
      end
      3:
      sum = (($urandom % 2) != 0) ? SumMax - longint'($urandom % 1024) :
                                       SumMin + longint'($urandom % 1024);
      default: sum = longint'($signed($urandom)) >>> ($urandom % 32);
    endcase
    if (sum > SumMax) sum = SumMax;
    if (sum < SumMin) sum = SumMin;
    return sum;
  endfunction

  initial begin
    longint sum;
    longint weight;
    divide_checked  = 0;
    divide_errors   = 0;
    divide_finished = 1'b0;
    @(posedge rst_n);
    @(posedge clk);
    for (int unsigned i = 0; i < DivideChecks; i++) begin
      if (($urandom % 8) == 0) begin
        divide_valid <= 1'b0;
        @(posedge clk);
      end
      weight = draw_weight();
      sum = draw_sum(weight);
      divide_valid <= 1'b1;
      divide_sum <= WEIGHTED_SUM_W'(sum);
      divide_weight <= WEIGHT_SUM_W'(weight);
      divide_expect.push_back(rounded_mean(sum, weight));
      @(posedge clk);
    end
    divide_valid <= 1'b0;
    repeat (UPSAMPLE_LATENCY + 2) @(posedge clk);
    divide_finished = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expect_value.size() == 0) begin
        $error("result %0d with nothing in flight at cycle %0d", value, cycle);
        result_errors <= result_errors + 1;
      end else begin
        if (value !== expect_value[0]) begin
          $error("vector %0d: value %0d, expected %0d", expect_index[0], value, expect_value[0]);
          result_errors <= result_errors + 1;
        end
        if (cycle != expect_cycle[0] + UPSAMPLE_LATENCY) begin
          $error("vector %0d: out after %0d cycles", expect_index[0], cycle - expect_cycle[0]);
          result_errors <= result_errors + 1;
        end
        checked <= checked + 1;
        void'(expect_value.pop_front());
        void'(expect_cycle.pop_front());
        void'(expect_index.pop_front());
      end
    end
  end

  // inputs outside a valid cycle carry noise, which the pipeline must not take
  task automatic idle();
    in_valid <= 1'b0;
    fine_g <= G_W'($urandom);
    tap_valid <= TAPS'($urandom);
    for (int t = 0; t < TAPS; t++) begin
      tap_g[t] <= G_W'($urandom);
      tap_e[t] <= E_W'($urandom);
    end
    @(posedge clk);
  endtask

  task automatic drain();
    repeat (UPSAMPLE_LATENCY + 2) idle();
  endtask

  task automatic send(int unsigned index);
    vector_t v;
    v = vector_t'(vectors[index]);
    if (v.range != range_table) begin
      drain();
      range_table <= v.range;
      idle();
    end
    in_valid <= 1'b1;
    fine_g <= v.fine_g;
    tap_valid <= v.tap_valid[TAPS-1:0];
    tap_g <= v.tap_g;
    for (int t = 0; t < TAPS; t++) begin
      tap_e[t] <= v.tap_e[t][E_W-1:0];
    end
    expect_value.push_back(v.expected[E_W-1:0]);
    expect_cycle.push_back(cycle + 1);
    expect_index.push_back(index);
    @(posedge clk);
  endtask

  // a flush drops every sample in flight
  task automatic flush_burst(int unsigned first);
    int unsigned sent;
    sent = 0;
    for (int unsigned i = first; i < count && sent < 5; i++) begin
      vector_t v;
      v = vector_t'(vectors[i]);
      if (v.range != range_table) begin
        break;
      end
      in_valid <= 1'b1;
      fine_g <= v.fine_g;
      tap_valid <= v.tap_valid[TAPS-1:0];
      tap_g <= v.tap_g;
      for (int t = 0; t < TAPS; t++) begin
        tap_e[t] <= v.tap_e[t][E_W-1:0];
      end
      sent++;
      @(posedge clk);
    end
    idle();
    if (expect_value.size() != 0) begin
      $error("flush test started with %0d results owed", expect_value.size());
      errors++;
    end
    flush <= 1'b1;
    idle();
    flush <= 1'b0;
    dropped += sent;
  endtask

  initial begin
    int unsigned seed;
    string path;
    vector_t probe;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    result_errors = 0;
    checked = 0;
    dropped = 0;

    for (int i = 0; i < MaxVectors; i++) begin
      vectors[i] = '1;
    end
    if (!$value$plusargs("vectors=%s", path)) begin
      path = tb_ltm_env("LTM_UPSAMPLE_VECTORS");
    end
    if (path == "") begin
      path = "build/ltm_upsample/vectors.hex";
    end
    $readmemh(path, vectors);
    count = 0;
    while (count < MaxVectors && vectors[count] != '1) begin
      count++;
    end
    if (count == 0) begin
      $fatal(1, "no vectors in %s", path);
    end
    probe = vector_t'(vectors[0]);
    range_table = probe.range;

    // the reset falls after time zero, so the asynchronous reset sees an edge
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // back to back, then with random gaps, then a flush in flight
    for (int unsigned i = 0; i < count; i++) begin
      if (i > count / 3 && ($urandom % 4) == 0) begin
        repeat ($urandom % 3 + 1) idle();
      end
      if (i == count / 2) begin
        drain();
        flush_burst(i);
        drain();
      end
      send(i);
    end
    drain();
    wait (divide_finished);

    if (divide_expect.size() != 0 || divide_checked != DivideChecks) begin
      $error("divider: %0d of %0d results checked", divide_checked, DivideChecks);
      errors++;
    end
    errors += divide_errors;
    if (expect_value.size() != 0) begin
      $error("%0d results never came out", expect_value.size());
      errors++;
    end
    errors += result_errors;
    if (checked != count) begin
      $error("%0d results checked for %0d vectors", checked, count);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_ltm_upsample: %0d errors in %0d results", errors, checked);
    end
    $display("tb_ltm_upsample: PASS, %0d results checked, %0d flushed, %0d divisions checked",
             checked, dropped, divide_checked);
    $finish;
  end

  initial begin
    repeat (Timeout) @(posedge clk);
    $fatal(1, "tb_ltm_upsample: timeout");
  end

endmodule
