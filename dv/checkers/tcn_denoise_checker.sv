module tcn_denoise_checker
  import tcn_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               jc_all_flush_i,
    input logic               enable_q,
    input logic               job_start,
    input logic [WIDTH_W-1:0] frame_width_q,

    input logic         mg_dn_px_valid_i,
    input logic         dn_mg_px_ready_o,
    input tcn_px_beat_t mg_dn_px_i,
    input logic         dn_ow_rect_valid_o,
    input logic         ow_dn_rect_ready_i,
    input tcn_rect_t    dn_ow_rect_o,
    input logic         dn_ow_px_valid_o,
    input logic         ow_dn_px_ready_i,
    input tcn_px_beat_t dn_ow_px_o,

    // merge pixel taken from the input buffer, and the last one of the streamed tile
    input logic seq_px_take,
    input logic seq_px_last,
    input logic tile_end,

    // row carry macro groups, the own word of each row and then the three shared words
    input logic [10:0] row_read,
    input logic [10:0] row_write,
    input logic [10:0] row_request_q,
    input logic [10:0] row_port_write_q,

    // output buffering
    input logic       out_push,
    input logic [4:0] out_count,
    input logic [4:0] in_flight_q,

    // every register the unit loads, so a bypassed job can be seen to leave them alone
    input logic [$bits(tcn_desc_t)-1:0] settings,
    input logic [                127:0] state
);

  localparam int unsigned OutDepth = 16;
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

  // rectangles in raster order, each starting where the previous one ended
  logic                rect_take;
  logic [ WIDTH_W-1:0] next_x_q;
  logic [HEIGHT_W-1:0] next_y_q;
  logic [HEIGHT_W-1:0] row_end_q;

  assign rect_take = enable_q && dn_ow_rect_valid_o && ow_dn_rect_ready_i;

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      next_x_q  <= '0;
      next_y_q  <= '0;
      row_end_q <= '0;
    end else if (rect_take) begin
      if (WIDTH_W'(dn_ow_rect_o.x + WIDTH_W'(dn_ow_rect_o.width)) == frame_width_q) begin
        next_x_q <= '0;
        next_y_q <= HEIGHT_W'(dn_ow_rect_o.y + HEIGHT_W'(dn_ow_rect_o.height));
      end else begin
        next_x_q <= WIDTH_W'(dn_ow_rect_o.x + WIDTH_W'(dn_ow_rect_o.width));
      end
      row_end_q <= HEIGHT_W'(dn_ow_rect_o.y + HEIGHT_W'(dn_ow_rect_o.height));
    end
  end

  a_rect_order :
  assert property (rect_take |-> dn_ow_rect_o.x == next_x_q && dn_ow_rect_o.y == next_y_q);
  a_rect_rows :
  assert property (rect_take && dn_ow_rect_o.x != '0 |->
                   HEIGHT_W'(dn_ow_rect_o.y + HEIGHT_W'(dn_ow_rect_o.height)) == row_end_q);

  // beats per rectangle, with last on its final beat
  int unsigned areas   [$];
  int unsigned beats;
  logic        px_take;

  assign px_take = enable_q && dn_ow_px_valid_o && ow_dn_px_ready_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      areas.delete();
      beats <= 0;
    end else if (jc_all_flush_i || job_start) begin
      areas.delete();
      beats <= 0;
    end else begin
      if (rect_take) begin
        areas.push_back(int'(dn_ow_rect_o.width) * int'(dn_ow_rect_o.height) / 2);
      end
      if (px_take) begin
        if (areas.size() == 0) begin
          $error("denoiser pixel before its rectangle");
        end else if (dn_ow_px_o.last) begin
          if (beats + 1 != areas[0]) begin
            $error("denoiser rectangle of %0d beats ended after %0d", areas[0], beats + 1);
          end
          void'(areas.pop_front());
          beats <= 0;
        end else begin
          if (beats + 1 >= areas[0]) begin
            $error("denoiser rectangle of %0d beats has no last flag", areas[0]);
          end
          beats <= beats + 1;
        end
      end
    end
  end

  // the merge's last beat matches the tile size
  a_tile_last :
  assert property (enable_q && seq_px_take |-> seq_px_last == tile_end);

  // a row carry macro group is never read and written in one cycle
  a_row_carry_port :
  assert property ((row_read & row_write) == '0);

  // every read and write reaches its group's port in the next cycle
  a_row_carry_request :
  assert property (!job_start |=> (row_request_q & ~row_port_write_q) == $past(
      row_read
  ) && (row_request_q & row_port_write_q) == $past(
      row_write
  ));

  // emitting slots issue only against free output space
  a_out_space :
  assert property (out_push |-> out_count < 5'(OutDepth));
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
    .frame_width_q(frame_width_q),
    .mg_dn_px_valid_i(mg_dn_px_valid_i),
    .dn_mg_px_ready_o(dn_mg_px_ready_o),
    .mg_dn_px_i(mg_dn_px_i),
    .dn_ow_rect_valid_o(dn_ow_rect_valid_o),
    .ow_dn_rect_ready_i(ow_dn_rect_ready_i),
    .dn_ow_rect_o(dn_ow_rect_o),
    .dn_ow_px_valid_o(dn_ow_px_valid_o),
    .ow_dn_px_ready_i(ow_dn_px_ready_i),
    .dn_ow_px_o(dn_ow_px_o),
    .seq_px_take(in_valid && px_ready),
    .seq_px_last(in_px.last),
    .tile_end((u_seq.row_q == u_seq.geometry_q.row_input_last)
              && (u_seq.pair_q == u_seq.geometry_q.pair_input_last)),
    .row_read({
      u_store.g_shared_words[2].read,
      u_store.g_shared_words[1].read,
      u_store.g_shared_words[0].read,
      u_store.g_own_words[7].read,
      u_store.g_own_words[6].read,
      u_store.g_own_words[5].read,
      u_store.g_own_words[4].read,
      u_store.g_own_words[3].read,
      u_store.g_own_words[2].read,
      u_store.g_own_words[1].read,
      u_store.g_own_words[0].read
    }),
    .row_write({
      u_store.g_shared_words[2].write,
      u_store.g_shared_words[1].write,
      u_store.g_shared_words[0].write,
      u_store.g_own_words[7].write,
      u_store.g_own_words[6].write,
      u_store.g_own_words[5].write,
      u_store.g_own_words[4].write,
      u_store.g_own_words[3].write,
      u_store.g_own_words[2].write,
      u_store.g_own_words[1].write,
      u_store.g_own_words[0].write
    }),
    .row_request_q({
      u_store.g_shared_words[2].request_q,
      u_store.g_shared_words[1].request_q,
      u_store.g_shared_words[0].request_q,
      u_store.g_own_words[7].request_q,
      u_store.g_own_words[6].request_q,
      u_store.g_own_words[5].request_q,
      u_store.g_own_words[4].request_q,
      u_store.g_own_words[3].request_q,
      u_store.g_own_words[2].request_q,
      u_store.g_own_words[1].request_q,
      u_store.g_own_words[0].request_q
    }),
    .row_port_write_q({
      u_store.g_shared_words[2].write_q,
      u_store.g_shared_words[1].write_q,
      u_store.g_shared_words[0].write_q,
      u_store.g_own_words[7].write_q,
      u_store.g_own_words[6].write_q,
      u_store.g_own_words[5].write_q,
      u_store.g_own_words[4].write_q,
      u_store.g_own_words[3].write_q,
      u_store.g_own_words[2].write_q,
      u_store.g_own_words[1].write_q,
      u_store.g_own_words[0].write_q
    }),
    .out_push(out_push),
    .out_count(out_count),
    .in_flight_q(in_flight_q),
    .settings($bits(
        tcn_desc_t
    )'({
      frame_width_q, frame_height_q, h_q, strength_q, noise_a_q, noise_b_q
    })),
    .state(128'({
      u_seq.active_q,
      u_seq.next_valid_q,
      u_seq.row_q,
      u_seq.pair_q,
      u_window.values_q[2][2],
      u_window.lower_q[0],
      u_threshold.valid_q,
      g_lanes[0].u_filter.value_q,
      g_lanes[1].u_filter.value_q,
      in_flight_q
    }))
);

