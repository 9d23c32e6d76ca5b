module tcn_ltm_apply_checker
  import tcn_ltm_pkg::*;
  import tcn_ltm_apply_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input tcn_ltm_job_t  job_i,
    input logic          pass_start_i,
    input tcn_ltm_pass_t pass_i,
    input logic          done_o,

    input logic          quad_valid_i,
    input logic          quad_ready_o,
    input tcn_ltm_quad_t quad_i,

    input logic             plane_valid_i,
    input logic             plane_ready_o,
    input tcn_ltm_rd_beat_t plane_beat_i,

    input logic            wr_beat_valid_o,
    input logic            wr_beat_ready_i,
    input tcn_ltm_wbeat_t  wr_beat_o,
    input logic            wr_burst_valid_o,
    input logic            wr_burst_ready_i,
    input tcn_ltm_wburst_t wr_burst_o,

    input logic                     active_q,
    input logic                     start,
    input logic                     plane_q,
    input logic [ QUAD_COUNT_W-1:0] quad_width_q,
    input logic [  QUAD_ROWS_W-1:0] quad_height_q,
    input logic [PLANE_COUNT_W-1:0] plane_width_q,
    input logic [  PLANE_ROW_W-1:0] plane_height_q,

    input logic                      taps_up_valid,
    input logic                      up_result_valid,
    input logic                      taps_side_valid,
    input logic                      result_credit,
    input logic                [4:0] side_count,
    input logic                      result_gain_valid,
    input logic                      side_gain_valid,
    input logic                      gain_pop,
    input logic                      gain_pack_claim,
    input logic                      pack_gain_room,
    input logic                      gain_pack_valid,
    input tcn_ltm_apply_pair_t       gain_pack_pair
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || flush_i);

  // channels hold until taken
  assert property (wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable(wr_beat_o))
  else $error("%m: write beat changed before it was taken");

  assert property (wr_burst_valid_o && !wr_burst_ready_i |=> wr_burst_valid_o && $stable(
      wr_burst_o
  ))
  else $error("%m: burst command changed before it was taken");

  // bursts: aligned, one to sixteen beats, within one 4 KB page
  assert property (wr_burst_valid_o |-> (wr_burst_o.addr[3:0] == '0) && (wr_burst_o.len < 16)
                   && (13'(wr_burst_o.addr[11:0]) + 13'({wr_burst_o.len, 4'h0}) + 13'd16 <= 13'd4096))
  else
    $error(
        "%m: burst %h length %0d is misaligned, too long or crosses a page",
        wr_burst_o.addr,
        wr_burst_o.len + 1
    );

  // outside its passes the unit takes nothing
  assert property (!active_q |-> !quad_ready_o && !plane_ready_o)
  else $error("%m: ready outside an apply or fused pass");

  assert property (!plane_q |-> !plane_ready_o)
  else $error("%m: plane ready in a pass without plane");

  assert property (!active_q |-> !wr_beat_valid_o && !wr_burst_valid_o)
  else $error("%m: write outside an apply or fused pass");

  assert property (done_o |-> active_q)
  else $error("%m: done outside a pass");

  assert property (start |-> !active_q)
  else $error("%m: pass started while the last one runs");

  // a burst command follows all of its beats
  longint unsigned beats_taken_q;
  longint unsigned beats_committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_taken_q     <= 0;
      beats_committed_q <= 0;
    end else if (flush_i) begin
      beats_taken_q     <= 0;
      beats_committed_q <= 0;
    end else begin
      if (wr_beat_valid_o && wr_beat_ready_i) begin
        beats_taken_q <= beats_taken_q + 1;
      end
      if (wr_burst_valid_o && wr_burst_ready_i) begin
        beats_committed_q <= beats_committed_q + longint'(wr_burst_o.len) + 1;
      end
    end
  end

  assert property (wr_burst_valid_o |-> beats_taken_q >= beats_committed_q + longint'(wr_burst_o.len) + 1)
  else $error("%m: burst command before its beats");

  // the upsample answers after exactly its latency
  logic [UPSAMPLE_LATENCY-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else if (flush_i) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[UPSAMPLE_LATENCY-2:0], taps_up_valid};
    end
  end

  assert property (up_result_valid == issued_q[UPSAMPLE_LATENCY-1])
  else $error("%m: upsample result out of step with its input");

  // the credit keeps results within their FIFO
  int results_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      results_q <= 0;
    end else if (flush_i) begin
      results_q <= 0;
    end else begin
      results_q <= results_q + int'(up_result_valid) - int'(gain_pop);
    end
  end

  assert property (taps_side_valid |-> result_credit)
  else $error("%m: quad issued without credit");

  assert property (results_q <= int'(side_count))
  else $error("%m: %0d results for %0d quads", results_q, side_count);

  assert property (result_gain_valid |-> side_gain_valid)
  else $error("%m: result without its quad");

  assert property (gain_pack_claim |-> pack_gain_room)
  else $error("%m: chunk claimed without room");

  // quads arrive in raster order of the quad grid
  logic [QX_W-1:0] quad_x_q;
  logic [QY_W-1:0] quad_y_q;
  logic            quad_x_last;
  logic            quad_y_last;

  assign quad_x_last = (QUAD_COUNT_W'(quad_x_q) == quad_width_q - 1'b1);
  assign quad_y_last = (quad_y_q == quad_height_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_x_q <= '0;
      quad_y_q <= '0;
    end else if (flush_i || start) begin
      quad_x_q <= '0;
      quad_y_q <= '0;
    end else if (quad_valid_i && quad_ready_o) begin
      quad_x_q <= quad_x_last ? '0 : quad_x_q + 1'b1;
      if (quad_x_last) begin
        quad_y_q <= quad_y_q + 1'b1;
      end
    end
  end

  assert property (quad_valid_i && quad_ready_o |-> (quad_i.x == quad_x_q) && (quad_i.y == quad_y_q)
                   && (quad_i.x_last == quad_x_last) && (quad_i.y_last == quad_y_last)
                   && (!quad_x_last || quad_i.chunk_last))
  else
    $error("%m: quad (%0d, %0d) where (%0d, %0d) was due", quad_i.x, quad_i.y, quad_x_q, quad_y_q);

  // gain-plane rows end where their width says
  logic [PLANE_COUNT_W-1:0] plane_col_q;
  logic [  PLANE_ROW_W-1:0] plane_row_q;
  logic                     plane_row_last;

  assign plane_row_last = (plane_col_q + PLANE_COUNT_W'(4) >= plane_width_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_col_q <= '0;
      plane_row_q <= '0;
    end else if (flush_i || start) begin
      plane_col_q <= '0;
      plane_row_q <= '0;
    end else if (plane_valid_i && plane_ready_o) begin
      plane_col_q <= plane_row_last ? '0 : plane_col_q + PLANE_COUNT_W'(4);
      if (plane_row_last) begin
        plane_row_q <= plane_row_q + 1'b1;
      end
    end
  end

  assert property (plane_valid_i && plane_ready_o |-> (plane_beat_i.row_last == plane_row_last)
                   && (plane_row_q < plane_height_q))
  else $error("%m: gain-plane beat at column %0d of row %0d", plane_col_q, plane_row_q);

  // pairs alternate between the top and the bottom row of a quad
  logic pair_bottom_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_bottom_q <= 1'b0;
    end else if (flush_i) begin
      pair_bottom_q <= 1'b0;
    end else if (gain_pack_valid) begin
      pair_bottom_q <= !pair_bottom_q;
    end
  end

  assert property (gain_pack_valid |-> gain_pack_pair.bottom == pair_bottom_q)
  else $error("%m: pixel pairs out of row order");

endmodule
