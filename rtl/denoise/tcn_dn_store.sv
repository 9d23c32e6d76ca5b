module tcn_dn_store
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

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

  // row of the reads, kept until their data returns
  logic [LineSelectW-1:0] read_row_q;
  logic [LineSelectW-1:0] data_row_q;
  logic                   any_read_q;
  logic                   any_read;

  assign any_read = line_read_i || threshold_read_i || row_read_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_read_q <= 1'b0;
    end else if (clear_i) begin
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
  tcn_dn_pair_t [          LINES-1:0] line_data;
  logic         [          LINES-1:0] line_pending;
  logic         [THRESHOLD_LINES-1:0] threshold_pending;
  logic         [       TOP_ROWS-1:0] row_pending;

  for (genvar b = 0; b < LINES; b++) begin : g_lines
    tcn_dn_ram #(
        .DEPTH(LINE_DEPTH),
        .WIDTH(PairW)
    ) u_line (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clear_i(clear_i),
        .read_i(line_read_i && (read_row_i[0] == b[0])),
        .read_address_i(LINE_ADDR_W'(read_pair_i)),
        .write_i        (write_valid_i && write_slot_i.line_write
                         && (write_slot_i.row[LineSelectW-1:0] == LineSelectW'(b))),
        .write_address_i(LINE_ADDR_W'(write_slot_i.pair)),
        .write_data_i(write_data_i),
        .read_data_o(line_data[b]),
        .busy_o(line_pending[b])
    );
  end

  for (genvar i = 0; i < TAPS - 1; i++) begin : g_line_rows
    logic [LineSelectW-1:0] select;

    assign select         = LineSelectW'(data_row_q) + LineSelectW'(2 * i);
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
        .clear_i(clear_i),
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

  // row carry, one macro group per row, with weight sums only in rows that are centers
  tcn_dn_pair_t [TOP_ROWS-1:0] row_data;

  for (genvar g = 0; g < TOP_ROWS; g++) begin : g_row_carry
    localparam bit Centers = (g >= TOP_ROWS - SHIFT_ROWS);

    logic                        read;
    logic                        write;
    logic                        request_q;
    logic                        write_q;
    logic [ROW_CARRY_ADDR_W-1:0] address_q;

    assign read = row_read_i && (read_row_i[LineSelectW-1:0] == LineSelectW'(g));
    assign write = write_valid_i && write_slot_i.row_write
                && (write_slot_i.row[LineSelectW-1:0] == LineSelectW'(g));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_q <= 1'b0;
        write_q   <= 1'b0;
      end else if (clear_i) begin
        request_q <= 1'b0;
        write_q   <= 1'b0;
      end else begin
        request_q <= read || write;
        write_q   <= write;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write) begin
        address_q <= write_slot_i.row_address;
      end else if (read) begin
        address_q <= row_read_address_i;
      end
    end

    // one array per lane keeps each word within a 39-bit macro
    for (genvar l = 0; l < LANES; l++) begin : g_lanes
      localparam int unsigned LaneW = Centers ? $bits(tcn_dn_px_t) : OUT_W;

      logic [LaneW-1:0] write_data_q;
      logic [LaneW-1:0] read_data;

      if (Centers) begin : g_pixel
        always_ff @(posedge clk_i) begin
          if (write) begin
            write_data_q <= write_data_i[l];
          end
        end

        assign row_data[g][l] = read_data;
      end else begin : g_value
        always_ff @(posedge clk_i) begin
          if (write) begin
            write_data_q <= write_data_i[l].value;
          end
        end

        assign row_data[g][l].value = read_data;
        assign row_data[g][l].wsum  = '0;
      end

      tcn_sram_1p #(
          .DEPTH(ROW_CARRY_DEPTH),
          .WIDTH(LaneW),
          .MACRO(1'b1)
      ) u_rows (
          .clk_i  (clk_i),
          .req_i  (request_q),
          .we_i   (write_q),
          .addr_i (address_q),
          .wdata_i(write_data_q),
          .rdata_o(read_data)
      );
    end

    assign row_pending[g] = request_q;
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
      .clear_i        (clear_i),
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
