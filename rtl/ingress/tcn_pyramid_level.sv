module tcn_pyramid_level
  import tcn_pkg::*;
#(
    parameter int unsigned MAX_OUT_WIDTH = 1024,
    parameter int unsigned SLOT_W = 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i,
    input  logic                in_valid_i,
    input  logic [  GRAY_W-1:0] in_pixel_i,
    input  logic [ WIDTH_W-1:0] in_col_i,
    input  logic                in_col_last_i,
    input  logic [HEIGHT_W-1:0] in_row_i,
    input  logic                in_row_last_i,
    input  logic [  SLOT_W-1:0] in_slot_i,
    output logic                out_valid_o,
    output logic [  GRAY_W-1:0] out_pixel_o,
    output logic [ WIDTH_W-1:0] out_col_o,
    output logic                out_col_last_o,
    output logic [HEIGHT_W-1:0] out_row_o,
    output logic                out_row_last_o,
    output logic [  SLOT_W-1:0] out_slot_o,
    output logic                busy_o
);

  localparam int unsigned Taps = 5;
  localparam int unsigned Decimation = 4;
  localparam int unsigned PhaseW = $clog2(Decimation);
  localparam int unsigned OuterW = GRAY_W + 1;
  localparam int unsigned CenterW = GRAY_W + 3;
  localparam int unsigned HsumW = GRAY_W + 4;
  localparam int unsigned AccW = GRAY_W + 8;
  localparam int unsigned AccAddrW = $clog2(MAX_OUT_WIDTH);
  localparam int unsigned AccLanes = 2;
  localparam int unsigned AccIndexW = AccAddrW - 1;
  localparam int unsigned TapWeightW = 4;
  localparam int unsigned NormShift = 8;
  localparam logic [AccW-1:0] NormRound = AccW'(1 << (NormShift - 1));
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(Decimation - 1);

  typedef struct packed {
    logic [WIDTH_W-1:0]  col;
    logic                col_last;
    logic [HEIGHT_W-1:0] row;
    logic                row_last;
    logic [SLOT_W-1:0]   slot;
  } position_t;

  // vertical tap weight of one filtered row, folding in the replicated edge rows
  function automatic logic [TapWeightW-1:0] row_weight(logic [PhaseW-1:0] phase, logic first,
                                                       logic last);
    logic [TapWeightW-1:0] weight;
    unique case (phase)
      2'd0: weight = last ? 4'd15 : (first ? 4'd5 : 4'd4);
      2'd1: weight = last ? 4'd11 : 4'd6;
      2'd2: weight = last ? 4'd5 : 4'd4;
      default: weight = 4'd1;
    endcase
    return weight;
  endfunction

  logic      [      Taps-2:0][GRAY_W-1:0] tap_q;
  logic      [      Taps-1:0][GRAY_W-1:0] window;
  logic      [    PhaseW-1:0]             col_phase;
  logic                                   emit;

  logic                                   valid_h1;
  logic      [      Taps-1:0][GRAY_W-1:0] window_h1;
  position_t                              position_h1;

  logic                                   valid_h2;
  logic      [    OuterW-1:0]             outer_h2;
  logic      [    OuterW-1:0]             inner_h2;
  logic      [   CenterW-1:0]             center_h2;
  position_t                              position_h2;

  logic                                   valid_h3;
  logic      [     HsumW-1:0]             hsum_h3;
  position_t                              position_h3;

  logic                                   acc_read;
  logic      [ AccIndexW-1:0]             acc_raddr;
  logic      [  AccLanes-1:0][  AccW-1:0] acc_rword;
  logic      [      AccW-1:0]             acc_rdata;
  logic                                   acc_write;
  logic      [  AccLanes-1:0]             acc_wlane;
  logic      [ AccIndexW-1:0]             acc_waddr;
  logic      [      AccW-1:0]             acc_wdata;

  logic      [TapWeightW-1:0]             weight_h3;
  logic      [TapWeightW-1:0][  AccW-1:0] weight_terms;
  logic      [      AccW-1:0]             weighted_h3;

  logic                                   valid_v1;
  logic      [      AccW-1:0]             acc_v1;
  logic      [      AccW-1:0]             weighted_v1;
  logic      [     HsumW-1:0]             hsum_v1;
  position_t                              position_v1;

  logic                                   valid_v2;
  logic      [      AccW-1:0]             total_v2;
  logic      [     HsumW-1:0]             hsum_v2;
  position_t                              position_v2;
  logic                                   window_end_v2;
  logic      [      AccW-1:0]             rounded_v2;

  logic                                   valid_v3;
  logic      [    GRAY_W-1:0]             pixel_v3;
  position_t                              position_v3;

  // horizontal window
  assign col_phase = in_col_i[PhaseW-1:0];
  assign emit = in_valid_i && ((col_phase == LastPhase) || in_col_last_i);

  // taps past the row end repeat the last pixel
  always_comb begin
    window[0] = (in_col_i == '0) ? in_pixel_i : tap_q[0];
    for (int k = 1; k < Taps - 1; k++) begin
      window[k] = (k <= int'(col_phase)) ? tap_q[k] : in_pixel_i;
    end
    window[Taps-1] = in_pixel_i;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      if ((in_col_i == '0) || (col_phase == LastPhase)) begin
        tap_q[0] <= in_pixel_i;
      end
      unique case (col_phase)
        2'd0: tap_q[1] <= in_pixel_i;
        2'd1: tap_q[2] <= in_pixel_i;
        2'd2: tap_q[3] <= in_pixel_i;
        default: ;
      endcase
    end
  end

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_h1 <= 1'b0;
      valid_h2 <= 1'b0;
      valid_h3 <= 1'b0;
      valid_v1 <= 1'b0;
      valid_v2 <= 1'b0;
      valid_v3 <= 1'b0;
    end else if (flush_i) begin
      valid_h1 <= 1'b0;
      valid_h2 <= 1'b0;
      valid_h3 <= 1'b0;
      valid_v1 <= 1'b0;
      valid_v2 <= 1'b0;
      valid_v3 <= 1'b0;
    end else begin
      valid_h1 <= emit;
      valid_h2 <= valid_h1;
      valid_h3 <= valid_h2;
      valid_v1 <= valid_h3;
      valid_v2 <= valid_v1;
      valid_v3 <= valid_v2 && window_end_v2;
    end
  end

  // horizontal taps
  always_ff @(posedge clk_i) begin
    if (emit) begin
      window_h1            <= window;
      position_h1.col      <= in_col_i >> PhaseW;
      position_h1.col_last <= in_col_last_i;
      position_h1.row      <= in_row_i;
      position_h1.row_last <= in_row_last_i;
      position_h1.slot     <= in_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_h1) begin
      outer_h2    <= OuterW'(window_h1[0]) + OuterW'(window_h1[4]);
      inner_h2    <= OuterW'(window_h1[1]) + OuterW'(window_h1[3]);
      center_h2   <= (CenterW'(window_h1[2]) << 2) + (CenterW'(window_h1[2]) << 1);
      position_h2 <= position_h1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_h2) begin
      hsum_h3     <= HsumW'(outer_h2) + (HsumW'(inner_h2) << 2) + HsumW'(center_h2);
      position_h3 <= position_h2;
    end
  end

  // column accumulators, two per word
  // columns c and c + 2 share a word, not c and c + 1. the last two columns of a row can be
  // emitted three cycles apart, which would put the read of one on the write of the other.
  assign acc_read  = valid_h2 && (position_h2.row != '0);
  assign acc_raddr = {position_h2.col[AccAddrW-1:2], position_h2.col[0]};
  assign acc_write = valid_v2 && !position_v2.row_last;
  assign acc_waddr = {position_v2.col[AccAddrW-1:2], position_v2.col[0]};
  assign acc_wlane = {position_v2.col[1], !position_v2.col[1]};
  assign acc_wdata = window_end_v2 ? AccW'(hsum_v2) : total_v2;

  tcn_sram_1r1w #(
      .DEPTH(MAX_OUT_WIDTH / AccLanes),
      .WIDTH(AccLanes * AccW),
      .LANES(AccLanes),
      .READ_HOLD(1'b0)
  ) u_acc_ram (
      .clk_i  (clk_i),
      .we_i   (acc_write),
      .wlane_i(acc_wlane),
      .waddr_i(acc_waddr),
      .wdata_i({AccLanes{acc_wdata}}),
      .re_i   (acc_read),
      .raddr_i(acc_raddr),
      .rdata_o(acc_rword)
  );

  assign acc_rdata = acc_rword[position_h3.col[1]];

  // vertical taps
  assign weight_h3 = row_weight(
      position_h3.row[PhaseW-1:0], position_h3.row == '0, position_h3.row_last
  );

  always_comb begin
    for (int b = 0; b < TapWeightW; b++) begin
      weight_terms[b] = weight_h3[b] ? (AccW'(hsum_h3) << b) : '0;
    end
    weighted_h3 = (weight_terms[0] + weight_terms[1]) + (weight_terms[2] + weight_terms[3]);
  end

  always_ff @(posedge clk_i) begin
    if (valid_h3) begin
      acc_v1      <= acc_rdata;
      weighted_v1 <= weighted_h3;
      hsum_v1     <= hsum_h3;
      position_v1 <= position_h3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_v1) begin
      total_v2    <= ((position_v1.row == '0) ? '0 : acc_v1) + weighted_v1;
      hsum_v2     <= hsum_v1;
      position_v2 <= position_v1;
    end
  end

  assign window_end_v2 = (position_v2.row[PhaseW-1:0] == LastPhase) || position_v2.row_last;
  assign rounded_v2 = total_v2 + NormRound;

  // output row
  always_ff @(posedge clk_i) begin
    if (valid_v2 && window_end_v2) begin
      pixel_v3             <= GRAY_W'(rounded_v2 >> NormShift);
      position_v3.col      <= position_v2.col;
      position_v3.col_last <= position_v2.col_last;
      position_v3.row      <= position_v2.row >> PhaseW;
      position_v3.row_last <= position_v2.row_last;
      position_v3.slot     <= position_v2.slot;
    end
  end

  assign out_valid_o    = valid_v3;
  assign out_pixel_o    = pixel_v3;
  assign out_col_o      = position_v3.col;
  assign out_col_last_o = position_v3.col_last;
  assign out_row_o      = position_v3.row;
  assign out_row_last_o = position_v3.row_last;
  assign out_slot_o     = position_v3.slot;
  assign busy_o         = valid_h1 || valid_h2 || valid_h3 || valid_v1 || valid_v2 || valid_v3;

endmodule
