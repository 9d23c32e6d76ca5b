module tcn_ingress_pyramid_checker
  import tcn_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       flush_i,
    input logic                       px_valid_i,
    input logic                       px_ready_o,
    input logic      [1:0][PIX_W-1:0] px_i,
    input logic                       px_first_i,
    input logic                       px_last_i,
    input logic                       py_req_valid_o,
    input logic                       py_req_ready_i,
    input tcn_wreq_t                  py_req_o,
    input logic                       py_dat_valid_o,
    input logic                       py_dat_ready_i,
    input tcn_wdat_t                  py_dat_o,
    input logic                       py_frame_written_o,
    input logic                       py_idle_o,
    input logic                       gate_enable,
    input logic                       gate_open,
    input logic      [4:0]            stage_valid,
    input logic      [1:0]            level_busy,
    input logic      [2:0]            writer_busy,
    input logic                       burst_busy,
    input logic                       in_frame_q,
    input logic                       take,
    input logic                       frame_start,
    input logic                       frame_end,
    input logic                       slot_busy
);

  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned PageShift = $clog2(PAGE_BYTES);
  localparam int unsigned PageBeats = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned OwedW = BURST_LEN_W + 1;

  logic             in_reset;
  logic             checks_off;
  logic [OwedW-1:0] beats_owed_q;
  logic             req_handshake;
  logic             dat_handshake;

  assign in_reset = !rst_ni;
  assign checks_off = !rst_ni || flush_i;
  assign req_handshake = py_req_valid_o && py_req_ready_i;
  assign dat_handshake = py_dat_valid_o && py_dat_ready_i;

  // beats still owed for the burst on the data channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_owed_q <= '0;
    end else if (flush_i) begin
      beats_owed_q <= '0;
    end else if (req_handshake) begin
      beats_owed_q <= OwedW'(py_req_o.len) + 1'b1;
    end else if (dat_handshake && (beats_owed_q != '0)) begin
      beats_owed_q <= beats_owed_q - 1'b1;
    end
  end

  // reset
  reset_outputs_low :
  assert property (@(posedge clk_i) in_reset |-> !py_req_valid_o && !py_dat_valid_o &&
                   !py_frame_written_o);

  // pixel input
  px_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   px_valid_i && !px_ready_o |=> px_valid_i && $stable(
      px_i
  ) && $stable(
      px_first_i
  ) && $stable(
      px_last_i
  ));

  first_outside_frame :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   px_valid_i && px_ready_o && px_first_i |-> !in_frame_q);

  last_matches_size :
  assert property (@(posedge clk_i) disable iff (checks_off) take |-> (px_last_i == frame_end));

  slot_free_at_start :
  assert property (@(posedge clk_i) disable iff (checks_off) frame_start |-> !slot_busy);

  // write requests
  req_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_req_valid_o && !py_req_ready_i |=> py_req_valid_o &&
                   $stable(
      py_req_o
  ));

  req_aligned :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_req_valid_o |-> py_req_o.addr[BeatShift-1:0] == '0);

  req_inside_page :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_req_valid_o |-> (int'(py_req_o.addr[PageShift-1:BeatShift]) +
                                       int'(py_req_o.len)) < PageBeats);

  req_after_burst :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_req_valid_o |-> (beats_owed_q == '0));

  // write data
  dat_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_dat_valid_o && !py_dat_ready_i |=> py_dat_valid_o &&
                   $stable(
      py_dat_o
  ));

  dat_without_gap :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   (beats_owed_q != '0) |-> py_dat_valid_o);

  dat_inside_burst :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_dat_valid_o |-> (beats_owed_q != '0));

  dat_last_on_final_beat :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_dat_valid_o |-> (py_dat_o.last == (beats_owed_q == OwedW'(1))));

  dat_full_strobe_before_last :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_dat_valid_o && !py_dat_o.last |-> (py_dat_o.strb == '1));

  // pixels are 16 bits, so the last beat strobes whole pixels from byte 0
  dat_strobe_packed :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_dat_valid_o |-> py_dat_o.strb[1:0] == 2'b11 &&
                   $onehot(
      {1'b0, py_dat_o.strb} + 1'b1
  ) && ($countones(
      py_dat_o.strb
  ) % 2 == 0));

  // frame completion and idle
  written_single_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_frame_written_o |=> !py_frame_written_o);

  idle_quiet :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   py_idle_o |-> !py_req_valid_o && !py_dat_valid_o && !py_frame_written_o &&
                   (beats_owed_q == '0));

  // clock gate open for every transfer, and closed with nothing offered or in flight
  gate_open_for_pixels :
  assert property (@(posedge clk_i) disable iff (in_reset) px_valid_i && px_ready_o |-> gate_open);

  gate_open_for_requests :
  assert property (@(posedge clk_i) disable iff (in_reset) req_handshake |-> gate_open);

  gate_open_for_data :
  assert property (@(posedge clk_i) disable iff (in_reset) dat_handshake |-> gate_open);

  gate_open_for_flush :
  assert property (@(posedge clk_i) disable iff (in_reset) flush_i |-> gate_open);

  gate_open_for_written :
  assert property (@(posedge clk_i) disable iff (in_reset) py_frame_written_o |-> gate_open);

  // work is taken from the stages, levels and writers rather than from the builder's idle
  gate_open_with_work :
  assert property (@(posedge clk_i) disable iff (in_reset)
                   (stage_valid != '0) || (level_busy != '0) || (writer_busy != '0) || burst_busy
                   |-> gate_open);

  gate_closed_when_idle :
  assert property (@(posedge clk_i) disable iff (in_reset)
                   !px_valid_i && !flush_i && py_idle_o |-> !gate_enable);

endmodule

// verilator lint_off DECLFILENAME
// every writer instance takes its own copy, so this module is kept with the unit checker
module tcn_pyramid_writer_checker
  import tcn_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 32
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            flush_i,
    input logic                            beat_done,
    input logic                            data_fifo_ready,
    input logic                            burst_close,
    input logic                            req_fifo_ready,
    input logic                            req_valid_o,
    input logic [         BURST_LEN_W-1:0] req_len,
    input logic [$clog2(DATA_DEPTH+1)-1:0] data_count,
    input logic                            in_valid_i,
    input logic [             WIDTH_W-1:0] in_col_i,
    input logic                            in_col_last_i
);

  logic [WIDTH_W-1:0] next_col_q;
  logic               row_open_q;

  logic               checks_off;

  assign checks_off = !rst_ni || flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_col_q <= '0;
      row_open_q <= 1'b0;
    end else if (flush_i) begin
      next_col_q <= '0;
      row_open_q <= 1'b0;
    end else if (in_valid_i) begin
      next_col_q <= in_col_last_i ? '0 : in_col_i + 1'b1;
      row_open_q <= !in_col_last_i;
    end
  end

  // the input margin must keep both buffers from overflowing
  data_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off) beat_done |-> data_fifo_ready);

  req_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off) burst_close |-> req_fifo_ready);

  burst_buffered :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   req_valid_o |-> (int'(data_count) > int'(req_len)));

  // pixels of a row arrive in column order
  columns_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   in_valid_i && row_open_q |-> (in_col_i == next_col_q));

  row_starts_at_zero :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   in_valid_i && !row_open_q |-> (in_col_i == '0));

endmodule

bind tcn_ingress_pyramid tcn_ingress_pyramid_checker u_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush_i),
    .px_valid_i        (px_valid_i),
    .px_ready_o        (px_ready_o),
    .px_i              (px_i),
    .px_first_i        (px_first_i),
    .px_last_i         (px_last_i),
    .py_req_valid_o    (py_req_valid_o),
    .py_req_ready_i    (py_req_ready_i),
    .py_req_o          (py_req_o),
    .py_dat_valid_o    (py_dat_valid_o),
    .py_dat_ready_i    (py_dat_ready_i),
    .py_dat_o          (py_dat_o),
    .py_frame_written_o(py_frame_written_o),
    .py_idle_o         (py_idle_o),
    .gate_enable       (gate_enable),
    .gate_open         (u_gate.en_latched),
    .stage_valid       ({valid_s1, valid_s2, valid_s3, valid_s4, valid_s5}),
    .level_busy        ({u_level_g3.busy_o, u_level_g2.busy_o}),
    .writer_busy       (writer_busy),
    .burst_busy        (state_q != ArbIdle),
    .in_frame_q        (in_frame_q),
    .take              (take),
    .frame_start       (frame_start),
    .frame_end         ((col_now == last_col_now) && (row_now == last_row_now)),
    .slot_busy         (slot_busy_q[alloc_slot_q])
);

bind tcn_pyramid_writer tcn_pyramid_writer_checker #(
    .DATA_DEPTH(DATA_DEPTH)
) u_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_i        (flush_i),
    .beat_done      (beat_done),
    .data_fifo_ready(data_fifo_ready),
    .burst_close    (burst_close),
    .req_fifo_ready (req_fifo_ready),
    .req_valid_o    (req_valid_o),
    .req_len        (req_o.len),
    .data_count     (data_count),
    .in_valid_i     (in_valid_i),
    .in_col_i       (in_col_i),
    .in_col_last_i  (in_col_last_i)
);
