module tcn_ltm_recon_checker
  import tcn_pkg::BEAT_BYTES;
  import tcn_pkg::PAGE_BYTES;
  import tcn_ltm_pkg::*;
  import tcn_ltm_recon_pkg::*;
(
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic                                                   flush_i,
    input logic                                                   pass_start_i,
    input tcn_ltm_pass_t                                          pass_i,
    input logic                                                   done_o,
    input logic                                                   fine_valid_i,
    input tcn_ltm_rd_beat_t                                       fine_beat_i,
    input logic                                                   fine_ready_o,
    input logic                                                   coarse_valid_i,
    input tcn_ltm_rd_beat_t                                       coarse_beat_i,
    input logic                                                   coarse_ready_o,
    input logic                                                   coarse_e_valid_i,
    input tcn_ltm_rd_beat_t                                       coarse_e_beat_i,
    input logic                                                   coarse_e_ready_o,
    input logic                                                   wr_beat_valid_o,
    input logic                                                   wr_beat_ready_i,
    input tcn_ltm_wbeat_t                                         wr_beat_o,
    input logic                                                   wr_burst_valid_o,
    input logic                                                   wr_burst_ready_i,
    input tcn_ltm_wburst_t                                        wr_burst_o,
    input logic                                                   active_q,
    input logic                                                   start_q,
    input logic             [  FINE_COUNT_W-1:0]                  fine_width_q,
    input logic             [COARSE_COUNT_W-1:0]                  coarse_width_q,
    input logic                                                   run,
    input logic                                                   base_mode_q,
    input logic                                                   ring_write,
    input logic             [   RING_SLOT_W-1:0]                  ring_write_slot,
    input logic                                                   ring_read,
    input logic             [    ENTRY_ROWS-1:0][RING_SLOT_W-1:0] ring_read_slot,
    input logic                                                   sample_valid,
    input logic                                                   credit,
    input logic                                                   up_valid,
    input logic                                                   corr_valid,
    input logic                                                   corr_space,
    input logic                                                   corr_head_valid,
    input logic             [   ROW_COUNT_W-1:0]                  rows_written,
    input logic             [   ROW_COUNT_W-1:0]                  coarse_height_q,
    input logic             [   ROW_COUNT_W-1:0]                  feed_rows,
    input logic             [   ROW_COUNT_W-1:0]                  fine_height_q
);

  logic live;

  assign live = rst_ni && !flush_i;

  // streams are taken only in a reconstruction pass, and E rows only below level N
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !run |-> !(fine_ready_o || coarse_ready_o || coarse_e_ready_o))
  else $error("stream ready outside a reconstruction pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni) base_mode_q |-> !coarse_e_ready_o)
  else $error("E rows taken at level N - 1");

  // beat flags agree with the level size
  localparam int unsigned Streams = 3;
  localparam int unsigned BeatCountW = 10;

  logic [Streams-1:0] take;
  logic [Streams-1:0] row_last;
  logic [Streams-1:0] frame_last;
  logic [Streams-1:0][BeatCountW-1:0] row_beats;
  logic [Streams-1:0][ROW_COUNT_W-1:0] rows;
  logic [Streams-1:0][BeatCountW-1:0] beat_q;
  logic [Streams-1:0][ROW_COUNT_W-1:0] row_q;

  assign take = {
    coarse_e_valid_i && coarse_e_ready_o,
    coarse_valid_i && coarse_ready_o,
    fine_valid_i && fine_ready_o
  };
  assign row_last = {coarse_e_beat_i.row_last, coarse_beat_i.row_last, fine_beat_i.row_last};
  assign frame_last = {
    coarse_e_beat_i.frame_last, coarse_beat_i.frame_last, fine_beat_i.frame_last
  };
  assign row_beats[0] = BeatCountW'((fine_width_q + FINE_COUNT_W'(7)) >> 3);
  assign row_beats[1] = BeatCountW'((coarse_width_q + COARSE_COUNT_W'(7)) >> 3);
  assign row_beats[2] = BeatCountW'((coarse_width_q + COARSE_COUNT_W'(3)) >> 2);
  assign rows = {coarse_height_q, coarse_height_q, fine_height_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      row_q  <= '0;
    end else if (flush_i || start_q) begin
      beat_q <= '0;
      row_q  <= '0;
    end else begin
      for (int s = 0; s < Streams; s++) begin
        if (take[s]) begin
          if (beat_q[s] == row_beats[s] - 1'b1) begin
            beat_q[s] <= '0;
            row_q[s]  <= row_q[s] + 1'b1;
          end else begin
            beat_q[s] <= beat_q[s] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    assert property (@(posedge clk_i) disable iff (!live)
                     take[s] |-> (row_last[s] == (beat_q[s] == row_beats[s] - 1'b1)) &&
                     (frame_last[s] == (row_last[s] && (row_q[s] == rows[s] - 1'b1))))
    else $error("stream %0d beat flags disagree with the level size", s);

    assert property (@(posedge clk_i) disable iff (!live) take[s] |-> row_q[s] < rows[s])
    else $error("stream %0d taken past its last row", s);
  end

  // write client handshakes
  assert property (@(posedge clk_i) disable iff (!live)
                   wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable(
      wr_beat_o
  ))
  else $error("write beat changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!live)
                   wr_burst_valid_o && !wr_burst_ready_i |=> wr_burst_valid_o && $stable(
      wr_burst_o
  ))
  else $error("write burst changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_burst_valid_o |-> (wr_burst_o.addr[3:0] == '0) &&
                   (13'(wr_burst_o.addr[11:0]) + 13'(BEAT_BYTES) * (13'(wr_burst_o.len) + 13'd1) <=
                    13'(PAGE_BYTES)))
  else $error("burst at %h of %0d beats crosses 4 KB", wr_burst_o.addr, wr_burst_o.len + 1);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_beat_valid_o |-> (wr_beat_o.strb != '0) &&
                   (((wr_beat_o.strb + 1'b1) & wr_beat_o.strb) == '0))
  else $error("beat strobes %h are not a run from byte 0", wr_beat_o.strb);

  // pass boundaries
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pass_start_i && (pass_i.kind == PASS_RECON) |-> !active_q)
  else $error("reconstruction pass started while one runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pass_start_i && (pass_i.kind == PASS_RECON) |->
                   (pass_i.level >= LEVEL_W'(1)) && (pass_i.level < LEVEL_W'(MAX_LEVELS)))
  else $error("reconstruction level %0d", pass_i.level);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o |-> active_q && !wr_beat_valid_o && !wr_burst_valid_o)
  else $error("done before every beat and burst was pushed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !active_q |-> !(ring_write || ring_read || sample_valid || up_valid ||
                                   wr_beat_valid_o || wr_burst_valid_o))
  else $error("activity outside a pass");

  // a ring slot has one port, so the slot being written is never read
  logic slot_clash;

  always_comb begin
    slot_clash = 1'b0;
    for (int r = 0; r < ENTRY_ROWS; r++) begin
      slot_clash |= ring_write && ring_read && (ring_read_slot[r] == ring_write_slot);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_clash)
  else $error("ring slot %0d read and written in one cycle", ring_write_slot);

  // fixed-latency paths meet their buffers
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_feed.entry_valid_i |-> u_feed.column_space)
  else $error("column buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) u_write.valid_s2 |-> u_write.word_space)
  else $error("word buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_valid |-> corr_space)
  else $error("correction buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) up_valid |-> corr_head_valid)
  else $error("upsample result without its correction");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_valid |-> $past(credit))
  else $error("sample issued without a credit");

  // ring order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run |-> (rows_written <= coarse_height_q) && (feed_rows <= fine_height_q))
  else $error("ring row count past the level");

endmodule
