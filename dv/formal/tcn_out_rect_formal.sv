module tcn_out_rect_formal
  import tcn_pkg::*;
(
    input logic clk_i,

    // free inputs chosen by the solver
    input logic       flush_i,
    input logic       hold_i,
    input logic       offer_i,
    input logic [2:0] column_i,
    input logic [3:0] row_i,
    input logic [1:0] pairs_i,
    input logic [1:0] height_i,
    input logic       last_i,
    input logic       px_valid_i,
    input logic       req_ready_i,
    input logic       beat_ready_i
);

  // with this base and stride, row 3 starts 64 bytes before a 4 KB page
  localparam logic [AXI_ADDR_W-1:0] OutBase = AXI_ADDR_W'(32'h0000_2c00);
  localparam logic [23:0] OutStride = 24'd320;
  localparam int unsigned PixelBytes = 4;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderW = $clog2(OrderDepth);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // the merge holds a rectangle until it is taken, with few in flight
  logic      [$clog2(OrderDepth):0] count_q;
  logic                             rect_valid_q;
  tcn_rect_t                        rect_q;
  logic                             rect_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rect_valid_q <= 1'b0;
    end else if (flush_i) begin
      rect_valid_q <= 1'b0;
    end else if (!rect_valid_q || rect_ready) begin
      rect_valid_q <= offer_i && (count_q < (OrderW + 1)'(OrderDepth - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rect_valid_q || rect_ready) begin
      rect_q <= '{
          x: WIDTH_W'({column_i, 3'b000}),
          y: HEIGHT_W'(row_i),
          width: RECT_DIM_W'(2) << pairs_i,
          height: RECT_DIM_W'(height_i) + RECT_DIM_W'(1),
          last: last_i
      };
    end
  end

  // design under test
  logic                   px_ready;
  logic                   req_valid;
  logic [ AXI_ADDR_W-1:0] req_addr;
  logic [BURST_LEN_W-1:0] req_len;
  logic                   req_rect_end;
  logic                   req_job_last;
  logic                   beat_valid;
  logic [ AXI_DATA_W-1:0] beat_data;
  logic [ AXI_STRB_W-1:0] beat_strb;

  tcn_out_rect u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .out_base_i    (OutBase),
      .out_stride_i  (OutStride),
      .narrow_i      (1'b0),
      .hold_i        (hold_i),
      .rect_valid_i  (rect_valid_q),
      .rect_ready_o  (rect_ready),
      .rect_i        (rect_q),
      .px_valid_i    (px_valid_i),
      .px_ready_o    (px_ready),
      .pair_i        ('0),
      .req_valid_o   (req_valid),
      .req_ready_i   (req_ready_i),
      .req_addr_o    (req_addr),
      .req_len_o     (req_len),
      .req_rect_end_o(req_rect_end),
      .req_job_last_o(req_job_last),
      .beat_valid_o  (beat_valid),
      .beat_ready_i  (beat_ready_i),
      .beat_data_o   (beat_data),
      .beat_strb_o   (beat_strb)
  );

  logic rect_fire;
  logic req_fire;

  assign rect_fire = rect_valid_q && rect_ready;
  assign req_fire  = req_valid && req_ready_i;

  // rectangles in order, and the part of the head one already requested
  tcn_rect_t                  taken_q         [OrderDepth];
  logic      [    OrderW-1:0] head_q;
  logic      [    OrderW-1:0] tail_q;
  logic      [RECT_DIM_W-1:0] row_q;
  logic      [AXI_ADDR_W-1:0] covered_q;
  tcn_rect_t                  head;

  logic      [AXI_ADDR_W-1:0] row_start;
  logic      [AXI_ADDR_W-1:0] row_stop;
  logic      [AXI_ADDR_W-1:0] next_byte;
  logic      [AXI_ADDR_W-1:0] burst_stop;
  logic                       reaches_row_end;
  logic                       final_row;

  assign head = taken_q[head_q];
  assign row_start = OutBase + AXI_ADDR_W'((32'(head.y) + 32'(row_q)) * 32'(OutStride))
                   + AXI_ADDR_W'(32'(head.x) * PixelBytes);
  assign row_stop = row_start + AXI_ADDR_W'(32'(head.width) * PixelBytes);
  assign next_byte = row_start + covered_q;
  assign burst_stop = {req_addr[AXI_ADDR_W-1:4], 4'h0} + AXI_ADDR_W'({req_len, 4'h0}) + 'd16;
  assign reaches_row_end = (burst_stop >= row_stop);
  assign final_row = (row_q == head.height - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      row_q     <= '0;
      covered_q <= '0;
    end else if (flush_i) begin
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      row_q     <= '0;
      covered_q <= '0;
    end else begin
      if (rect_fire) begin
        taken_q[tail_q] <= rect_q;
        tail_q          <= tail_q + 1'b1;
      end
      if (req_fire) begin
        if (!reaches_row_end) begin
          covered_q <= burst_stop - row_start;
        end else if (!final_row) begin
          covered_q <= '0;
          row_q     <= row_q + 1'b1;
        end else begin
          covered_q <= '0;
          row_q     <= '0;
          head_q    <= head_q + 1'b1;
        end
      end
      count_q <= count_q + (OrderW + 1)'(rect_fire)
                 - (OrderW + 1)'(req_fire && reaches_row_end && final_row);
    end
  end

  // environment
  always_comb begin
    if (!rst_ni) begin
      assume (!flush_i);
    end
  end

  // properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // each burst starts where the row part before it ended, rows top to bottom
      if (req_fire) begin
        assert (count_q != '0);
        assert (req_addr[3:0] == 4'h0);
        assert (req_addr == {next_byte[AXI_ADDR_W-1:4], 4'h0});
        assert (burst_stop - 'd16 < row_stop);
        assert (reaches_row_end || burst_stop[11:0] == '0 || req_len == '1);
        assert (32'(req_addr[11:4]) + 32'(req_len) < PAGE_BYTES / BEAT_BYTES);
        assert (req_rect_end == (reaches_row_end && final_row));
        assert (req_job_last == (reaches_row_end && final_row && head.last));
      end
      assert (count_q <= (OrderW + 1)'(OrderDepth));
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (req_fire && req_rect_end && head.height == RECT_DIM_W'(2));
      cover (req_fire && !reaches_row_end);
      cover (req_fire && req_job_last && count_q == (OrderW + 1)'(2));
    end
  end

endmodule
