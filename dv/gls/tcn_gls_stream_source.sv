`timescale 1ps / 1ps

module tcn_gls_stream_source (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        s_axis_tvalid_o,
    input  logic        s_axis_tready_i,
    output logic [31:0] s_axis_tdata_o,
    output logic [ 3:0] s_axis_tuser_o,
    output logic        s_axis_tlast_o
);

  localparam int Items = 65536;

  // a gap item holds its idle cycles in the data field
  bit item_gap[Items];
  logic [31:0] item_data[Items];
  logic [3:0] item_user[Items];
  logic item_last[Items];
  int head = 0;
  int tail = 0;
  int gap_left = 0;
  bit presenting = 1'b0;
  longint unsigned beats_sent = 0;
  integer random_state = 7;
  logic tready_held;

  function automatic bit busy();
    return presenting || gap_left != 0 || head != tail;
  endfunction

  task automatic append_file(input string path, output int problems);
    int fd;
    int cycles;
    string text;
    string word;
    logic [31:0] data;
    logic [31:0] user;
    logic [31:0] last;
    problems = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb: cannot open %s", path);
      problems = 1;
      return;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if (tail == Items) begin
        problems++;
        break;
      end
      void'($sscanf(text, "%s", word));
      if (word == "GAP") begin
        if ($sscanf(text, "%s %d", word, cycles) != 2) begin
          problems++;
          continue;
        end
        item_gap[tail]  = 1'b1;
        item_data[tail] = cycles;
      end else begin
        if ($sscanf(text, "%h %h %h", data, user, last) != 3 || user > 15 || last > 1) begin
          problems++;
          continue;
        end
        item_gap[tail]  = 1'b0;
        item_data[tail] = data;
        item_user[tail] = user[3:0];
        item_last[tail] = last[0];
      end
      tail++;
    end
    $fclose(fd);
  endtask

  always @(negedge clk_i) tready_held <= s_axis_tready_i;

  // idle cycles carry random payload, so that a beat taken without tvalid shows in the image
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      s_axis_tvalid_o <= 1'b0;
      s_axis_tdata_o  <= $random(random_state);
      s_axis_tuser_o  <= 4'($random(random_state));
      s_axis_tlast_o  <= 1'($random(random_state));
    end else begin
      if (presenting && tready_held === 1'b1) begin
        presenting = 1'b0;
        beats_sent++;
      end
      if (!presenting) begin
        while (gap_left == 0 && head != tail && item_gap[head]) begin
          gap_left = int'(item_data[head]);
          head++;
        end
        if (gap_left != 0) begin
          gap_left--;
          s_axis_tvalid_o <= 1'b0;
          s_axis_tdata_o  <= $random(random_state);
          s_axis_tuser_o  <= 4'($random(random_state));
          s_axis_tlast_o  <= 1'($random(random_state));
        end else if (head != tail) begin
          presenting = 1'b1;
          s_axis_tvalid_o <= 1'b1;
          s_axis_tdata_o  <= item_data[head];
          s_axis_tuser_o  <= item_user[head];
          s_axis_tlast_o  <= item_last[head];
          head++;
        end else begin
          s_axis_tvalid_o <= 1'b0;
          s_axis_tdata_o  <= $random(random_state);
          s_axis_tuser_o  <= 4'($random(random_state));
          s_axis_tlast_o  <= 1'($random(random_state));
        end
      end
    end
  end

endmodule
