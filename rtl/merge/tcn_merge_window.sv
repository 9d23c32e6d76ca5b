module tcn_merge_window
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       flush_i,
    input  logic          [    COUNT_W-1:0]                            frames_i,
    input  logic                                                       win_valid_i,
    output logic                                                       win_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // window ends come from the beat count, the checker compares frame and last
    input  tcn_win_beat_t                                              win_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic          [      SLOTS-1:0]                            ref_full_o,
    output logic          [      SLOTS-1:0]                            alt_full_o,
    output logic                                                       loading_o,
    input  logic                                                       ref_release_i,
    input  logic                                                       ref_release_slot_i,
    input  logic                                                       alt_release_i,
    input  logic                                                       alt_release_slot_i,
    input  logic                                                       read_i,
    input  logic                                                       read_ref_slot_i,
    input  logic                                                       read_alt_slot_i,
    input  logic          [   TILE_Y_W-1:0]                            read_row_i,
    input  logic          [TILE_PAIR_W-1:0]                            read_pair_i,
    output logic          [   TAP_ROWS-1:0][TAP_PAIRS-1:0][PAIR_W-1:0] ref_taps_o,
    output logic          [   TAP_ROWS-1:0][TAP_PAIRS-1:0][PAIR_W-1:0] alt_taps_o
);

  localparam int unsigned RowW = $clog2(WIN);
  localparam int unsigned BeatW = $clog2(WIN_BEATS_PER_ROW);
  localparam int unsigned RowBankW = $clog2(ROW_BANKS);
  localparam int unsigned PairBankW = $clog2(PAIR_BANKS);
  localparam int unsigned WordW = BANK_ADDR_W - 1;
  localparam int unsigned HalfRowW = RowW - 1;
  localparam int unsigned BankRowW = 3;
  localparam int unsigned PairWordW = 3;

  // row bank holds rows of one parity whose half row index is equal mod 3
  function automatic logic [RowBankW-1:0] row_bank(logic parity, logic [HalfRowW-1:0] half_row);
    logic [RowBankW-1:0] bank;
    bank = '0;
    for (int i = 0; i < WIN / 2; i++) begin
      if (half_row == HalfRowW'(i)) begin
        bank = RowBankW'(i % 3);
      end
    end
    return parity ? bank + RowBankW'(3) : bank;
  endfunction

  function automatic logic [BankRowW-1:0] bank_row(logic [HalfRowW-1:0] half_row);
    logic [BankRowW-1:0] row;
    row = '0;
    for (int i = 0; i < WIN / 2; i++) begin
      if (half_row == HalfRowW'(i)) begin
        row = BankRowW'(i / 3);
      end
    end
    return row;
  endfunction

  function automatic logic [WordW-1:0] bank_word(logic [BankRowW-1:0] row,
                                                 logic [PairWordW-1:0] column_word);
    return WordW'(row) * WordW'(BANK_PAIR_WORDS) + WordW'(column_word);
  endfunction

  // loader position
  logic [COUNT_W-1:0] window_q;
  logic [RowW-1:0] row_q;
  logic [BeatW-1:0] beat_q;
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
      load_ref_slot_q <= 1'b0;
      load_alt_slot_q <= 1'b0;
    end else if (flush_i) begin
      window_q        <= '0;
      row_q           <= '0;
      beat_q          <= '0;
      load_ref_slot_q <= 1'b0;
      load_alt_slot_q <= 1'b0;
    end else if (accept) begin
      beat_q <= row_end ? '0 : beat_q + 1'b1;
      if (row_end) begin
        row_q <= window_end ? '0 : row_q + 1'b1;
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

  // slot occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_full_q <= '0;
      alt_full_q <= '0;
    end else if (flush_i) begin
      ref_full_q <= '0;
      alt_full_q <= '0;
    end else begin
      if (ref_release_i) begin
        ref_full_q[ref_release_slot_i] <= 1'b0;
      end
      if (alt_release_i) begin
        alt_full_q[alt_release_slot_i] <= 1'b0;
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

  // write side
  logic [RowBankW-1:0] write_row_bank;
  logic [BANK_ADDR_W-1:0] write_addr;
  logic [PAIR_BANKS-1:0] write_pair_en;

  always_comb begin
    write_row_bank = row_bank(row_q[0], row_q[RowW-1:1]);
    write_addr = {
      loading_ref ? load_ref_slot_q : load_alt_slot_q,
      bank_word(bank_row(row_q[RowW-1:1]), PairWordW'(beat_q))
    };
    for (int c = 0; c < PAIR_BANKS; c++) begin
      write_pair_en[c] = (PAIR_BANKS * int'(beat_q) + c) < WIN_PAIRS;
    end
  end

  // read side
  logic [TAP_ROWS-1:0][RowBankW-1:0] tap_row_bank;
  logic [TAP_ROWS-1:0][BankRowW-1:0] tap_bank_row;
  logic [TAP_PAIRS-1:0][PairBankW-1:0] tap_pair_bank;
  logic [TAP_PAIRS-1:0][PairWordW-1:0] tap_word;
  logic [ROW_BANKS-1:0][PAIR_BANKS-1:0] read_en;
  logic [ROW_BANKS-1:0][PAIR_BANKS-1:0][WordW-1:0] read_word;

  always_comb begin
    for (int j = 0; j < TAP_ROWS; j++) begin
      logic [HalfRowW-1:0] half_row;
      half_row = HalfRowW'(read_row_i[TILE_Y_W-1:1]) + HalfRowW'(j);
      tap_row_bank[j] = row_bank(read_row_i[0], half_row);
      tap_bank_row[j] = bank_row(half_row);
    end
    for (int k = 0; k < TAP_PAIRS; k++) begin
      logic [TILE_PAIR_W:0] pair;
      pair = (TILE_PAIR_W + 1)'(read_pair_i) + (TILE_PAIR_W + 1)'(k);
      tap_pair_bank[k] = pair[PairBankW-1:0];
      tap_word[k] = PairWordW'(pair[TILE_PAIR_W:PairBankW]);
    end
    read_en   = '0;
    read_word = '0;
    for (int j = 0; j < TAP_ROWS; j++) begin
      for (int k = 0; k < TAP_PAIRS; k++) begin
        read_en[tap_row_bank[j]][tap_pair_bank[k]]   = read_i;
        read_word[tap_row_bank[j]][tap_pair_bank[k]] = bank_word(tap_bank_row[j], tap_word[k]);
      end
    end
  end

  logic [ROW_BANKS-1:0][PAIR_BANKS-1:0][PAIR_W-1:0] ref_rdata;
  logic [ROW_BANKS-1:0][PAIR_BANKS-1:0][PAIR_W-1:0] alt_rdata;

  for (genvar rb = 0; rb < ROW_BANKS; rb++) begin : gen_row_bank
    for (genvar cb = 0; cb < PAIR_BANKS; cb++) begin : gen_pair_bank
      logic [PAIR_W-1:0] write_data;
      logic write_en;

      assign write_data = {win_i.px[2*cb+1], win_i.px[2*cb]};
      assign write_en   = accept && write_pair_en[cb] && (write_row_bank == RowBankW'(rb));

      tcn_sram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(PAIR_W)
      ) u_ref_bank (
          .clk_i  (clk_i),
          .we_i   (write_en && loading_ref),
          .waddr_i(write_addr),
          .wdata_i(write_data),
          .re_i   (read_en[rb][cb]),
          .raddr_i({read_ref_slot_i, read_word[rb][cb]}),
          .rdata_o(ref_rdata[rb][cb])
      );

      tcn_sram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(PAIR_W)
      ) u_alt_bank (
          .clk_i  (clk_i),
          .we_i   (write_en && !loading_ref),
          .waddr_i(write_addr),
          .wdata_i(write_data),
          .re_i   (read_en[rb][cb]),
          .raddr_i({read_alt_slot_i, read_word[rb][cb]}),
          .rdata_o(alt_rdata[rb][cb])
      );
    end
  end

  // route bank outputs to tap positions
  logic read_s1;
  logic [TAP_ROWS-1:0][RowBankW-1:0] tap_row_bank_s1;
  logic [TAP_PAIRS-1:0][PairBankW-1:0] tap_pair_bank_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s1 <= 1'b0;
    end else if (flush_i) begin
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      tap_row_bank_s1  <= tap_row_bank;
      tap_pair_bank_s1 <= tap_pair_bank;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_s1) begin
      for (int j = 0; j < TAP_ROWS; j++) begin
        for (int k = 0; k < TAP_PAIRS; k++) begin
          ref_taps_o[j][k] <= ref_rdata[tap_row_bank_s1[j]][tap_pair_bank_s1[k]];
          alt_taps_o[j][k] <= alt_rdata[tap_row_bank_s1[j]][tap_pair_bank_s1[k]];
        end
      end
    end
  end

endmodule
