module tcn_dn_store
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic job_start_i,
    input logic job_denoise_i,

    // reads of one slot
    input logic                           line_read_i,
    input logic                           threshold_read_i,
    input logic                           row_read_i,
    input logic                           column_read_i,
    input logic [      $clog2(LINES)-1:0] read_row_i,
    input logic [             PAIR_W-1:0] read_pair_i,
    input logic [   ROW_CARRY_ADDR_W-1:0] row_read_address_i,
    input logic [COLUMN_CARRY_ADDR_W-1:0] column_read_address_i,

    // input pair of a slot, two cycles after its reads return
    input logic         write_valid_i,
    // only the write fields of the slot are used
    // verilator lint_off UNUSEDSIGNAL
    input tcn_dn_slot_t write_slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input tcn_dn_pair_t write_data_i,

    // thresholds of future centers
    input logic                            threshold_write_i,
    input logic               [       1:0] threshold_row_i,
    input logic               [PAIR_W-1:0] threshold_pair_i,
    input tcn_dn_thresholds_t              threshold_data_i,

    // read data, one cycle after the reads
    output tcn_dn_pair_t       [TAPS-2:0] line_data_o,
    output tcn_dn_thresholds_t            threshold_data_o,
    output tcn_dn_pair_t                  row_carry_data_o,
    output tcn_dn_pair_t                  column_carry_data_o,
    output logic                          busy_o
);

  localparam int unsigned LineSelectW = $clog2(LINES);
  localparam int unsigned ThresholdSelectW = $clog2(THRESHOLD_LINES);
  localparam int unsigned PairW = $bits(tcn_dn_pair_t);
  localparam int unsigned ThresholdsW = $bits(tcn_dn_thresholds_t);

  // clear on a flush or on the start of a denoised job
  logic clear;

  assign clear = flush_i || (job_start_i && job_denoise_i);

  // row of the reads, kept until their data returns
  logic [LineSelectW-1:0] read_row_q;
  logic [LineSelectW-1:0] data_row_q;
  logic                   any_read_q;
  logic                   any_read;

  assign any_read = line_read_i || threshold_read_i || row_read_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_read_q <= 1'b0;
    end else if (clear) begin
      any_read_q <= 1'b0;
    end else begin
      any_read_q <= any_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_read) begin
      read_row_q <= read_row_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_read_q) begin
      data_row_q <= read_row_q;
    end
  end

  // line buffers, one input row each, read four at a time by row parity
  // buffers 2k and 2k + 1 share a RAM, with the row parity as the top address bit. a slot reads
  // one parity, so it reads each RAM once, and every word belongs to one buffer.
  localparam int unsigned LineRams = LINES / 2;
  localparam int unsigned LineRamW = $clog2(LineRams);

  tcn_dn_pair_t [       LineRams-1:0] line_data;
  logic         [       LineRams-1:0] line_pending;
  logic         [THRESHOLD_LINES-1:0] threshold_pending;

  for (genvar m = 0; m < LineRams; m++) begin : g_lines
    tcn_dn_ram #(
        .DEPTH(2 * LINE_DEPTH),
        .WIDTH(PairW)
    ) u_line (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clear_i(clear),
        .read_i(line_read_i),
        .read_address_i({read_row_i[0], LINE_ADDR_W'(read_pair_i)}),
        .write_i        (write_valid_i && write_slot_i.line_write
                         && (write_slot_i.row[LineSelectW-1:1] == LineRamW'(m))),
        .write_address_i({write_slot_i.row[0], LINE_ADDR_W'(write_slot_i.pair)}),
        .write_data_i(write_data_i),
        .read_data_o(line_data[m]),
        .busy_o(line_pending[m])
    );
  end

  for (genvar i = 0; i < TAPS - 1; i++) begin : g_line_rows
    logic [LineRamW-1:0] select;

    assign select         = LineRamW'(data_row_q[LineSelectW-1:1]) + LineRamW'(i);
    assign line_data_o[i] = line_data[select];
  end

  // thresholds of the rows four above the input row
  tcn_dn_thresholds_t [THRESHOLD_LINES-1:0] threshold_data;

  for (genvar a = 0; a < THRESHOLD_LINES; a++) begin : g_thresholds
    tcn_dn_ram #(
        .DEPTH(LINE_DEPTH),
        .WIDTH(ThresholdsW)
    ) u_threshold (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clear_i(clear),
        .read_i(threshold_read_i && (read_row_i[ThresholdSelectW-1:0] == ThresholdSelectW'(a))),
        .read_address_i(LINE_ADDR_W'(read_pair_i)),
        .write_i(threshold_write_i && (threshold_row_i == ThresholdSelectW'(a))),
        .write_address_i(LINE_ADDR_W'(threshold_pair_i)),
        .write_data_i(threshold_data_i),
        .read_data_o(threshold_data[a]),
        .busy_o(threshold_pending[a])
    );
  end

  assign threshold_data_o = threshold_data[data_row_q[ThresholdSelectW-1:0]];

  // row carry
  // each row keeps its low 39 bits, one word of the 2048 x 39 macro, in a word of its own. the
  // upper bits, 1 of a value row and 25 of a center row, are packed in three shared words.
  localparam int unsigned RowWordW = 39;
  localparam int unsigned ValueRowW = LANES * OUT_W;
  localparam int unsigned ValueUpperW = ValueRowW - RowWordW;
  localparam int unsigned CenterUpperW = PairW - RowWordW;
  localparam int unsigned ValueRows = TOP_ROWS - SHIFT_ROWS;
  localparam int unsigned SharedWords = 3;
  localparam int unsigned SharedFirst = TOP_ROWS - SharedWords;
  localparam int unsigned SplitW = RowWordW - CenterUpperW;
  localparam int unsigned HeldAddrW = $clog2(TILE_PAIRS);

  // rows that read each shared word
  localparam logic [TOP_ROWS-1:0] SharedReaders[SharedWords] = '{
      8'b0011_0000,
      8'b0101_0111,
      8'b1000_1000
  };

  typedef struct packed {
    logic [CenterUpperW-1:0]               center;
    logic [ValueRows-1:0][ValueUpperW-1:0] value;
  } held_t;

  localparam int unsigned HeldW = $bits(held_t);

  // shared words, named by the row that writes them last
  typedef struct packed {
    logic [CenterUpperW-1:0] upper;
    logic [SplitW-1:0]       row4_low;
  } row5_word_t;

  typedef struct packed {
    logic [CenterUpperW-1:0]        upper;
    logic [CenterUpperW-SplitW-1:0] row4_high;
    logic [ValueRows-2:0]           rows0to2;
  } row6_word_t;

  typedef struct packed {
    logic [CenterUpperW-1:0] upper;
    logic                    row3;
  } row7_word_t;

  logic  [            TOP_ROWS-1:0]               row_read;
  logic  [TOP_ROWS+SharedWords-1:0]               row_pending;
  logic  [            TOP_ROWS-1:0]               row_write;
  logic  [           ValueRowW-1:0]               write_values;
  logic  [               PairW-1:0]               write_bits;
  logic  [            TOP_ROWS-1:0][RowWordW-1:0] own_data;
  // the last shared word is narrower than the others
  // verilator lint_off UNUSEDSIGNAL
  logic  [         SharedWords-1:0][RowWordW-1:0] shared_data;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           held_write;
  logic  [               HeldW-1:0]               held_lanes;
  held_t                                          held_write_data;
  logic                                           held_read;
  held_t                                          held_data;

  for (genvar g = 0; g < TOP_ROWS; g++) begin : g_row_decode
    assign row_read[g] = row_read_i && (read_row_i == LineSelectW'(g));
    assign row_write[g] = write_valid_i && write_slot_i.row_write
                       && (write_slot_i.row[LineSelectW-1:0] == LineSelectW'(g));
  end

  for (genvar l = 0; l < LANES; l++) begin : g_write_values
    assign write_values[l*OUT_W+:OUT_W] = write_data_i[l].value;
  end

  assign write_bits = write_data_i;

  // upper bits of rows 32 to 36, held by pair until the shared word is written in rows 37 to 39
  assign held_write = |row_write[ValueRows:0];
  assign held_lanes = {{CenterUpperW{row_write[ValueRows]}}, row_write[ValueRows-1:0]};
  assign held_write_data.center = write_bits[PairW-1:RowWordW];
  assign held_write_data.value = {ValueRows{write_values[ValueRowW-1:RowWordW]}};
  assign held_read = |row_write[TOP_ROWS-1:SharedFirst];

  tcn_sram_1r1w #(
      .DEPTH(TILE_PAIRS),
      .WIDTH(HeldW),
      .LANES(HeldW)
  ) u_held (
      .clk_i  (clk_i),
      .we_i   (held_write),
      .wlane_i(held_lanes),
      .waddr_i(write_slot_i.row_address[HeldAddrW-1:0]),
      .wdata_i(held_write_data),
      .re_i   (held_read),
      .raddr_i(write_slot_i.row_address[HeldAddrW-1:0]),
      .rdata_o(held_data)
  );

  // own words
  for (genvar g = 0; g < TOP_ROWS; g++) begin : g_own_words
    logic                        read;
    logic                        write;
    logic                        request_q;
    logic                        write_q;
    logic [ROW_CARRY_ADDR_W-1:0] address_q;
    logic [        RowWordW-1:0] write_data_q;

    assign read  = row_read[g];
    assign write = row_write[g];

    tcn_dn_row_port #(
        .ADDR_W(ROW_CARRY_ADDR_W)
    ) u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear),
        .read_i         (read),
        .read_address_i (row_read_address_i),
        .write_i        (write),
        .write_address_i(write_slot_i.row_address),
        .request_o      (request_q),
        .write_o        (write_q),
        .address_o      (address_q)
    );

    always_ff @(posedge clk_i) begin
      if (write) begin
        write_data_q <= (g < ValueRows) ? write_values[RowWordW-1:0] : write_bits[RowWordW-1:0];
      end
    end

    tcn_sram_1p #(
        .DEPTH(ROW_CARRY_DEPTH),
        .WIDTH(RowWordW),
        .MACRO(1'b1)
    ) u_rows (
        .clk_i  (clk_i),
        .req_i  (request_q),
        .we_i   (write_q),
        .addr_i (address_q),
        .wdata_i(write_data_q),
        .rdata_o(own_data[g])
    );

    assign row_pending[g] = request_q;
  end

  // shared words, each written with the last of its rows
  for (genvar s = 0; s < SharedWords; s++) begin : g_shared_words
    localparam int unsigned Owner = SharedFirst + s;
    localparam int unsigned WordW = (s == SharedWords - 1) ? $bits(row7_word_t) : RowWordW;

    logic                        read;
    logic                        write;
    logic                        request_q;
    logic                        write_q;
    logic [ROW_CARRY_ADDR_W-1:0] address_q;
    logic [    CenterUpperW-1:0] upper_q;
    logic [           WordW-1:0] write_data;
    logic [           WordW-1:0] read_data;

    assign read  = row_read_i && SharedReaders[s][read_row_i];
    assign write = row_write[Owner];

    tcn_dn_row_port #(
        .ADDR_W(ROW_CARRY_ADDR_W)
    ) u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear),
        .read_i         (read),
        .read_address_i (row_read_address_i),
        .write_i        (write),
        .write_address_i(write_slot_i.row_address),
        .request_o      (request_q),
        .write_o        (write_q),
        .address_o      (address_q)
    );

    always_ff @(posedge clk_i) begin
      if (write) begin
        upper_q <= write_bits[PairW-1:RowWordW];
      end
    end

    if (s == 0) begin : g_row5
      assign write_data = row5_word_t'{upper: upper_q, row4_low: held_data.center[SplitW-1:0]};
    end else if (s == 1) begin : g_row6
      assign write_data = row6_word_t'{
              upper: upper_q,
              row4_high: held_data.center[CenterUpperW-1:SplitW],
              rows0to2: held_data.value[ValueRows-2:0]
          };
    end else begin : g_row7
      assign write_data = row7_word_t'{upper: upper_q, row3: held_data.value[ValueRows-1]};
    end

    tcn_sram_1p #(
        .DEPTH(ROW_CARRY_DEPTH),
        .WIDTH(WordW),
        .MACRO(1'b1)
    ) u_rows (
        .clk_i  (clk_i),
        .req_i  (request_q),
        .we_i   (write_q),
        .addr_i (address_q),
        .wdata_i(write_data),
        .rdata_o(read_data)
    );

    assign shared_data[s] = RowWordW'(read_data);
    assign row_pending[TOP_ROWS+s] = request_q;
  end

  // rows put back together
  row5_word_t                                         word5;
  row6_word_t                                         word6;
  row7_word_t                                         word7;
  logic         [       ValueRows-1:0][ValueRowW-1:0] value_bits;
  logic         [TOP_ROWS-1:ValueRows][    PairW-1:0] center_bits;
  tcn_dn_pair_t [        TOP_ROWS-1:0]                row_data;

  assign word5 = shared_data[0];
  assign word6 = shared_data[1];
  assign word7 = shared_data[2][$bits(row7_word_t)-1:0];

  for (genvar g = 0; g < ValueRows - 1; g++) begin : g_value_bits
    assign value_bits[g] = {word6.rows0to2[g], own_data[g]};
  end

  assign value_bits[3]  = {word7.row3, own_data[3]};
  assign center_bits[4] = {word6.row4_high, word5.row4_low, own_data[4]};
  assign center_bits[5] = {word5.upper, own_data[5]};
  assign center_bits[6] = {word6.upper, own_data[6]};
  assign center_bits[7] = {word7.upper, own_data[7]};

  for (genvar g = 0; g < TOP_ROWS; g++) begin : g_row_data
    if (g < ValueRows) begin : g_value
      for (genvar l = 0; l < LANES; l++) begin : g_lanes
        assign row_data[g][l].value = value_bits[g][l*OUT_W+:OUT_W];
        assign row_data[g][l].wsum  = '0;
      end
    end else begin : g_pixel
      assign row_data[g] = center_bits[g];
    end
  end

  assign row_carry_data_o = row_data[data_row_q[LineSelectW-1:0]];

  // column carry, one half per tile parity
  logic column_pending;

  tcn_dn_ram #(
      .DEPTH(COLUMN_CARRY_DEPTH),
      .WIDTH(PairW)
  ) u_columns (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .read_i         (column_read_i),
      .read_address_i (column_read_address_i),
      .write_i        (write_valid_i && write_slot_i.column_write),
      .write_address_i(write_slot_i.column_address),
      .write_data_i   (write_data_i),
      .read_data_o    (column_carry_data_o),
      .busy_o         (column_pending)
  );

  assign busy_o = any_read_q || (|line_pending) || (|threshold_pending) || (|row_pending)
               || column_pending;

endmodule
