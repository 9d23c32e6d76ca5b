module tcn_ltm_ctrl_curves
  import tcn_ltm_pkg::*;
#(
    localparam int unsigned WordW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // register access, one word of one bank
    input  logic               write_i,
    input  logic               bank_i,
    input  logic [  WordW-1:0] word_i,
    input  logic [POINT_W-1:0] data_i,
    output logic               word_valid_o,
    output logic [POINT_W-1:0] read_data_o,

    // bank of the running job
    input  logic            select_i,
    output tcn_ltm_curves_t curves_o
);

  localparam int unsigned DetailIndexW = 4;
  localparam int unsigned CurveIndexW = 2;

  // word offsets in a bank
  localparam logic [WordW-1:0] BaseFirst = WordW'(12'h000 >> 2);
  localparam logic [WordW-1:0] DetailFirst = WordW'(12'h100 >> 2);
  localparam logic [WordW-1:0] RangeFirst = WordW'(12'h200 >> 2);

  logic                               is_base;
  logic                               is_detail;
  logic                               is_range;
  logic            [       WordW-1:0] base_index;
  logic            [       WordW-1:0] detail_offset;
  logic            [       WordW-1:0] range_index;
  logic            [ CurveIndexW-1:0] detail_curve;
  logic            [DetailIndexW-1:0] detail_point;

  tcn_ltm_curves_t [             1:0] bank;
  tcn_ltm_curves_t                    bank_read;

  // address decode
  assign base_index = word_i - BaseFirst;
  assign detail_offset = word_i - DetailFirst;
  assign range_index = word_i - RangeFirst;
  assign detail_curve = detail_offset[DetailIndexW+:CurveIndexW];
  assign detail_point = detail_offset[DetailIndexW-1:0];

  assign is_base = base_index < WordW'(BASE_POINTS);
  assign is_detail     = (word_i >= DetailFirst) && (detail_offset < WordW'(DETAIL_CURVES * DETAIL_POINTS));
  assign is_range = (word_i >= RangeFirst) && (range_index < WordW'(RANGE_POINTS));
  assign word_valid_o = is_base || is_detail || is_range;

  // banks, each clocked only for its own writes
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic            bank_write;
    logic            bank_clk;
    tcn_ltm_curves_t bank_q;

    assign bank_write = write_i && (bank_i == 1'(b));

    tcn_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (bank_write),
        .test_en_i(1'b0),
        .clk_o    (bank_clk)
    );

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q <= '0;
      end else if (bank_write) begin
        if (is_base) begin
          bank_q.base[base_index] <= data_i;
        end
        if (is_detail) begin
          bank_q.detail[detail_curve][detail_point] <= data_i;
        end
        if (is_range) begin
          bank_q.range[range_index] <= data_i[RANGE_W-1:0];
        end
      end
    end

    assign bank[b] = bank_q;
  end

  // register reads
  assign bank_read = bank[bank_i];

  always_comb begin
    read_data_o = '0;
    if (is_base) begin
      read_data_o = bank_read.base[base_index];
    end else if (is_detail) begin
      read_data_o = bank_read.detail[detail_curve][detail_point];
    end else if (is_range) begin
      read_data_o = POINT_W'(bank_read.range[range_index]);
    end
  end

  // a bank named by a queued or running job takes no writes, so this stays put for the job
  assign curves_o = bank[select_i];

endmodule
