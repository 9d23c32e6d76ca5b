module tcn_ltm_pyramid_checker
  import tcn_pkg::BURST_LEN_W;
  import tcn_pkg::BEAT_BYTES;
  import tcn_pkg::PAGE_BYTES;
  import tcn_ltm_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             flush_i,
    input logic                             pass_start_i,
    input logic                             done_o,
    input logic                             in_valid_i,
    input logic                             in_ready_o,
    // only the position and row fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input tcn_ltm_g0_t                      in_g0_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             wr_beat_valid_o,
    input logic                             wr_beat_ready_i,
    input tcn_ltm_wbeat_t                   wr_beat_o,
    input logic                             wr_burst_valid_o,
    input logic                             wr_burst_ready_i,
    input tcn_ltm_wburst_t                  wr_burst_o,
    input logic                             gate_enable,
    input logic                             start,
    input logic                             active_q,
    input logic            [MAX_LEVELS-1:0] level_used,
    input logic            [MAX_LEVELS-1:0] level_used_q,
    input logic            [MAX_LEVELS-1:0] level_done_q,
    input logic            [MAX_LEVELS-1:0] level_busy,
    input logic            [MAX_LEVELS-1:0] writer_busy,
    input logic            [MAX_LEVELS-1:0] writer_space,
    input logic                             space_q
);

  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned PageShift = $clog2(PAGE_BYTES);
  localparam int unsigned PageBeats = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned Lanes = BEAT_BYTES / 2;
  localparam int unsigned CountW = BURST_LEN_W + 1;

  logic              in_reset;
  logic              checks_off;
  logic              beat_take;
  logic              burst_take;
  logic [CountW-1:0] beats_q;
  logic [  QX_W-1:0] next_x_q;
  logic [  QY_W-1:0] next_y_q;
  logic              done_seen_q;
  logic              strobe_packed;

  assign in_reset   = !rst_ni;
  assign checks_off = !rst_ni || flush_i;
  assign beat_take  = wr_beat_valid_o && wr_beat_ready_i;
  assign burst_take = wr_burst_valid_o && wr_burst_ready_i;

  // beats pushed since the last burst command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (flush_i) begin
      beats_q <= '0;
    end else if (burst_take) begin
      beats_q <= '0;
    end else if (beat_take) begin
      beats_q <= beats_q + 1'b1;
    end
  end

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
      if (in_valid_i && in_ready_o) begin
        next_x_q <= in_g0_i.x_last ? '0 : in_g0_i.x + 1'b1;
        if (in_g0_i.x_last) begin
          next_y_q <= in_g0_i.y + 1'b1;
        end
      end
      if (done_o) begin
        done_seen_q <= 1'b1;
      end
    end
  end

  // strobes cover whole samples from byte 0
  always_comb begin
    strobe_packed = (wr_beat_o.strb[1:0] == 2'b11);
    for (int k = 1; k < Lanes; k++) begin
      if ((wr_beat_o.strb[2*k+1] != wr_beat_o.strb[2*k]) ||
          (wr_beat_o.strb[2*k] && !wr_beat_o.strb[2*k-1])) begin
        strobe_packed = 1'b0;
      end
    end
  end

  // reset
  reset_outputs_low :
  assert property (@(posedge clk_i) in_reset |-> !in_ready_o && !wr_beat_valid_o &&
                   !wr_burst_valid_o && !done_o);

  // a flush leaves the unit as a reset does, with room for the next pass
  flush_to_reset_state :
  assert property (@(posedge clk_i) disable iff (in_reset)
                   flush_i |=> !active_q && space_q && (writer_space == '1) &&
                   (level_done_q == '0) && (level_busy == '0) && (writer_busy == '0) &&
                   !in_ready_o && !wr_beat_valid_o && !wr_burst_valid_o && !done_o);

  // input
  ready_only_in_pass :
  assert property (@(posedge clk_i) disable iff (checks_off) in_ready_o |-> active_q);

  input_in_raster_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   in_valid_i && in_ready_o |-> (in_g0_i.x == next_x_q) &&
                   (in_g0_i.y == next_y_q));

  // write client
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

  beats_within_burst :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   beat_take |-> (32'(beats_q) < 32'(1 << BURST_LEN_W)));

  burst_after_its_beats :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   burst_take |-> (32'(beats_q) == 32'(wr_burst_o.len) + 1));

  no_beat_with_burst :
  assert property (@(posedge clk_i) disable iff (checks_off) wr_burst_valid_o |-> !wr_beat_valid_o);

  burst_aligned :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   wr_burst_valid_o |-> (wr_burst_o.addr[BeatShift-1:0] == '0));

  burst_inside_page :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   wr_burst_valid_o |-> (32'(wr_burst_o.addr[PageShift-1:BeatShift]) +
                                         32'(wr_burst_o.len)) < PageBeats);

  beat_strobes_packed :
  assert property (@(posedge clk_i) disable iff (checks_off) wr_beat_valid_o |-> strobe_packed);

  // the registered level count is the job's for the whole pass
  used_levels_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   active_q |-> (level_used_q == level_used));

  // completion
  done_only_used_levels :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   active_q |-> ((level_done_q & ~level_used) == '0));

  // the done pulse leaves from a flop in the cycle after the last active one
  done_in_pass :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   done_o |-> $past(active_q && (level_busy == '0) && (writer_busy == '0)) &&
                   !active_q && !done_seen_q);

  done_single_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off) done_o |=> !done_o);

  // clock gate
  gate_open_for_transfers :
  assert property (@(posedge clk_i) disable iff (in_reset)
                   in_ready_o || wr_beat_valid_o || wr_burst_valid_o || flush_i ||
                   pass_start_i || (level_busy != '0) || (writer_busy != '0) |-> gate_enable);

