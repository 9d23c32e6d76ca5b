module tb_normalizer;

  import tcn_pkg::*;
  import tcn_merge_pkg::*;

  localparam int unsigned MaxWsum = 2048;
  localparam longint OutMax = (64'sd1 << OUT_W) - 1;
  localparam longint SumMax = (64'sd1 << (ACC_W - 1)) - 1;
  localparam longint SumMin = -(64'sd1 << (ACC_W - 1));

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic signed [ACC_W-1:0] in_sum = '0;
  logic [WSUM_W-1:0] in_wsum = '0;
  logic out_valid;
  logic [OUT_W-1:0] out_value;
  logic [WSUM_W-1:0] out_wsum;

  always #1 clk = ~clk;

  tcn_merge_normalize u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .flush_i(1'b0),
      .valid_i(in_valid),
      .sum_i  (in_sum),
      .wsum_i (in_wsum),
      .valid_o(out_valid),
      .value_o(out_value),
      .wsum_o (out_wsum)
  );

  // exact reference
  function automatic longint floor_div(longint num, longint den);
    longint quotient;
    quotient = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  function automatic longint expected(longint sum, longint wsum);
    longint value;
    if (wsum == 0) begin
      value = floor_div(sum + 8, 16);
      if (value < 0) value = 0;
      if (value > OutMax) value = OutMax;
      return value;
    end
    if (sum <= 0) begin
      return 0;
    end
    value = floor_div(sum + 8 * wsum, 16 * wsum);
    return (value > OutMax) ? OutMax : value;
  endfunction

  longint sent_sum[$];
  longint sent_wsum[$];
  int unsigned checked = 0;
  int unsigned errors = 0;
  int unsigned seed = 1;

  function automatic longint clamp_sum(longint sum);
    if (sum > SumMax) return SumMax;
    if (sum < SumMin) return SumMin;
    return sum;
  endfunction

  task automatic send(longint sum, longint wsum);
    @(negedge clk);
    in_valid = 1'b1;
    in_sum   = ACC_W'(clamp_sum(sum));
    in_wsum  = WSUM_W'(wsum);
    sent_sum.push_back(clamp_sum(sum));
    sent_wsum.push_back(wsum);
  endtask

  function automatic longint random_wide(int unsigned bits);
    longint value;
    value = {$urandom(), $urandom()};
    return value & ((64'sd1 << bits) - 1);
  endfunction

  // compare in order
  always @(posedge clk) begin
    if (out_valid) begin
      longint sum;
      longint wsum;
      longint want;
      if (sent_sum.size() == 0) begin
        $display("ERROR: output without input");
        errors++;
      end else begin
        sum  = sent_sum.pop_front();
        wsum = sent_wsum.pop_front();
        want = expected(sum, wsum);
        checked++;
        if (longint'(out_value) != want || longint'(out_wsum) != wsum) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR: S=%0d W=%0d got %0d (W %0d) expected %0d", sum, wsum, out_value,
                     out_wsum, want);
          end
        end
      end
    end
  end

  initial begin
    static longint offsets[] = '{0, 1, -1, 7, 8, 9, -7, -8, -9, 15, 16, -16};
    static
    longint
    levels[] = '{
        65535 * 16,
        65535 * 16 - 8,
        65535 * 16 + 8,
        16 * OutMax,
        16 * OutMax + 8,
        16 * OutMax + 7,
        1 << 24,
        (1 << 24) - 1,
        123456789 / 7,
        60000 * 16,
        60000
    };
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // every weight sum near full scale
    for (int w = 1; w <= MaxWsum; w++) begin
      foreach (levels[l]) begin
        foreach (offsets[o]) begin
          send(longint'(w) * levels[l] + offsets[o], w);
        end
        send(longint'(w) * levels[l] + (w / 2), w);
        send(longint'(w) * levels[l] - (w / 2), w);
        send(longint'(w) * levels[l] + 8 * w - 1, w);
        send(longint'(w) * levels[l] - 8 * w, w);
      end
      send(longint'(w) * (($urandom() % 65536) * 16 + ($urandom() % 16)), w);
      send(16 * longint'(w) * OutMax + 8 * w - 1, w);
      send(16 * longint'(w) * OutMax - 8 * w, w);
      send(16 * longint'(w) * OutMax - 8 * w - 1, w);
    end

    // sums at or below zero
    for (int i = 0; i < 2000; i++) begin
      send(-random_wide(($urandom() % 35) + 1), ($urandom() % MaxWsum) + 1);
    end
    send(0, 1);
    send(0, MaxWsum);
    send(1, MaxWsum);
    send(SumMax, 1);
    send(SumMax, MaxWsum);

    // empty weight sum takes the fallback value
    for (int i = 0; i < 4000; i++) begin
      longint value;
      value = random_wide(25) - (64'sd1 << 24);
      send(value, 0);
    end
    send(-8, 0);
    send(-9, 0);
    send(7, 0);
    send(16 * OutMax + 7, 0);
    send(16 * OutMax + 8, 0);
    send(SumMax, 0);
    send(SumMin, 0);

    // random sums and weight sums
    for (int i = 0; i < 200000; i++) begin
      longint wsum;
      wsum = ($urandom() % MaxWsum) + 1;
      send(random_wide(($urandom() % 36) + 1), wsum);
    end

    @(negedge clk);
    in_valid = 1'b0;
    repeat (NORM_LATENCY + 4) @(posedge clk);
    if (sent_sum.size() != 0) begin
      $display("ERROR: %0d results missing", sent_sum.size());
      errors++;
    end
    $display("normalizer: %0d results checked, %0d mismatches", checked, errors);
    if (errors != 0) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
