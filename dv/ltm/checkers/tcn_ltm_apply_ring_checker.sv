module tcn_ltm_apply_ring_checker
  import tcn_ltm_apply_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   flush_i,
    input logic                                   start,
    input logic                                   write,
    input logic                                   write_row_end,
    input logic [PLANE_WORD_W-1:0][RING_ROWS-1:0] write_lane_q
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // reference slot of the row being written
  logic [RING_SLOT_W-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (flush_i || start) begin
      slot_q <= '0;
    end else if (write && write_row_end) begin
      slot_q <= (slot_q == RING_SLOT_W'(RING_ROWS - 1)) ? '0 : slot_q + 1'b1;
    end
  end

  for (genvar b = 0; b < PLANE_WORD_W; b++) begin : g_copies
    assert property (write_lane_q[b] == (RING_ROWS'(1) << slot_q))
    else $error("%m: write lane copy %0d is %b for slot %0d", b, write_lane_q[b], slot_q);
  end

endmodule
