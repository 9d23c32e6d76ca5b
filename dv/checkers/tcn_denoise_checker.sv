module tcn_denoise_checker
  import tcn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic jc_all_flush_i,
    input logic enable_q,
    input logic job_start,

    input logic         mg_dn_px_valid_i,
    input logic         dn_mg_px_ready_o,
    input tcn_px_beat_t mg_dn_px_i,
    input logic         dn_ow_rect_valid_o,
    input logic         ow_dn_rect_ready_i,
    input tcn_rect_t    dn_ow_rect_o,
    input logic         dn_ow_px_valid_o,
    input logic         ow_dn_px_ready_i,
    input tcn_px_beat_t dn_ow_px_o,

    input logic       fill_active_q,
    input logic [1:0] filled_q,
    input logic       scan_active,
    input logic       px_take,
    input logic       body_end,
    input logic       carry_rows,
    input logic       carry_busy,
    input logic       out_push,
    input logic [5:0] out_count,
    input logic [5:0] in_flight_q,

    // every register the unit loads, so a bypassed job can be seen to leave them alone
    input logic [$bits(tcn_desc_t)-1:0] settings,
    input logic [                127:0] state
);

  localparam int unsigned OutDepth = 32;
  localparam int unsigned MaxRectWidth = 40;
  localparam int unsigned MaxRectHeight = 36;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || jc_all_flush_i);

  // output channels hold until taken
  a_rect_hold :
  assert property (dn_ow_rect_valid_o && !ow_dn_rect_ready_i |=> dn_ow_rect_valid_o && $stable(
      dn_ow_rect_o
  ));
  a_px_hold :
  assert property (dn_ow_px_valid_o && !ow_dn_px_ready_i |=> dn_ow_px_valid_o && $stable(
      dn_ow_px_o
  ));

  // rectangles the writer accepts
  a_rect_shape :
  assert property (enable_q && dn_ow_rect_valid_o |->
                   dn_ow_rect_o.width <= RECT_DIM_W'(MaxRectWidth)
                   && dn_ow_rect_o.height <= RECT_DIM_W'(MaxRectHeight)
                   && dn_ow_rect_o.x[2:0] == '0 && dn_ow_rect_o.width != '0
                   && dn_ow_rect_o.height != '0);

  // two buffers between intake and scan
  a_buffers :
  assert property (32'(fill_active_q) + 32'(filled_q) + 32'(scan_active) <= 2);

  // the merge's last beat matches the tile size
  a_tile_last :
  assert property (enable_q && px_take |-> mg_dn_px_i.last == body_end);

  // bottom rows overwrite the row carry only after its replay
  a_carry_order :
  assert property (px_take && carry_rows |-> !carry_busy);

  // reads are issued only against free output space
  a_out_space :
  assert property (out_push |-> out_count < 6'(OutDepth));
  a_in_flight :
  assert property (out_push |-> in_flight_q != '0);

  // a job without DENOISE changes no register of the unit
  a_bypass_quiet :
  assert property (!enable_q && !job_start |=> $stable(settings) && $stable(state));

  // the merge keeps its own pixel channel stable
  a_px_in_hold :
  assert property (mg_dn_px_valid_i && !dn_mg_px_ready_o |=> mg_dn_px_valid_i);

endmodule

bind tcn_denoise tcn_denoise_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .jc_all_flush_i(jc_all_flush_i),
    .enable_q(enable_q),
    .job_start(job_start),
    .mg_dn_px_valid_i(mg_dn_px_valid_i),
    .dn_mg_px_ready_o(dn_mg_px_ready_o),
    .mg_dn_px_i(mg_dn_px_i),
    .dn_ow_rect_valid_o(dn_ow_rect_valid_o),
    .ow_dn_rect_ready_i(ow_dn_rect_ready_i),
    .dn_ow_rect_o(dn_ow_rect_o),
    .dn_ow_px_valid_o(dn_ow_px_valid_o),
    .ow_dn_px_ready_i(ow_dn_px_ready_i),
    .dn_ow_px_o(dn_ow_px_o),
    .fill_active_q(fill_active_q),
    .filled_q(filled_q),
    .scan_active(scan_active),
    .px_take(px_take),
    .body_end(body_end),
    .carry_rows(carry_rows),
    .carry_busy(carry_busy),
    .out_push(out_push),
    .out_count(out_count),
    .in_flight_q(in_flight_q),
    .settings($bits(
        tcn_desc_t
    )'({
      frame_width_q, frame_height_q, threshold_q, strength_q, noise_a_q, noise_b_q
    })),
    .state(128'({
      fill_buffer_q,
      fill_carry_q,
      scan_buffer_q,
      scan_carry_q,
      pair_q,
      row_q,
      column_q,
      g_lanes[0].u_filter.value_o,
      g_lanes[1].u_filter.value_o,
      u_window.centre_o[0],
      out_head.px[0][5:0]
    }))
);
