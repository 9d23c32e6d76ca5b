module tcn_merge_pass
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 flush_i,
    input  logic            [       COUNT_W-1:0] frames_i,
    input  logic            [       FRAME_W-1:0] ref_index_i,
    input  logic            [       FRAME_W-1:0] best_frame_i,
    input  logic                                 tile_valid_i,
    output logic                                 tile_ready_o,
    input  tcn_tile_t                            tile_i,
    input  logic            [WINDOW_COUNT_W-1:0] window_count_i,
    input  logic                                 window_fill_i,
    output logic                                 read_o,
    output logic            [ PAIR_OFFSET_W-1:0] read_offset_o,
    output logic                                 read_row_end_o,
    input  logic                                 tile_done_i,
    input  logic                                 tile_done_half_i,
    input  logic            [        HALVES-1:0] drain_pending_i,
    input  logic                                 drain_reading_i,
    input  logic                                 drain_half_i,
    input  logic            [    ACC_ADDR_W-1:0] drain_next_addr_i,
    output tcn_tile_t       [        HALVES-1:0] half_tile_o,
    output tcn_merge_item_t                      item_o,
    output logic                                 idle_o
);

  logic active_q;
  logic half_q;
  logic [PASS_W-1:0] pass_q;
  logic [TILE_Y_W-1:0] row_q;
  logic [TILE_PAIR_W-1:0] pair_q;
  logic [HALVES-1:0] accumulating_q;
  tcn_tile_t [HALVES-1:0] half_tile_q;
  logic [TILE_DIM_W-1:0] tile_width;
  logic [TILE_DIM_W-1:0] tile_height;

  logic start;
  logic last_pair;
  logic last_row;
  logic last_pass;
  logic first_pass;
  logic tile_last;
  logic [ACC_ADDR_W-1:0] addr;
  logic follows_drain;
  logic issue;
  logic [FRAME_W-1:0] frame;
  tcn_merge_item_t item_d;
  logic [1:0] read_pop;
  logic [WINDOW_COUNT_W-1:0] window_words;

  // registered outputs
  logic tile_ready_q;
  logic read_q;
  logic [PAIR_OFFSET_W-1:0] read_offset_q;
  logic read_row_end_q;
  // verilator lint_off UNUSEDSIGNAL
  // the valid bit of the item travels in read_q
  tcn_merge_item_t item_q;
  // verilator lint_on UNUSEDSIGNAL

  assign tile_width = half_tile_q[half_q].width;
  assign tile_height = half_tile_q[half_q].height;
  assign start = !active_q && tile_valid_i && !accumulating_q[half_q] &&
                 (!drain_pending_i[half_q] || (drain_reading_i && (drain_half_i == half_q)));

  assign last_pair = (pair_q == TILE_PAIR_W'((tile_width >> 1) - 1'b1));
  assign last_row = (row_q == TILE_Y_W'(tile_height - 1'b1));
  assign last_pass = (COUNT_W'(pass_q) == frames_i - COUNT_W'(2));
  assign first_pass = (pass_q == '0);
  assign tile_last = last_pair && last_row && last_pass;
  assign addr = {row_q, pair_q};
  assign frame = alt_frame(pass_q, ref_index_i);

  // a tile may fill a half while the previous tile still drains from it, as
  // long as its first pass stays behind the drain reads. Later passes read
  // the half and wait until the drain is through.
  assign follows_drain = first_pass && !tile_last && drain_reading_i && (drain_half_i == half_q) &&
                         (addr < drain_next_addr_i);

  // a read reaches the window a cycle after its issue, so the issue looks at the words the
  // queue will hold then, after the read still in the output register and the word arriving now
  always_comb begin
    read_pop = '0;
    if (read_q) begin
      if (read_row_end_q) begin
        read_pop = 2'd2;
      end else if (read_offset_q == PAIR_OFFSET_W'(WORD_PAIRS - 1)) begin
        read_pop = 2'd1;
      end
    end
  end

  assign window_words = window_count_i - WINDOW_COUNT_W'(read_pop) + WINDOW_COUNT_W'(window_fill_i);
  assign issue = active_q && (window_words >= WINDOW_COUNT_W'(2)) &&
                 (!drain_pending_i[half_q] || follows_drain);

  always_comb begin
    item_d.valid = 1'b1;
    item_d.half = half_q;
    item_d.addr = addr;
    item_d.pass = pass_q;
    item_d.frame = frame;
    item_d.row_odd = row_q[0];
    item_d.first_pass = first_pass;
    item_d.first_item = (row_q == '0) && (pair_q == '0);
    item_d.tile_last_item = tile_last;
    item_d.ref_best = (best_frame_i == ref_index_i);
    item_d.alt_best = (best_frame_i == frame);
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_ready_q <= 1'b0;
      read_q       <= 1'b0;
    end else if (flush_i) begin
      tile_ready_q <= 1'b0;
      read_q       <= 1'b0;
    end else begin
      tile_ready_q <= start;
      read_q       <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_offset_q  <= pair_q[PAIR_OFFSET_W-1:0];
      read_row_end_q <= last_pair;
      item_q         <= item_d;
    end
  end

  assign tile_ready_o = tile_ready_q;
  assign read_o = read_q;
  assign read_offset_o = read_offset_q;
  assign read_row_end_o = read_row_end_q;
  assign half_tile_o = half_tile_q;
  assign idle_o = !active_q && (accumulating_q == '0);

  always_comb begin
    item_o = item_q;
    item_o.valid = read_q;
  end

  // pass and pixel position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      half_q   <= 1'b0;
      pass_q   <= '0;
      row_q    <= '0;
      pair_q   <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      half_q   <= 1'b0;
      pass_q   <= '0;
      row_q    <= '0;
      pair_q   <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      pass_q   <= '0;
      row_q    <= '0;
      pair_q   <= '0;
    end else if (issue) begin
      pair_q <= last_pair ? '0 : pair_q + 1'b1;
      if (last_pair) begin
        row_q <= last_row ? '0 : row_q + 1'b1;
      end
      if (last_pair && last_row) begin
        pass_q <= pass_q + 1'b1;
      end
      if (tile_last) begin
        active_q <= 1'b0;
        half_q   <= !half_q;
      end
    end
  end

  // halves owned by a tile that is still accumulating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulating_q <= '0;
    end else if (flush_i) begin
      accumulating_q <= '0;
    end else begin
      if (tile_done_i) begin
        accumulating_q[tile_done_half_i] <= 1'b0;
      end
      if (start) begin
        accumulating_q[half_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      half_tile_q[half_q] <= tile_i;
    end
  end

endmodule
