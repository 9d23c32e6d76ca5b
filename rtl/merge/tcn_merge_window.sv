module tcn_merge_window
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 flush_i,
    input  logic            [       COUNT_W-1:0] frames_i,
    input  logic                                 win_valid_i,
    output logic                                 win_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // window ends come from the beat count, the checker compares frame and last
    input  tcn_win_beat_t                        win_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic            [         SLOTS-1:0] ref_full_o,
    output logic            [         SLOTS-1:0] alt_full_o,
    output logic                                 loading_o,
    input  logic                                 tile_valid_i,
    input  logic            [    TILE_DIM_W-1:0] tile_width_i,
    input  logic            [    TILE_DIM_W-1:0] tile_height_i,
    input  logic                                 handoff_ready_i,
    output logic                                 tile_ready_o,
    output logic                                 fetch_idle_o,
    output logic            [WINDOW_COUNT_W-1:0] count_o,
    output logic                                 fill_o,
    input  logic                                 read_i,
    input  logic            [ PAIR_OFFSET_W-1:0] read_offset_i,
    input  logic                                 read_row_end_i,
    output tcn_tap_window_t                      ref_taps_o,
    output tcn_tap_window_t                      alt_taps_o
);

  localparam int unsigned RowW = $clog2(WIN);
  localparam int unsigned BeatW = $clog2(WIN_BEATS_PER_ROW);
  localparam int unsigned BaseW = BANK_ADDR_W - 1;
  localparam int unsigned WindowPairs = 2 * WORD_PAIRS;
  localparam int unsigned WindowPairW = $clog2(WindowPairs);

  // words of the three tap rows, reference and alternate
  typedef struct packed {
    tcn_word_t [TAP_ROWS-1:0] ref_row;
    tcn_word_t [TAP_ROWS-1:0] alt_row;
  } entry_t;

  // loader position
  logic [COUNT_W-1:0] window_q;
  logic [RowW-1:0] row_q;
  logic [BeatW-1:0] beat_q;
  logic [ROW_BANK_W-1:0] load_bank_q;
  logic [BaseW-1:0] load_base_q;
  logic load_ref_slot_q;
  logic load_alt_slot_q;
  logic [SLOTS-1:0] ref_full_q;
  logic [SLOTS-1:0] alt_full_q;
  logic loading_ref;
  logic accept;
  logic window_end;
  logic row_end;

  assign loading_ref = (window_q == '0);
  assign win_ready_o = loading_ref ? !ref_full_q[load_ref_slot_q] : !alt_full_q[load_alt_slot_q];
  assign accept = win_valid_i && win_ready_o;
  assign row_end = (beat_q == BeatW'(WIN_BEATS_PER_ROW - 1));
  assign window_end = row_end && (row_q == RowW'(WIN - 1));
  assign ref_full_o = ref_full_q;
  assign alt_full_o = alt_full_q;
  assign loading_o = (window_q != '0) || (row_q != '0) || (beat_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q        <= '0;
      row_q           <= '0;
      beat_q          <= '0;
      load_bank_q     <= '0;
      load_base_q     <= '0;
      load_ref_slot_q <= 1'b0;
      load_alt_slot_q <= 1'b0;
    end else if (flush_i) begin
      window_q        <= '0;
      row_q           <= '0;
      beat_q          <= '0;
      load_bank_q     <= '0;
      load_base_q     <= '0;
      load_ref_slot_q <= 1'b0;
      load_alt_slot_q <= 1'b0;
    end else if (accept) begin
      beat_q <= row_end ? '0 : beat_q + 1'b1;
      if (row_end) begin
        row_q <= window_end ? '0 : row_q + 1'b1;
        if (window_end) begin
          load_bank_q <= '0;
          load_base_q <= '0;
        end else if (load_bank_q == ROW_BANK_W'(ROW_BANKS - 1)) begin
          load_bank_q <= '0;
          load_base_q <= load_base_q + BaseW'(ROW_WORDS);
        end else begin
          load_bank_q <= load_bank_q + 1'b1;
        end
      end
      if (window_end) begin
        window_q <= (window_q == frames_i - 1'b1) ? '0 : window_q + 1'b1;
        if (loading_ref) begin
          load_ref_slot_q <= !load_ref_slot_q;
        end else begin
          load_alt_slot_q <= !load_alt_slot_q;
        end
      end
    end
  end

  // fetch position, one word of each tap row per step
  logic fetch_active_q;
  logic fetch_ref_slot_q;
  logic fetch_alt_slot_q;
  logic [PASS_W-1:0] fetch_pass_q;
  logic [TILE_Y_W-1:0] fetch_row_q;
  logic [TILE_Y_W-1:0] fetch_last_row_q;
  logic [WORD_INDEX_W-1:0] fetch_word_q;
  logic [WORD_INDEX_W-1:0] fetch_last_word_q;
  logic [ROW_BANK_W-1:0] fetch_bank_q;
  logic [BaseW-1:0] fetch_base_q;
  logic [WINDOW_COUNT_W-1:0] count_q;
  logic [WINDOW_COUNT_W-1:0] kept;
  logic [1:0] pop;
  logic tile_take;
  logic fetch_q;
  logic fetch;
  logic fetch_word_end;
  logic fetch_row_end;
  logic fetch_pass_end;
  logic ref_release;
  logic alt_release;
  logic [TILE_DIM_W-1:0] last_pair_index;

  // the glue forms the same take from this ready and its own FIFOs
  assign tile_ready_o = !fetch_active_q;
  assign tile_take = tile_ready_o && tile_valid_i && handoff_ready_i;
  // words that leave the queue in this cycle count as free, so that short rows need no bubble
  assign fetch = fetch_active_q && ref_full_q[fetch_ref_slot_q] && alt_full_q[fetch_alt_slot_q] &&
                 ((kept + WINDOW_COUNT_W'(fetch_q)) < WINDOW_COUNT_W'(WINDOW_FIFO_DEPTH));
  assign fetch_word_end = (fetch_word_q == fetch_last_word_q);
  assign fetch_row_end = fetch_word_end && (fetch_row_q == fetch_last_row_q);
  assign fetch_pass_end = fetch_row_end && (COUNT_W'(fetch_pass_q) == frames_i - COUNT_W'(2));
  assign alt_release = fetch && fetch_row_end;
  assign ref_release = fetch && fetch_pass_end;
  assign fetch_idle_o = !fetch_active_q && !fetch_q && (count_q == '0);

  // a row is fetched up to the word after the one holding its last pair
  assign last_pair_index = (tile_width_i >> 1) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q   <= 1'b0;
      fetch_ref_slot_q <= 1'b0;
      fetch_alt_slot_q <= 1'b0;
      fetch_pass_q     <= '0;
      fetch_row_q      <= '0;
      fetch_word_q     <= '0;
      fetch_bank_q     <= '0;
      fetch_base_q     <= '0;
    end else if (flush_i) begin
      fetch_active_q   <= 1'b0;
      fetch_ref_slot_q <= 1'b0;
      fetch_alt_slot_q <= 1'b0;
      fetch_pass_q     <= '0;
      fetch_row_q      <= '0;
      fetch_word_q     <= '0;
      fetch_bank_q     <= '0;
      fetch_base_q     <= '0;
    end else if (tile_take) begin
      fetch_active_q <= 1'b1;
    end else if (fetch) begin
      fetch_word_q <= fetch_word_end ? '0 : fetch_word_q + 1'b1;
      if (fetch_row_end) begin
        fetch_row_q      <= '0;
        fetch_bank_q     <= '0;
        fetch_base_q     <= '0;
        fetch_pass_q     <= fetch_pass_end ? '0 : fetch_pass_q + 1'b1;
        fetch_alt_slot_q <= !fetch_alt_slot_q;
      end else if (fetch_word_end) begin
        fetch_row_q <= fetch_row_q + 1'b1;
        if (fetch_bank_q == ROW_BANK_W'(ROW_BANKS - 1)) begin
          fetch_bank_q <= '0;
          fetch_base_q <= fetch_base_q + BaseW'(ROW_WORDS);
        end else begin
          fetch_bank_q <= fetch_bank_q + 1'b1;
        end
      end
      if (fetch_pass_end) begin
        fetch_active_q   <= 1'b0;
        fetch_ref_slot_q <= !fetch_ref_slot_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_take) begin
      fetch_last_row_q  <= TILE_Y_W'(tile_height_i - 1'b1);
      fetch_last_word_q <= WORD_INDEX_W'(last_pair_index >> PAIR_OFFSET_W) + 1'b1;
    end
  end

  // slot occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_full_q <= '0;
      alt_full_q <= '0;
    end else if (flush_i) begin
      ref_full_q <= '0;
      alt_full_q <= '0;
    end else begin
      if (ref_release) begin
        ref_full_q[fetch_ref_slot_q] <= 1'b0;
      end
      if (alt_release) begin
        alt_full_q[fetch_alt_slot_q] <= 1'b0;
      end
      if (accept && window_end) begin
        if (loading_ref) begin
          ref_full_q[load_ref_slot_q] <= 1'b1;
        end else begin
          alt_full_q[load_alt_slot_q] <= 1'b1;
        end
      end
    end
  end

  // tap rows y, y + 2 and y + 4 of the window always sit in different banks
  logic [TAP_ROWS-1:0][ROW_BANK_W-1:0] tap_bank;
  logic [TAP_ROWS-1:0][BaseW-1:0] tap_word;
  logic [ROW_BANKS-1:0] read_en;
  logic [ROW_BANKS-1:0][BaseW-1:0] read_word;

  always_comb begin
    for (int j = 0; j < TAP_ROWS; j++) begin
      logic [ROW_BANK_W:0] bank;
      bank = (ROW_BANK_W + 1)'(fetch_bank_q) + (ROW_BANK_W + 1)'(2 * j);
      if (bank >= (ROW_BANK_W + 1)'(ROW_BANKS)) begin
        tap_bank[j] = ROW_BANK_W'(bank - (ROW_BANK_W + 1)'(ROW_BANKS));
        tap_word[j] = fetch_base_q + BaseW'(ROW_WORDS) + BaseW'(fetch_word_q);
      end else begin
        tap_bank[j] = ROW_BANK_W'(bank);
        tap_word[j] = fetch_base_q + BaseW'(fetch_word_q);
      end
    end
    read_en   = '0;
    read_word = '0;
    for (int j = 0; j < TAP_ROWS; j++) begin
      read_en[tap_bank[j]]   = fetch;
      read_word[tap_bank[j]] = tap_word[j];
    end
  end

  logic [BANK_ADDR_W-1:0] write_addr;
  tcn_word_t [ROW_BANKS-1:0] ref_rdata;
  tcn_word_t [ROW_BANKS-1:0] alt_rdata;

  assign write_addr = {
    loading_ref ? load_ref_slot_q : load_alt_slot_q, load_base_q + BaseW'(beat_q)
  };

  for (genvar b = 0; b < ROW_BANKS; b++) begin : gen_bank
    logic write_en;

    assign write_en = accept && (load_bank_q == ROW_BANK_W'(b));

    tcn_sram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W),
        .MACRO(1'b1),
        .READ_HOLD(1'b0)
    ) u_ref_bank (
        .clk_i  (clk_i),
        .we_i   (write_en && loading_ref),
        .wlane_i(1'b1),
        .waddr_i(write_addr),
        .wdata_i(win_i.px),
        .re_i   (read_en[b]),
        .raddr_i({fetch_ref_slot_q, read_word[b]}),
        .rdata_o(ref_rdata[b])
    );

    tcn_sram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W),
        .MACRO(1'b1),
        .READ_HOLD(1'b0)
    ) u_alt_bank (
        .clk_i  (clk_i),
        .we_i   (write_en && !loading_ref),
        .wlane_i(1'b1),
        .waddr_i(write_addr),
        .wdata_i(win_i.px),
        .re_i   (read_en[b]),
        .raddr_i({fetch_alt_slot_q, read_word[b]}),
        .rdata_o(alt_rdata[b])
    );
  end

  // bank outputs in tap row order
  logic [TAP_ROWS-1:0][ROW_BANK_W-1:0] tap_bank_q;
  entry_t fetched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= 1'b0;
    end else if (flush_i) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      tap_bank_q <= tap_bank;
    end
  end

  always_comb begin
    for (int j = 0; j < TAP_ROWS; j++) begin
      fetched.ref_row[j] = ref_rdata[tap_bank_q[j]];
      fetched.alt_row[j] = alt_rdata[tap_bank_q[j]];
    end
  end

  // word queue, entry 0 holds the pass's current word and entry 1 the next.
  // the last pair of a row drops both, so the next row starts on its first two words.
  entry_t [WINDOW_FIFO_DEPTH-1:0] entry_q;

  always_comb begin
    pop = '0;
    if (read_i) begin
      if (read_row_end_i) begin
        pop = 2'd2;
      end else if (read_offset_i == PAIR_OFFSET_W'(WORD_PAIRS - 1)) begin
        pop = 2'd1;
      end
    end
    kept = count_q - WINDOW_COUNT_W'(pop);
  end

  assign count_o = count_q;
  assign fill_o  = fetch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= kept + WINDOW_COUNT_W'(fetch_q);
    end
  end

  for (genvar e = 0; e < WINDOW_FIFO_DEPTH; e++) begin : gen_entry
    logic   load;
    entry_t shifted;

    always_comb begin
      shifted = entry_q[e];
      if ((pop == 2'd1) && (e + 1 < WINDOW_FIFO_DEPTH)) begin
        shifted = entry_q[(e+1)%WINDOW_FIFO_DEPTH];
      end else if ((pop == 2'd2) && (e + 2 < WINDOW_FIFO_DEPTH)) begin
        shifted = entry_q[(e+2)%WINDOW_FIFO_DEPTH];
      end
    end

    assign load = fetch_q && (kept == WINDOW_COUNT_W'(e));

    always_ff @(posedge clk_i) begin
      if (load) begin
        entry_q[e] <= fetched;
      end else if (pop != '0) begin
        entry_q[e] <= shifted;
      end
    end
  end

  // taps of the current pair, three pairs starting at its offset in the two words
  logic [TAP_ROWS-1:0][WindowPairs-1:0][PAIR_W-1:0] ref_pairs;
  logic [TAP_ROWS-1:0][WindowPairs-1:0][PAIR_W-1:0] alt_pairs;

  always_comb begin
    for (int j = 0; j < TAP_ROWS; j++) begin
      ref_pairs[j] = {entry_q[1].ref_row[j], entry_q[0].ref_row[j]};
      alt_pairs[j] = {entry_q[1].alt_row[j], entry_q[0].alt_row[j]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      for (int j = 0; j < TAP_ROWS; j++) begin
        for (int k = 0; k < TAP_PAIRS; k++) begin
          ref_taps_o[j][k] <= ref_pairs[j][WindowPairW'(read_offset_i)+WindowPairW'(k)];
          alt_taps_o[j][k] <= alt_pairs[j][WindowPairW'(read_offset_i)+WindowPairW'(k)];
        end
      end
    end
  end

endmodule