module tcn_dn_seq_checker
  import tcn_dn_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         clear_i,
    input logic         issue_i,
    input tcn_dn_slot_t slot_i
);

  localparam int unsigned CountW = 16;

  // every emitted pair is a center whose threshold was found exactly once in its rectangle
  logic [CountW-1:0] centers_q;
  logic [CountW-1:0] emits_q;
  logic [CountW-1:0] centers_next;
  logic [CountW-1:0] emits_next;

  assign centers_next = centers_q + CountW'(issue_i && slot_i.center_next);
  assign emits_next   = emits_q + CountW'(issue_i && slot_i.emit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centers_q <= '0;
      emits_q   <= '0;
    end else if (clear_i || (issue_i && slot_i.last)) begin
      centers_q <= '0;
      emits_q   <= '0;
    end else if (issue_i) begin
      centers_q <= centers_next;
      emits_q   <= emits_next;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   issue_i && slot_i.last |-> centers_next == emits_next)
  else $error("rectangle found %0d thresholds for %0d emitted pairs", centers_next, emits_next);

endmodule

bind tcn_dn_seq tcn_dn_seq_checker u_seq_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .issue_i(issue_o),
    .slot_i (slot_o)
);

module tcn_dn_ram_checker #(
    parameter int unsigned AddrW = 5
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             read_q,
    input logic             write_q,
    input logic [AddrW-1:0] read_address_q,
    input logic [AddrW-1:0] write_address_q
);

  // a word is never read and written in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(read_q && write_q && (read_address_q == write_address_q)))
  else $error("word %0d read and written in one cycle", read_address_q);

endmodule

bind tcn_dn_ram tcn_dn_ram_checker #(
    .AddrW(AddrW)
) u_ram_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .read_q         (read_q),
    .write_q        (write_q),
    .read_address_q (read_address_q),
    .write_address_q(write_address_q)
);
