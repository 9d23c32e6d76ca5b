module tcn_tb_pixel_source
  import tcn_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        hold_i,
    output logic        s_axis_tvalid_o,
    input  logic        s_axis_tready_i,
    output logic [31:0] s_axis_tdata_o,
    output logic [ 3:0] s_axis_tuser_o,
    output logic        s_axis_tlast_o
);

  typedef struct {
    bit gap;
    int unsigned cycles;
    logic [31:0] data;
    logic [3:0] user;
    logic last;
  } stream_item_t;

  stream_item_t items[$];
  stream_item_t current;
  bit presenting;
  int unsigned gap_left;
  longint unsigned beats_sent;
  longint unsigned starts_sent;

  task automatic append_file(string path, output int problems);
    int fd;
    int line_number;
    string line;
    string word;
    stream_item_t item;
    logic [31:0] data;
    logic [31:0] user;
    logic [31:0] last;
    int unsigned cycles;

    problems = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb: cannot open %s", path);
      problems++;
      return;
    end
    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      line = chomp(line);
      if (is_blank(line)) continue;
      void'($sscanf(line, "%s", word));
      item = '{gap: 1'b0, cycles: 0, data: '0, user: '0, last: 1'b0};
      if (word == "GAP") begin
        if ($sscanf(line, "%s %d", word, cycles) != 2) begin
          $display("tb: %s:%0d: bad gap '%s'", path, line_number, line);
          problems++;
          continue;
        end
        item.gap = 1'b1;
        item.cycles = cycles;
      end else begin
        if ($sscanf(line, "%h %h %h", data, user, last) != 3 || user > 15 || last > 1) begin
          $display("tb: %s:%0d: bad beat '%s'", path, line_number, line);
          problems++;
          continue;
        end
        item.data = data;
        item.user = user[3:0];
        item.last = last[0];
      end
      items.push_back(item);
    end
    $fclose(fd);
  endtask

  function automatic bit busy();
    return presenting || gap_left != 0 || items.size() != 0;
  endfunction

  function automatic int unsigned beats_left();
    int unsigned count;
    count = presenting ? 1 : 0;
    foreach (items[i]) if (!items[i].gap) count++;
    return count;
  endfunction

  // source state is updated in place, and only the ports use nonblocking assignments.
  // verilator lint_off BLKSEQ

  // idle cycles carry random data and sideband, so that a beat taken without tvalid is caught by
  // the memory check. In reset the beat on the port is taken back and offered again afterwards,
  // so the first beat can go out at the first edge after reset. While hold_i is high nothing new
  // is offered and gaps do not count down.
  always @(posedge clk_i) begin
    stream_item_t item;
    if (!rst_ni) begin
      if (presenting) items.push_front(current);
      presenting = 1'b0;
      s_axis_tvalid_o <= 1'b0;
      s_axis_tdata_o  <= $urandom;
      s_axis_tuser_o  <= 4'($urandom);
      s_axis_tlast_o  <= 1'($urandom);
    end else if (s_axis_tvalid_o && s_axis_tready_i) begin
      presenting = 1'b0;
      beats_sent++;
      if (current.user[0]) starts_sent++;
    end

    if (rst_ni && !presenting && hold_i) begin
      s_axis_tvalid_o <= 1'b0;
      s_axis_tdata_o  <= $urandom;
      s_axis_tuser_o  <= 4'($urandom);
      s_axis_tlast_o  <= 1'($urandom);
    end else if (rst_ni && !presenting) begin
      while (gap_left == 0 && items.size() != 0 && items[0].gap) begin
        item = items.pop_front();
        gap_left = item.cycles;
      end
      if (gap_left != 0) begin
        gap_left--;
        s_axis_tvalid_o <= 1'b0;
        s_axis_tdata_o  <= $urandom;
        s_axis_tuser_o  <= 4'($urandom);
        s_axis_tlast_o  <= 1'($urandom);
      end else if (items.size() != 0) begin
        item = items.pop_front();
        current = item;
        presenting = 1'b1;
        s_axis_tvalid_o <= 1'b1;
        s_axis_tdata_o  <= item.data;
        s_axis_tuser_o  <= item.user;
        s_axis_tlast_o  <= item.last;
      end else begin
        s_axis_tvalid_o <= 1'b0;
        s_axis_tdata_o  <= $urandom;
        s_axis_tuser_o  <= 4'($urandom);
        s_axis_tlast_o  <= 1'($urandom);
      end
    end
  end
  // verilator lint_on BLKSEQ

endmodule
