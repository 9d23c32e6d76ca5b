module tcn_me_vectors
  import tcn_pkg::*;
  import tcn_me_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  tcn_me_level_e                  level_i,
    input  logic          [TILE_ROW_W-1:0] block_a_i,
    input  logic          [TILE_COL_W-1:0] block_b_i,
    input  logic          [    GRID_W-1:0] g3_rows_i,
    input  logic          [    GRID_W-1:0] g3_cols_i,
    input  logic          [   FRAME_W-1:0] frame_i,
    input  logic                           read_i,
    input  logic          [           1:0] read_index_i,
    input  tcn_vec_t                       g1_fallback_i,
    input  logic                           write_i,
    input  tcn_me_level_e                  write_level_i,
    // the low bits of a block's index select its slot and column
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [TILE_ROW_W-1:0] write_block_a_i,
    input  logic          [TILE_COL_W-1:0] write_block_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   FRAME_W-1:0] write_frame_i,
    input  tcn_vec_t                       write_vec_i,
    output tcn_vec_t      [     SEEDS-1:0] seed_o,
    output logic          [       SEEDS:0] seed_skip_o,
    output tcn_vec_t                       fallback_o
);

  localparam int unsigned G3_COLS = 32;
  localparam int unsigned G3_ROWS_KEPT = 4;
  localparam int unsigned G2_COLS = 128;
  localparam int unsigned G2_ROWS_KEPT = 2;
  localparam int unsigned G3ColW = $clog2(G3_COLS);
  localparam int unsigned G3SlotW = $clog2(G3_ROWS_KEPT);
  localparam int unsigned G2ColW = $clog2(G2_COLS);
  localparam int unsigned G2SlotW = $clog2(G2_ROWS_KEPT);

  typedef struct packed {
    logic present;
    logic [G3ColW-1:0] index;
  } side_t;

  logic first_block;
  logic [GRID_W-1:0] seed_a3;
  logic [GRID_W-1:0] seed_b3;
  side_t side_col;
  side_t side_row;
  logic [SEEDS-1:0] seed_present;
  logic [1:0] read_slot_q;
  logic read_valid_q;
  logic [FRAME_W+G3SlotW+G3ColW-1:0] g3_raddr;
  logic [FRAME_W+G2SlotW+G2ColW-1:0] g2_raddr;
  tcn_vec_t g3_rdata;
  tcn_vec_t g2_rdata;

  // the G3 block beside another, on the side of the G2 block's half when that is in the grid
  function automatic side_t neighbour(logic [GRID_W-1:0] index, logic far_half,
                                      logic [GRID_W-1:0] count);
    logic lower;
    logic upper;
    lower = (index != '0);
    upper = (index + 1'b1 < count);
    if (far_half ? upper : lower) begin
      return '{present: 1'b1, index: G3ColW'(far_half ? index + 1'b1 : index - 1'b1)};
    end
    if (far_half ? lower : upper) begin
      return '{present: 1'b1, index: G3ColW'(far_half ? index - 1'b1 : index + 1'b1)};
    end
    return '{present: 1'b0, index: '0};
  endfunction

  assign first_block    = (block_a_i == '0) && (block_b_i == '0);

  // seeds, from the G3 block holding the G2 block and its nearest neighbours
  assign seed_a3        = GRID_W'(block_a_i >> 2);
  assign seed_b3        = GRID_W'(block_b_i >> 2);
  assign side_col       = neighbour(seed_b3, block_b_i[1], g3_cols_i);
  assign side_row       = neighbour(seed_a3, block_a_i[1], g3_rows_i);
  assign seed_present   = {side_row.present, side_col.present, 1'b1};

  // a seed equal to an earlier one is not searched again
  assign seed_skip_o[0] = 1'b0;
  assign seed_skip_o[1] = (seed_o[1] == seed_o[0]);
  assign seed_skip_o[2] = (seed_o[2] == seed_o[0]) || (seed_o[2] == seed_o[1]);
  assign seed_skip_o[3] = 1'b1;

  // G3 keeps four block rows of every frame, G2 two
  always_comb begin
    g3_raddr = {frame_i, block_a_i[G3SlotW-1:0], G3ColW'(block_b_i)};
    g2_raddr = {frame_i, block_a_i[1], G2ColW'(block_b_i >> 1)};
    unique case (level_i)
      LEVEL_G3: begin
        if (block_b_i != '0) begin
          g3_raddr = {frame_i, block_a_i[G3SlotW-1:0], G3ColW'(block_b_i - 1'b1)};
        end else begin
          g3_raddr = {frame_i, G3SlotW'(block_a_i - 1'b1), G3ColW'(0)};
        end
      end
      LEVEL_G2: begin
        unique case (read_index_i)
          2'd1: g3_raddr = {frame_i, seed_a3[G3SlotW-1:0], side_col.index};
          2'd2: g3_raddr = {frame_i, G3SlotW'(side_row.index), G3ColW'(seed_b3)};
          default: g3_raddr = {frame_i, seed_a3[G3SlotW-1:0], G3ColW'(seed_b3)};
        endcase
        if (block_b_i != '0) begin
          g2_raddr = {frame_i, block_a_i[0], G2ColW'(block_b_i - 1'b1)};
        end else begin
          g2_raddr = {frame_i, !block_a_i[0], G2ColW'(0)};
        end
      end
      default: ;
    endcase
  end

  tcn_sram_1r1w #(
      .DEPTH(MAX_FRAMES * G3_ROWS_KEPT * G3_COLS),
      .WIDTH($bits(tcn_vec_t)),
      .READ_HOLD(1'b0)
  ) u_g3_vectors (
      .clk_i  (clk_i),
      .we_i   (write_i && (write_level_i == LEVEL_G3)),
      .wlane_i(1'b1),
      .waddr_i({write_frame_i, write_block_a_i[G3SlotW-1:0], G3ColW'(write_block_b_i)}),
      .wdata_i(write_vec_i),
      .re_i   (read_i),
      .raddr_i(g3_raddr),
      .rdata_o(g3_rdata)
  );

  tcn_sram_1r1w #(
      .DEPTH(MAX_FRAMES * G2_ROWS_KEPT * G2_COLS),
      .WIDTH($bits(tcn_vec_t)),
      .READ_HOLD(1'b0)
  ) u_g2_vectors (
      .clk_i  (clk_i),
      .we_i   (write_i && (write_level_i == LEVEL_G2)),
      .wlane_i(1'b1),
      .waddr_i({write_frame_i, write_block_a_i[0], G2ColW'(write_block_b_i)}),
      .wdata_i(write_vec_i),
      .re_i   (read_i && (read_index_i == '0)),
      .raddr_i(g2_raddr),
      .rdata_o(g2_rdata)
  );

  // seeds and fallback
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else if (flush_i) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_slot_q <= read_index_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      unique case (level_i)
        LEVEL_G3: begin
          seed_o[0]  <= '0;
          fallback_o <= first_block ? '0 : g3_rdata;
        end
        LEVEL_G2: begin
          seed_o[read_slot_q] <= seed_present[read_slot_q] ? g3_rdata : '0;
          if (read_slot_q == '0) begin
            fallback_o <= first_block ? '0 : g2_rdata;
          end
        end
        default: begin
          seed_o[0]  <= g2_rdata;
          fallback_o <= g1_fallback_i;
        end
      endcase
    end
  end

endmodule
