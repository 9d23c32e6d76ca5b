module tcn_out_rect
  import tcn_pkg::*;
#(
    parameter int unsigned STAGE_BEATS  = 32,
    parameter int unsigned STAGE_BURSTS = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic [AXI_ADDR_W-1:0] out_base_i,
    input logic [          23:0] out_stride_i,
    input logic                  narrow_i,

    input  logic             hold_i,
    input  logic             rect_valid_i,
    output logic             rect_ready_o,
    input  tcn_rect_t        rect_i,
    input  logic             px_valid_i,
    output logic             px_ready_o,
    input  logic      [63:0] pair_i,

    output logic                   req_valid_o,
    input  logic                   req_ready_i,
    output logic [ AXI_ADDR_W-1:0] req_addr_o,
    output logic [BURST_LEN_W-1:0] req_len_o,
    output logic                   req_rect_end_o,
    output logic                   req_job_last_o,
    output logic                   beat_valid_o,
    input  logic                   beat_ready_i,
    output logic [ AXI_DATA_W-1:0] beat_data_o,
    output logic [ AXI_STRB_W-1:0] beat_strb_o
);

  localparam int unsigned LaneW = 32;
  localparam int unsigned Lanes = AXI_DATA_W / LaneW;
  localparam int unsigned LaneBytes = LaneW / 8;
  localparam int unsigned LaneShift = $clog2(LaneBytes);
  localparam int unsigned LaneIndexW = $clog2(Lanes);
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned PageShift = $clog2(PAGE_BYTES);
  localparam int unsigned StrideLowW = 12;
  localparam int unsigned StrideHighW = 12;
  localparam int unsigned ProductW = HEIGHT_W + StrideLowW;
  localparam int unsigned PairsW = RECT_DIM_W - 1;

  typedef struct packed {
    logic [Lanes-1:0][LaneW-1:0] data;
    logic [Lanes-1:0]            lanes;
  } staged_beat_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
    logic                   rect_end;
    logic                   job_last;
  } staged_burst_t;

  // header operands
  logic                  operand_valid_q;
  logic [   WIDTH_W-1:0] operand_x_q;
  logic [  HEIGHT_W-1:0] operand_y_q;
  logic [    PairsW-1:0] operand_pairs_q;
  logic [RECT_DIM_W-1:0] operand_height_q;
  logic                  operand_last_q;

  // header products
  logic                  product_valid_q;
  logic [  ProductW-1:0] product_low_q;
  logic [  ProductW-1:0] product_high_q;
  logic [AXI_ADDR_W-1:0] product_base_q;
  logic [    PairsW-1:0] product_pairs_q;
  logic [RECT_DIM_W-1:0] product_height_q;
  logic                  product_last_q;

  // next rectangle
  logic                  next_valid_q;
  logic [AXI_ADDR_W-1:0] next_address_q;
  logic [    PairsW-1:0] next_pairs_q;
  logic [RECT_DIM_W-1:0] next_height_q;
  logic                  next_last_q;

  logic                  rect_take;
  logic                  product_load;
  logic                  next_load;
  logic                  start;

  assign rect_ready_o = !operand_valid_q && !hold_i;
  assign rect_take    = rect_valid_i && rect_ready_o;
  assign product_load = operand_valid_q && !product_valid_q;
  assign next_load    = product_valid_q && !next_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
    end else if (flush_i) begin
      operand_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
    end else begin
      if (rect_take || product_load) begin
        operand_valid_q <= rect_take;
      end
      if (product_load || next_load) begin
        product_valid_q <= product_load;
      end
      if (next_load || start) begin
        next_valid_q <= next_load;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rect_take) begin
      operand_x_q      <= rect_i.x;
      operand_y_q      <= rect_i.y;
      operand_pairs_q  <= rect_i.width[RECT_DIM_W-1:1];
      operand_height_q <= rect_i.height;
      operand_last_q   <= rect_i.last;
    end
  end

  // y times stride as two 13x12 products
  always_ff @(posedge clk_i) begin
    if (product_load) begin
      product_low_q <= operand_y_q * out_stride_i[StrideLowW-1:0];
      product_high_q <= operand_y_q * out_stride_i[StrideLowW+:StrideHighW];
      product_base_q   <= out_base_i + (narrow_i ? AXI_ADDR_W'({operand_x_q, 1'b0})
                                                 : AXI_ADDR_W'({operand_x_q, 2'b00}));
      product_pairs_q <= operand_pairs_q;
      product_height_q <= operand_height_q;
      product_last_q <= operand_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_load) begin
      next_address_q <= product_base_q + AXI_ADDR_W'(product_low_q)
                      + (AXI_ADDR_W'(product_high_q) << StrideLowW);
      next_pairs_q <= product_pairs_q;
      next_height_q <= product_height_q;
      next_last_q <= product_last_q;
    end
  end

  // staging
  logic          beat_push;
  logic          beat_space;
  staged_beat_t  beat_in;
  staged_beat_t  beat_out;
  logic          burst_push;
  logic          burst_space;
  staged_burst_t burst_in;
  staged_burst_t burst_out;

  tcn_out_beat_fifo #(
      .WIDTH($bits(staged_beat_t)),
      .DEPTH(STAGE_BEATS)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (beat_push),
      .in_ready_o (beat_space),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_out)
  );

  tcn_fifo #(
      .T    (staged_burst_t),
      .DEPTH(STAGE_BURSTS)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (burst_push),
      .in_ready_o (burst_space),
      .in_data_i  (burst_in),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_data_o (burst_out),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign beat_data_o = beat_out.data;
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      beat_strb_o[lane*LaneBytes+:LaneBytes] = {LaneBytes{beat_out.lanes[lane]}};
    end
  end

  assign req_addr_o     = burst_out.addr;
  assign req_len_o      = burst_out.len;
  assign req_rect_end_o = burst_out.rect_end;
  assign req_job_last_o = burst_out.job_last;

  // row packing
  logic                              active_q;
  logic [ AXI_ADDR_W-1:0]            row_address_q;
  logic [ AXI_ADDR_W-1:0]            address_q;
  logic [     PairsW-1:0]            pairs_q;
  logic [     PairsW-1:0]            pairs_left_q;
  logic [ RECT_DIM_W-1:0]            rows_left_q;
  logic                              job_last_q;
  logic [      Lanes-1:0][LaneW-1:0] open_data_q;
  logic [      Lanes-1:0]            open_lanes_q;
  logic                              burst_open_q;
  logic [ AXI_ADDR_W-1:0]            burst_address_q;
  logic [BURST_LEN_W-1:0]            burst_beats_q;

  logic                              px_take;
  logic [ LaneIndexW-1:0]            lane;
  logic                              row_end;
  logic                              rect_end;
  logic                              page_end;
  logic                              beat_done;
  logic                              burst_done;
  logic [ AXI_ADDR_W-1:0]            beat_address;
  logic [ AXI_ADDR_W-1:0]            next_row_address;
  logic [      Lanes-1:0][LaneW-1:0] merged_data;
  logic [      Lanes-1:0]            merged_lanes;

  assign start = next_valid_q && !active_q;
  assign px_ready_o = active_q && beat_space && burst_space;
  assign px_take = px_valid_i && px_ready_o;

  assign lane = address_q[BeatShift-1:LaneShift];
  assign row_end = (pairs_left_q == PairsW'(1));
  assign rect_end = row_end && (rows_left_q == RECT_DIM_W'(1));
  assign page_end = &address_q[PageShift-1:BeatShift];
  assign beat_done = (narrow_i ? (&lane) : lane[LaneIndexW-1]) || row_end;
  assign burst_done = beat_done && (row_end || page_end || (&burst_beats_q));
  assign beat_address = {address_q[AXI_ADDR_W-1:BeatShift], BeatShift'(0)};
  assign next_row_address = row_address_q + AXI_ADDR_W'(out_stride_i);

  // a wide pair fills two lanes, a narrow pair one
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      merged_data[l]  = open_lanes_q[l] ? open_data_q[l] : '0;
      merged_lanes[l] = open_lanes_q[l];
      if (LaneIndexW'(l) == lane) begin
        merged_data[l]  = pair_i[LaneW-1:0];
        merged_lanes[l] = 1'b1;
      end else if (!narrow_i && (LaneIndexW'(l) == (lane | LaneIndexW'(1)))) begin
        merged_data[l]  = pair_i[2*LaneW-1:LaneW];
        merged_lanes[l] = 1'b1;
      end
    end
  end

  assign beat_push = px_take && beat_done;
  assign beat_in = '{data: merged_data, lanes: merged_lanes};

  assign burst_push = px_take && burst_done;
  assign burst_in = '{
          addr: burst_open_q ? burst_address_q : beat_address,
          len: burst_beats_q,
          rect_end: rect_end,
          job_last: rect_end && job_last_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      open_lanes_q <= '0;
      burst_open_q <= 1'b0;
    end else if (flush_i) begin
      active_q     <= 1'b0;
      open_lanes_q <= '0;
      burst_open_q <= 1'b0;
    end else if (start) begin
      active_q     <= 1'b1;
      open_lanes_q <= '0;
      burst_open_q <= 1'b0;
    end else if (px_take) begin
      active_q     <= !rect_end;
      open_lanes_q <= beat_done ? '0 : merged_lanes;
      burst_open_q <= !burst_done && (burst_open_q || beat_done);
    end
  end

  // reset although every rectangle loads it before use, because the synthesized load also reads
  // the old value and an unknown one then reaches the write address in gate-level simulation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_q <= '0;
    end else if (start) begin
      address_q <= next_address_q;
    end else if (px_take) begin
      address_q <= row_end ? next_row_address
                 : address_q + (narrow_i ? AXI_ADDR_W'(LaneBytes) : AXI_ADDR_W'(2 * LaneBytes));
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      row_address_q <= next_address_q;
      pairs_q       <= next_pairs_q;
      pairs_left_q  <= next_pairs_q;
      rows_left_q   <= next_height_q;
      job_last_q    <= next_last_q;
      burst_beats_q <= '0;
    end else if (px_take) begin
      if (row_end) begin
        row_address_q <= next_row_address;
        pairs_left_q  <= pairs_q;
        rows_left_q   <= rows_left_q - 1'b1;
      end else begin
        pairs_left_q <= pairs_left_q - 1'b1;
      end
      if (!beat_done) begin
        open_data_q <= merged_data;
      end
      if (beat_done) begin
        burst_beats_q <= burst_done ? '0 : burst_beats_q + 1'b1;
      end
      if (beat_done && !burst_open_q) begin
        burst_address_q <= beat_address;
      end
    end
  end

endmodule
