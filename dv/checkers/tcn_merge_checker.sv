module tcn_merge_checker
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               gate_open_i,
    input logic                                               jc_all_flush_i,
    input logic          [       FRAME_W-1:0]                 ref_index,
    input logic                                               tf_mg_tile_valid_i,
    input logic                                               mg_tf_tile_ready_o,
    input tcn_tile_t                                          tf_mg_tile_i,
    input logic                                               tf_mg_win_valid_i,
    input logic                                               mg_tf_win_ready_o,
    input tcn_win_beat_t                                      tf_mg_win_i,
    input logic                                               mg_dn_rect_valid_o,
    input logic                                               dn_mg_rect_ready_i,
    input tcn_rect_t                                          mg_dn_rect_o,
    input logic                                               mg_dn_px_valid_o,
    input logic                                               dn_mg_px_ready_i,
    input tcn_px_beat_t                                       mg_dn_px_o,
    input logic                                               mg_ow_stats_valid_o,
    input logic                                               ow_mg_stats_ready_i,
    input tcn_stats_t                                         mg_ow_stats_o,
    input logic                                               mg_jc_idle_o,
    input logic          [         LANES-1:0]                 lane_valid,
    input logic          [         LANES-1:0][  WEIGHT_W-1:0] alt_weight,
    input tcn_contrib_t  [         LANES-1:0]                 contrib,
    input logic                                               done_valid,
    input logic                                               window_accept,
    input logic                                               window_end,
    input logic                                               window_ref,
    input logic          [       COUNT_W-1:0]                 window_index,
    input logic                                               acc_valid_a2,
    input logic                                               acc_first_pass_a2,
    input logic                                               acc_half_a2,
    input logic          [    ACC_ADDR_W-1:0]                 acc_addr_a2,
    input tcn_acc_word_t                                      acc_previous,
    input logic                                               acc_valid_a3,
    input logic                                               acc_half_a3,
    input logic          [    ACC_ADDR_W-1:0]                 acc_addr_a3,
    input tcn_acc_word_t                                      acc_data_a3,
    input logic                                               acc_rmw_read,
    input logic                                               acc_half_in,
    input logic                                               drain_read,
    input logic                                               drain_half,
    input logic          [    ACC_ADDR_W-1:0]                 drain_next_addr,
    input logic                                               drain_reading,
    input logic          [        HALVES-1:0]                 drain_pending,
    input logic                                               out_fifo_push,
    input logic                                               out_fifo_ready,
    input logic          [         LANES-1:0]                 norm_valid,
    input logic                                               pass_read,
    input logic          [        PASS_W-1:0]                 pass_index,
    input logic          [      TILE_Y_W-1:0]                 pass_row,
    input logic          [   TILE_PAIR_W-1:0]                 pass_pair,
    input logic          [               1:0]                 window_pop,
    input logic                                               window_push,
    input logic          [WINDOW_COUNT_W-1:0]                 window_kept,
    input logic                                               fetch,
    input logic          [        PASS_W-1:0]                 fetch_pass,
    input logic          [      TILE_Y_W-1:0]                 fetch_row,
    input logic          [  WORD_INDEX_W-1:0]                 fetch_word,
    input logic          [      TAP_ROWS-1:0][ROW_BANK_W-1:0] fetch_bank
);

  logic active;

  assign active = rst_ni && !jc_all_flush_i;

  // weights stay within 0 to 1
  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    assert property (@(posedge clk_i) disable iff (!active)
                     lane_valid[l] |-> alt_weight[l] <= WEIGHT_W'(WEIGHT_ONE))
    else $error("alternate weight %0d above one", alt_weight[l]);

    assert property (@(posedge clk_i) disable iff (!active)
                     lane_valid[l] |-> contrib[l].wsum <= WSUM_W'(2 * WEIGHT_ONE))
    else $error("contribution weight above two");

    assert property (@(posedge clk_i) disable iff (!active) lane_valid[l] == done_valid)
    else $error("lane %0d out of step with its item", l);

    assert property (@(posedge clk_i) disable iff (!active) norm_valid[l] == norm_valid[0])
    else $error("normalizer lanes out of step");
  end

  // window channel
  logic [FRAME_W-1:0] expected_frame;

  always_comb begin
    expected_frame = ref_index;
    if (!window_ref) begin
      expected_frame = alt_frame(PASS_W'(window_index - 1'b1), ref_index);
    end
  end

  assert property (@(posedge clk_i) disable iff (!active)
                   window_accept |-> (tf_mg_win_i.last == window_end))
  else $error("window last flag not on beat %0d", WIN_BEATS);

  assert property (@(posedge clk_i) disable iff (!active)
                   window_accept |-> (tf_mg_win_i.frame == expected_frame))
  else $error("window of frame %0d where frame %0d was due", tf_mg_win_i.frame, expected_frame);

  // handshakes
  assert property (@(posedge clk_i) disable iff (!active)
                   tf_mg_tile_valid_i && !mg_tf_tile_ready_o |=>
                   tf_mg_tile_valid_i && $stable(
      tf_mg_tile_i
  ))
  else $error("tile header changed while waiting");

  assert property (@(posedge clk_i) disable iff (!active)
                   tf_mg_win_valid_i && !mg_tf_win_ready_o |=>
                   tf_mg_win_valid_i && $stable(
      tf_mg_win_i
  ))
  else $error("window beat changed while waiting");

  assert property (@(posedge clk_i) disable iff (!active)
                   mg_dn_rect_valid_o && !dn_mg_rect_ready_i |=>
                   mg_dn_rect_valid_o && $stable(
      mg_dn_rect_o
  ))
  else $error("rectangle changed while waiting");

  assert property (@(posedge clk_i) disable iff (!active)
                   mg_dn_px_valid_o && !dn_mg_px_ready_i |=>
                   mg_dn_px_valid_o && $stable(
      mg_dn_px_o
  ))
  else $error("pixel beat changed while waiting");

  assert property (@(posedge clk_i) disable iff (!active)
                   mg_ow_stats_valid_o && !ow_mg_stats_ready_i |=>
                   mg_ow_stats_valid_o && $stable(
      mg_ow_stats_o
  ))
  else $error("statistics record changed while waiting");

  assert property (@(posedge clk_i) disable iff (!active)
                   mg_jc_idle_o |-> !mg_dn_px_valid_o && !mg_dn_rect_valid_o && !mg_ow_stats_valid_o)
  else $error("idle with output pending");

  // statistics follow their rectangle
  int rects_sent;
  int stats_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rects_sent <= 0;
      stats_sent <= 0;
    end else if (jc_all_flush_i) begin
      rects_sent <= 0;
      stats_sent <= 0;
    end else begin
      if (mg_dn_rect_valid_o && dn_mg_rect_ready_i) rects_sent <= rects_sent + 1;
      if (mg_ow_stats_valid_o && ow_mg_stats_ready_i) stats_sent <= stats_sent + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!active)
                   mg_ow_stats_valid_o |-> stats_sent < rects_sent)
  else $error("statistics record ahead of its rectangle");

  // shadow copy of the accumulator gives what every read must return
  tcn_acc_word_t shadow[HALVES][ACC_DEPTH];
  tcn_acc_word_t expected_previous;

  always_ff @(posedge clk_i) begin
    if (acc_valid_a3) begin
      shadow[acc_half_a3][acc_addr_a3] <= acc_data_a3;
    end
  end

  always_comb begin
    expected_previous = shadow[acc_half_a2][acc_addr_a2];
    if (acc_valid_a3 && (acc_half_a3 == acc_half_a2) && (acc_addr_a3 == acc_addr_a2)) begin
      expected_previous = acc_data_a3;
    end
  end

  assert property (@(posedge clk_i) disable iff (!active)
                   acc_valid_a2 && !acc_first_pass_a2 |-> acc_previous == expected_previous)
  else
    $error(
        "accumulator read of half %0d word %0d missed a pending write", acc_half_a2, acc_addr_a2
    );

  assert property (@(posedge clk_i) disable iff (!active)
                   !(acc_rmw_read && drain_read && (acc_half_in == drain_half)))
  else $error("drain and accumulation read the same half");

  // a write into a half that still drains must follow the drain reads
  assert property (@(posedge clk_i) disable iff (!active)
                   acc_valid_a3 && drain_pending[acc_half_a3] |->
                   drain_reading && (drain_half == acc_half_a3) && (acc_addr_a3 < drain_next_addr))
  else $error("accumulator write overtook the drain");

  // the three tap rows of a fetch read three different banks
  assert property (@(posedge clk_i) disable iff (!active)
                   fetch |-> (fetch_bank[0] != fetch_bank[1]) && (fetch_bank[0] != fetch_bank[2]) &&
                   (fetch_bank[1] != fetch_bank[2]))
  else $error("window fetch reads one bank twice");

  assert property (@(posedge clk_i) disable iff (!active)
                   window_push |-> window_kept < WINDOW_FIFO_DEPTH)
  else $error("window word queue overflow");

  // the two words a pair reads are the ones holding its pass, row and pairs
  typedef struct packed {
    logic [PASS_W-1:0] pass;
    logic [TILE_Y_W-1:0] row;
    logic [WORD_INDEX_W-1:0] word;
  } word_tag_t;

  word_tag_t fetched_tags[$];

  always @(posedge clk_i) begin
    if (!active) begin
      fetched_tags.delete();
    end else begin
      if (pass_read) begin
        if (fetched_tags.size() < 2) begin
          $error("pass reads the window with %0d words fetched", fetched_tags.size());
        end else if ((fetched_tags[0].pass != pass_index) || (fetched_tags[0].row != pass_row) ||
                     (fetched_tags[0].word != WORD_INDEX_W'(pass_pair >> PAIR_OFFSET_W)) ||
                     (fetched_tags[1].pass != pass_index) || (fetched_tags[1].row != pass_row) ||
                     (fetched_tags[1].word != fetched_tags[0].word + 1'b1)) begin
          $error("pass %0d row %0d pair %0d reads words %p", pass_index, pass_row, pass_pair,
                 fetched_tags[0:1]);
        end
      end
      for (int i = 0; i < int'(window_pop); i++) begin
        if (fetched_tags.size() != 0) void'(fetched_tags.pop_front());
      end
      if (fetch) begin
        fetched_tags.push_back('{pass: fetch_pass, row: fetch_row, word: fetch_word});
      end
    end
  end

  // output FIFO never overflows
  assert property (@(posedge clk_i) disable iff (!active) out_fifo_push |-> out_fifo_ready)
  else $error("output FIFO overflow");

  // clock gate open for every transfer
  assert property (@(posedge clk_i) disable iff (!rst_ni) tf_mg_tile_valid_i |-> gate_open_i)
  else $error("tile header offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tf_mg_win_valid_i |-> gate_open_i)
  else $error("window beat offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mg_dn_rect_valid_o && dn_mg_rect_ready_i |-> gate_open_i)
  else $error("rectangle taken while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mg_dn_px_valid_o && dn_mg_px_ready_i |-> gate_open_i)
  else $error("pixels taken while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mg_ow_stats_valid_o && ow_mg_stats_ready_i |-> gate_open_i)
  else $error("statistics taken while the clock gate is closed");

endmodule

bind tcn_merge tcn_merge_checker u_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .gate_open_i        (u_gate.en_latched),
    .jc_all_flush_i     (jc_all_flush_i),
    .ref_index          (desc_q.ref_index),
    .tf_mg_tile_valid_i (tf_mg_tile_valid_i),
    .mg_tf_tile_ready_o (mg_tf_tile_ready_o),
    .tf_mg_tile_i       (tf_mg_tile_i),
    .tf_mg_win_valid_i  (tf_mg_win_valid_i),
    .mg_tf_win_ready_o  (mg_tf_win_ready_o),
    .tf_mg_win_i        (tf_mg_win_i),
    .mg_dn_rect_valid_o (mg_dn_rect_valid_o),
    .dn_mg_rect_ready_i (dn_mg_rect_ready_i),
    .mg_dn_rect_o       (mg_dn_rect_o),
    .mg_dn_px_valid_o   (mg_dn_px_valid_o),
    .dn_mg_px_ready_i   (dn_mg_px_ready_i),
    .mg_dn_px_o         (mg_dn_px_o),
    .mg_ow_stats_valid_o(mg_ow_stats_valid_o),
    .ow_mg_stats_ready_i(ow_mg_stats_ready_i),
    .mg_ow_stats_o      (mg_ow_stats_o),
    .mg_jc_idle_o       (mg_jc_idle_o),
    .lane_valid         (lane_valid),
    .alt_weight         (alt_weight),
    .contrib            (contrib),
    .done_valid         (done_valid),
    .window_accept      (u_window.accept),
    .window_end         (u_window.window_end),
    .window_ref         (u_window.loading_ref),
    .window_index       (u_window.window_q),
    .acc_valid_a2       (u_accum.valid_a2),
    .acc_first_pass_a2  (u_accum.item_a2.first_pass),
    .acc_half_a2        (u_accum.item_a2.half),
    .acc_addr_a2        (u_accum.item_a2.addr),
    .acc_previous       (u_accum.previous),
    .acc_valid_a3       (u_accum.valid_a3),
    .acc_half_a3        (u_accum.write_a3.half),
    .acc_addr_a3        (u_accum.write_a3.addr),
    .acc_data_a3        (u_accum.write_a3.data),
    .acc_rmw_read       (done_valid && !done_item.first_pass),
    .acc_half_in        (done_item.half),
    .drain_read         (drain_read),
    .drain_half         (drain_half),
    .drain_next_addr    (drain_next_addr),
    .drain_reading      (drain_reading),
    .drain_pending      (drain_pending),
    .out_fifo_push      (u_drain.fifo_push),
    .out_fifo_ready     (u_drain.fifo_ready),
    .norm_valid         (u_drain.norm_valid),
    .pass_read          (read),
    .pass_index         (issue_item.pass),
    .pass_row           (issue_item.addr[ACC_ADDR_W-1-:TILE_Y_W]),
    .pass_pair          (issue_item.addr[TILE_PAIR_W-1:0]),
    .window_pop         (u_window.pop),
    .window_push        (u_window.fetch_q),
    .window_kept        (u_window.kept),
    .fetch              (u_window.fetch),
    .fetch_pass         (u_window.fetch_pass_q),
    .fetch_row          (u_window.fetch_row_q),
    .fetch_word         (u_window.fetch_word_q),
    .fetch_bank         (u_window.tap_bank)
);