endmodule

// verilator lint_off DECLFILENAME
// every level instance takes its own copy, so this module is kept with the unit checker
module tcn_ltm_pyramid_level_checker
  import tcn_ltm_pkg::*;
#(
    parameter int unsigned MAX_OUT_WIDTH = 2048,
    localparam int unsigned AccAddrW = $clog2(MAX_OUT_WIDTH)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush_i,
    input logic                start_i,
    input logic                in_take,
    input logic [    QX_W-1:0] in_col_i,
    input logic [    QY_W-1:0] in_row_i,
    input logic                in_col_last_i,
    input logic                in_row_last_i,
    input logic                out_valid_o,
    input logic [    QX_W-1:0] out_col_o,
    input logic [    QY_W-1:0] out_row_o,
    input logic                out_col_last_o,
    input logic                out_row_last_o,
    input logic                emit_h2,
    input logic                pending_q,
    input logic                drain_issue,
    input logic                read_r,
    input logic [AccAddrW-1:0] read_addr,
    input logic                valid_w,
    input logic                write_w,
    input logic [AccAddrW-1:0] col_w
);

  logic                checks_off;
  logic [    QX_W-1:0] in_next_col_q;
  logic [    QY_W-1:0] in_next_row_q;
  logic                in_done_q;
  logic [    QX_W-1:0] out_next_col_q;
  logic [    QY_W-1:0] out_next_row_q;
  logic                out_done_q;

  logic                read_1q;
  logic                read_2q;
  logic [AccAddrW-1:0] read_addr_1q;
  logic [AccAddrW-1:0] read_addr_2q;

  assign checks_off = !rst_ni || flush_i;

  // reads of the last two cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_1q <= 1'b0;
      read_2q <= 1'b0;
    end else begin
      read_1q <= read_r;
      read_2q <= read_1q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_addr_1q <= read_addr;
    read_addr_2q <= read_addr_1q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_next_col_q  <= '0;
      in_next_row_q  <= '0;
      in_done_q      <= 1'b0;
      out_next_col_q <= '0;
      out_next_row_q <= '0;
      out_done_q     <= 1'b0;
    end else if (flush_i || start_i) begin
      in_next_col_q  <= '0;
      in_next_row_q  <= '0;
      in_done_q      <= 1'b0;
      out_next_col_q <= '0;
      out_next_row_q <= '0;
      out_done_q     <= 1'b0;
    end else begin
      if (in_take) begin
        in_next_col_q <= in_col_last_i ? '0 : in_col_i + 1'b1;
        in_next_row_q <= in_col_last_i ? in_row_i + 1'b1 : in_row_i;
        in_done_q     <= in_col_last_i && in_row_last_i;
      end
      if (out_valid_o) begin
        out_next_col_q <= out_col_last_o ? '0 : out_col_o + 1'b1;
        out_next_row_q <= out_col_last_o ? out_row_o + 1'b1 : out_row_o;
        out_done_q     <= out_col_last_o && out_row_last_o;
      end
    end
  end

  // the column events of a level never meet
  pending_alone :
  assert property (@(posedge clk_i) disable iff (checks_off) pending_q |-> !emit_h2);

  drain_alone :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   drain_issue |-> !emit_h2 && !pending_q);

  // the design has no forwarding: no column is read between its read and its write-back
  no_read_before_write_back :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   valid_w && write_w |-> !(read_r && (read_addr == col_w)) &&
                   !(read_1q && (read_addr_1q == col_w)) && !(read_2q && (read_addr_2q == col_w)));

  // samples in and out in raster order, each plane once
  input_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   in_take |-> !in_done_q && (in_col_i == in_next_col_q) &&
                   (in_row_i == in_next_row_q));

  output_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   out_valid_o |-> !out_done_q && (out_col_o == out_next_col_q) &&
                   (out_row_o == out_next_row_q));

  output_ends_after_input :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   out_valid_o && out_col_last_o && out_row_last_o |-> in_done_q);

endmodule

// verilator lint_off DECLFILENAME
// every writer instance takes its own copy, so this module is kept with the unit checker
module tcn_ltm_pyramid_writer_checker (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       beat_done,
    input logic       burst_close,
    input logic [5:0] beat_count,
    input logic [3:0] burst_count
);

  localparam int unsigned BeatDepth = 32;
  localparam int unsigned BurstDepth = 8;

  logic checks_off;

  assign checks_off = !rst_ni || flush_i;

  // the input margin keeps both buffers from overflowing
  beat_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   beat_done |-> (32'(beat_count) < BeatDepth));

  burst_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off)
                   burst_close |-> (32'(burst_count) < BurstDepth));

endmodule
