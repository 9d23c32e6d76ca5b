module tcn_ltm_luma_checker
  import tcn_pkg::BURST_LEN_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_pkg::PAGE_BYTES;
  import tcn_ltm_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   flush_i,
    input logic                   pass_start_i,
    input logic                   done_o,
    input logic                   in_valid_i,
    input logic                   in_ready_o,
    // only the position and row fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input tcn_ltm_rd_beat_t       in_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   pyramid_valid_o,
    input logic                   pyramid_ready_i,
    input tcn_ltm_g0_t            pyramid_g0_o,
    input logic                   apply_valid_o,
    input logic                   apply_ready_i,
    input tcn_ltm_quad_t          apply_quad_o,
    input logic                   wr_beat_valid_o,
    input logic                   wr_beat_ready_i,
    input tcn_ltm_wbeat_t         wr_beat_o,
    input logic                   wr_burst_valid_o,
    input logic                   wr_burst_ready_i,
    input tcn_ltm_wburst_t        wr_burst_o,
    input logic                   gate_enable,
    input logic                   start,
    input logic                   active_q,
    input logic                   side_q,
    input logic                   to_pyramid_q,
    input logic                   to_apply_q,
    input logic                   hist_q,
    input logic                   quads_done_q,
    input logic             [1:0] bank_full_q,
    input logic                   bottom_pop,
    input logic                   release_bank_index,
    input logic                   pair_valid_q,
    input logic             [1:0] pair_slot_q,
    input logic             [2:0] pair_count_q,
    input logic             [3:0] reserved_q,
    input logic                   g0_head_valid,
    input logic                   waiting_valid,
    input logic                   queue_pop
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned PageShift = $clog2(PAGE_BYTES);
  localparam int unsigned PageBeats = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned AheadW = 6;

  logic              in_reset;
  logic              checks_off;
  logic              beat_take;
  logic              burst_take;
  logic [AheadW-1:0] beats_ahead_q;
  logic [AheadW-1:0] beats_ahead;
  logic [  QX_W-1:0] next_x_q;
  logic [  QY_W-1:0] next_y_q;
  logic              done_seen_q;

  assign in_reset    = !rst_ni;
  assign checks_off  = !rst_ni || flush_i;
  assign beat_take   = wr_beat_valid_o && wr_beat_ready_i;
  assign burst_take  = wr_burst_valid_o && wr_burst_ready_i;
  assign beats_ahead = beats_ahead_q + AheadW'(beat_take);

  // record beats pushed and not yet claimed by a burst command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_ahead_q <= '0;
    end else if (flush_i) begin
      beats_ahead_q <= '0;
    end else begin
      beats_ahead_q <= beats_ahead - (burst_take ? AheadW'(wr_burst_o.len) + 1'b1 : '0);
    end
  end

  // expected position of the next quad to leave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_x_q    <= '0;
      next_y_q    <= '0;
      done_seen_q <= 1'b0;
    end else if (flush_i || start) begin
      next_x_q    <= '0;
      next_y_q    <= '0;
      done_seen_q <= 1'b0;
    end else begin
      if (queue_pop) begin
        next_x_q <= pyramid_g0_o.x_last ? '0 : pyramid_g0_o.x + 1'b1;
        if (pyramid_g0_o.x_last) begin
          next_y_q <= pyramid_g0_o.y + 1'b1;
        end
      end
      if (done_o) begin
        done_seen_q <= 1'b1;
      end
    end
  end

  // reset
  reset_outputs_low :
  assert property (@(posedge clk_i) in_reset |-> !in_ready_o && !pyramid_valid_o &&
                   !apply_valid_o && !wr_beat_valid_o && !wr_burst_valid_o && !done_o);

  // intake
  ready_only_in_pass :
  assert property (@(posedge clk_i) disable iff (checks_off) in_ready_o |-> active_q);

  row_follows_stream_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   in_valid_i && in_ready_o |-> (in_beat_i.bottom == side_q));

  bottom_reads_full_bank :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   bottom_pop |-> bank_full_q[release_bank_index]);

  pair_slot_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   pair_valid_q |-> ({1'b0, pair_slot_q} < pair_count_q));

  // queues
  credit_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off) 32'(reserved_q) <= QueueDepth);

  g0_not_ahead_of_quad :
  assert property (@(posedge clk_i) disable iff (checks_off) g0_head_valid |-> waiting_valid);

  quads_in_raster_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   queue_pop |-> (pyramid_g0_o.x == next_x_q) && (pyramid_g0_o.y == next_y_q));

  // outputs
  pyramid_only_when_used :
  assert property (@(posedge clk_i) disable iff (checks_off) pyramid_valid_o |-> to_pyramid_q);

  apply_only_when_used :
  assert property (@(posedge clk_i) disable iff (checks_off) apply_valid_o |-> to_apply_q);

  pyramid_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   pyramid_valid_o && !pyramid_ready_i |=> pyramid_valid_o && $stable(
      pyramid_g0_o
  ));

  apply_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   apply_valid_o && !apply_ready_i |=> apply_valid_o && $stable(
      apply_quad_o
  ));

  consumers_see_one_quad :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   pyramid_valid_o && apply_valid_o |-> (pyramid_g0_o.g0 == apply_quad_o.g0) &&
                   (pyramid_g0_o.x == apply_quad_o.x) && (pyramid_g0_o.y == apply_quad_o.y));

  // histogram record
  record_only_with_hist :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   wr_beat_valid_o || wr_burst_valid_o |-> hist_q);

  beat_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable(
      wr_beat_o
  ));

  burst_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   wr_burst_valid_o && !wr_burst_ready_i |=> wr_burst_valid_o && $stable(
      wr_burst_o
  ));

  burst_after_its_beats :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   burst_take |-> (32'(beats_ahead) >= 32'(wr_burst_o.len) + 1));

  burst_aligned :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   wr_burst_valid_o |-> (wr_burst_o.addr[BeatShift-1:0] == '0));

  burst_inside_page :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   wr_burst_valid_o |-> (32'(wr_burst_o.addr[PageShift-1:BeatShift]) +
                                         32'(wr_burst_o.len)) < PageBeats);

  // completion, pulsed from a flop in the cycle after the last active one
  done_in_pass :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   done_o |-> $past(active_q && quads_done_q) && !active_q && !done_seen_q);

  done_single_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off) done_o |=> !done_o);

  idle_after_done :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   done_o |=> !in_ready_o && !pyramid_valid_o && !apply_valid_o &&
                   !wr_beat_valid_o && !wr_burst_valid_o);

  // clock gate
  gate_open_for_transfers :
  assert property (@(posedge clk_i) disable iff (in_reset)
                   in_ready_o || pyramid_valid_o || apply_valid_o || wr_beat_valid_o ||
                   wr_burst_valid_o || flush_i || pass_start_i |-> gate_enable);

endmodule
