module tcn_ltm_pyramid_level
  import tcn_ltm_pkg::*;
#(
    parameter int unsigned MAX_OUT_WIDTH = 2048
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic start_i,

    input logic            in_valid_i,
    input logic            in_enable_i,
    input logic [ G_W-1:0] in_sample_i,
    input logic [QX_W-1:0] in_col_i,
    input logic [QY_W-1:0] in_row_i,
    input logic            in_col_last_i,
    input logic            in_row_last_i,

    // the extra last row of an odd-height level is read out only while this is high
    input logic drain_ready_i,

    output logic            out_valid_o,
    output logic [ G_W-1:0] out_sample_o,
    output logic [QX_W-1:0] out_col_o,
    output logic [QY_W-1:0] out_row_o,
    output logic            out_col_last_o,
    output logic            out_row_last_o,
    output logic            busy_o
);

  localparam int unsigned HsumW = G_W + 4;
  localparam int unsigned AccW = G_W + 8;
  localparam int unsigned Lanes = 2;
  localparam int unsigned WordW = Lanes * AccW;
  localparam int unsigned AccAddrW = $clog2(MAX_OUT_WIDTH);
  localparam int unsigned NormShift = 8;
  localparam logic [AccW-1:0] NormRound = AccW'(1 << (NormShift - 1));

  typedef struct packed {
    logic [QX_W-1:0] col;
    logic            col_last;
    logic [QY_W-1:0] row;
    logic            row_last;
  } position_t;

  // a column event of the vertical filter: one horizontal sum, or a read of the extra last row
  typedef struct packed {
    logic [QX_W-1:0] col;
    logic            col_last;
    logic [QY_W-1:0] row;
    logic            row_last;
    logic            drain;
  } event_t;

  // input register
  logic                     in_take;
  logic                     valid_h1;
  logic      [     G_W-1:0] sample_h1;
  position_t                position_h1;

  // tap multiples
  logic                     valid_h2;
  logic      [   HsumW-1:0] times1_h2;
  logic      [   HsumW-1:0] times4_h2;
  logic      [   HsumW-1:0] times5_h2;
  logic      [   HsumW-1:0] times6_h2;
  logic      [   HsumW-1:0] times11_h2;
  position_t                position_h2;

  // running horizontal sums of the two open output columns
  logic      [   HsumW-1:0] current_q;
  logic      [   HsumW-1:0] following_q;

  // horizontal sums, the column events
  logic                     valid_r;
  logic      [   HsumW-1:0] hsum_r;
  event_t                   event_r;
  logic                     pending_q;
  logic      [   HsumW-1:0] pending_hsum_q;
  event_t                   pending_event_q;

  // extra last row
  logic                     drain_q;
  logic      [    QX_W-1:0] drain_col_q;
  logic      [    QX_W-1:0] drain_last_q;
  logic      [    QY_W-1:0] drain_row_q;

  // vertical filter
  logic                     valid_d;
  logic      [    AccW-1:0] times1_d;
  logic      [    AccW-1:0] times4_d;
  logic      [    AccW-1:0] times5_d;
  logic      [    AccW-1:0] times6_d;
  logic      [    AccW-1:0] times11_d;
  event_t                   event_d;

  logic                     valid_c;
  logic      [   WordW-1:0] word_c;
  logic      [    AccW-1:0] times1_c;
  logic      [    AccW-1:0] times4_c;
  logic      [    AccW-1:0] times5_c;
  logic      [    AccW-1:0] times6_c;
  logic      [    AccW-1:0] times11_c;
  event_t                   event_c;

  logic                     valid_w;
  logic                     write_w;
  logic      [   WordW-1:0] word_w;
  logic      [AccAddrW-1:0] col_w;
  logic                     emit_w;
  logic      [     G_W-1:0] sample_w;
  position_t                position_w;

  // stage valids
  logic                     emit_h2;
  logic                     pending_set;
  logic                     drain_issue;
  logic                     drain_start;
  logic                     load_r;
  logic                     emit_c;

  assign in_take = in_valid_i && in_enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_h1  <= 1'b0;
      valid_h2  <= 1'b0;
      valid_r   <= 1'b0;
      pending_q <= 1'b0;
      valid_d   <= 1'b0;
      valid_c   <= 1'b0;
      valid_w   <= 1'b0;
      emit_w    <= 1'b0;
    end else if (flush_i) begin
      valid_h1  <= 1'b0;
      valid_h2  <= 1'b0;
      valid_r   <= 1'b0;
      pending_q <= 1'b0;
      valid_d   <= 1'b0;
      valid_c   <= 1'b0;
      valid_w   <= 1'b0;
      emit_w    <= 1'b0;
    end else begin
      valid_h1  <= in_take;
      valid_h2  <= valid_h1;
      valid_r   <= load_r;
      pending_q <= pending_set;
      valid_d   <= valid_r;
      valid_c   <= valid_d;
      valid_w   <= valid_c;
      emit_w    <= valid_c && emit_c;
    end
  end

  // input register
  always_ff @(posedge clk_i) begin
    if (in_take) begin
      sample_h1            <= in_sample_i;
      position_h1.col      <= in_col_i;
      position_h1.col_last <= in_col_last_i;
      position_h1.row      <= in_row_i;
      position_h1.row_last <= in_row_last_i;
    end
  end

  // tap multiples
  always_ff @(posedge clk_i) begin
    if (valid_h1) begin
      times1_h2   <= HsumW'(sample_h1);
      times4_h2   <= HsumW'(sample_h1) << 2;
      times5_h2   <= (HsumW'(sample_h1) << 2) + HsumW'(sample_h1);
      times6_h2   <= (HsumW'(sample_h1) << 2) + (HsumW'(sample_h1) << 1);
      times11_h2  <= (HsumW'(sample_h1) << 3) + ((HsumW'(sample_h1) << 1) + HsumW'(sample_h1));
      position_h2 <= position_h1;
    end
  end

  // horizontal filter
  // an even column closes the output column to its left and opens the next one. an odd last
  // column closes its own, and an even last column closes two, the second one a cycle later.
  logic h2_first;
  logic h2_even;

  assign h2_first = (position_h2.col == '0);
  assign h2_even = !position_h2.col[0];
  assign emit_h2 = valid_h2 && !h2_first && (h2_even || position_h2.col_last);
  assign pending_set = valid_h2 && !h2_first && h2_even && position_h2.col_last;

  always_ff @(posedge clk_i) begin
    if (valid_h2) begin
      if (h2_first) begin
        current_q   <= times11_h2;
        following_q <= times1_h2;
      end else if (h2_even) begin
        current_q   <= following_q + times6_h2;
        following_q <= times1_h2;
      end else begin
        current_q   <= current_q + times4_h2;
        following_q <= following_q + times4_h2;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_set) begin
      pending_hsum_q           <= following_q + times11_h2;
      pending_event_q.col      <= position_h2.col >> 1;
      pending_event_q.col_last <= 1'b1;
      pending_event_q.row      <= position_h2.row;
      pending_event_q.row_last <= position_h2.row_last;
      pending_event_q.drain    <= 1'b0;
    end
  end

  // extra last row of an odd-height level, read out once the last row has left the filter
  assign drain_start = valid_c && !event_c.drain && event_c.row_last && event_c.col_last &&
      !event_c.row[0];
  assign drain_issue = drain_q && drain_ready_i && !emit_h2 && !pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else if (flush_i || start_i) begin
      drain_q <= 1'b0;
    end else if (drain_start) begin
      drain_q <= 1'b1;
    end else if (drain_issue && (drain_col_q == drain_last_q)) begin
      drain_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_start) begin
      drain_col_q  <= '0;
      drain_last_q <= event_c.col;
      drain_row_q  <= event_c.row;
    end else if (drain_issue) begin
      drain_col_q <= drain_col_q + 1'b1;
    end
  end

  // column events
  assign load_r = emit_h2 || pending_q || drain_issue;

  always_ff @(posedge clk_i) begin
    if (emit_h2) begin
      event_r.col      <= position_h2.col[0] ? position_h2.col >> 1 : (position_h2.col >> 1) - 1'b1;
      event_r.col_last <= !h2_even;
      event_r.row      <= position_h2.row;
      event_r.row_last <= position_h2.row_last;
      event_r.drain    <= 1'b0;
      hsum_r           <= h2_even ? current_q + times1_h2 : current_q + times5_h2;
    end else if (pending_q) begin
      event_r <= pending_event_q;
      hsum_r  <= pending_hsum_q;
    end else if (drain_issue) begin
      event_r.col      <= drain_col_q;
      event_r.col_last <= (drain_col_q == drain_last_q);
      event_r.row      <= drain_row_q;
      event_r.row_last <= 1'b1;
      event_r.drain    <= 1'b1;
    end
  end

  // accumulator word per output column: lane (i mod 2) holds output row i
  // a column is read again no sooner than four cycles after its last read, so its word is always
  // written back first. g0 rows are at least 32 quads long, a coarser level emits rows only during
  // its even input rows, and an extra last row starts four cycles after the row before it.
  logic                read_r;
  logic [AccAddrW-1:0] read_addr;
  logic [   WordW-1:0] read_word;

  assign read_r    = valid_r && ((event_r.row != '0) || event_r.drain);
  assign read_addr = AccAddrW'(event_r.col);

  tcn_sram_1r1w #(
      .DEPTH    (MAX_OUT_WIDTH),
      .WIDTH    (WordW),
      .READ_HOLD(1'b0)
  ) u_acc_ram (
      .clk_i  (clk_i),
      .we_i   (valid_w && write_w),
      .wlane_i(1'b1),
      .waddr_i(col_w),
      .wdata_i(word_w),
      .re_i   (read_r),
      .raddr_i(read_addr),
      .rdata_o(read_word)
  );

  // vertical tap multiples
  always_ff @(posedge clk_i) begin
    if (valid_r) begin
      times1_d  <= AccW'(hsum_r);
      times4_d  <= AccW'(hsum_r) << 2;
      times5_d  <= (AccW'(hsum_r) << 2) + AccW'(hsum_r);
      times6_d  <= (AccW'(hsum_r) << 2) + (AccW'(hsum_r) << 1);
      times11_d <= (AccW'(hsum_r) << 3) + ((AccW'(hsum_r) << 1) + AccW'(hsum_r));
      event_d   <= event_r;
    end
  end

  // read data
  always_ff @(posedge clk_i) begin
    if (valid_d) begin
      word_c    <= read_word;
      times1_c  <= times1_d;
      times4_c  <= times4_d;
      times5_c  <= times5_d;
      times6_c  <= times6_d;
      times11_c <= times11_d;
      event_c   <= event_d;
    end
  end

  // accumulate
  logic [Lanes-1:0][AccW-1:0] lane;
  logic                       parity;
  logic [ AccW-1:0]           own;
  logic [ AccW-1:0]           other;
  logic [ AccW-1:0]           own_next;
  logic [ AccW-1:0]           other_next;
  logic [ AccW-1:0]           total;
  logic                       write_c;
  logic [ QY_W-1:0]           out_row;

  assign lane   = word_c;
  assign parity = event_c.row[1];
  assign own    = lane[parity];
  assign other  = lane[!parity];

  always_comb begin
    own_next   = own;
    other_next = other;
    total      = own;
    emit_c     = 1'b0;
    write_c    = 1'b1;
    out_row    = event_c.row >> 1;
    if (event_c.drain) begin
      emit_c  = 1'b1;
      write_c = 1'b0;
    end else if (event_c.row == '0) begin
      own_next   = times11_c;
      other_next = times1_c;
    end else if (!event_c.row[0]) begin
      // even row 2i closes output row i - 1 in the other lane, which then opens row i + 1
      emit_c     = 1'b1;
      total      = other + times1_c;
      out_row    = (event_c.row >> 1) - 1'b1;
      own_next   = own + (event_c.row_last ? times11_c : times6_c);
      other_next = times1_c;
    end else begin
      emit_c     = event_c.row_last;
      total      = own + times5_c;
      own_next   = own + times4_c;
      other_next = other + times4_c;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_c) begin
      write_w             <= write_c;
      col_w               <= AccAddrW'(event_c.col);
      word_w              <= parity ? {own_next, other_next} : {other_next, own_next};
      sample_w            <= G_W'((total + NormRound) >> NormShift);
      position_w.col      <= event_c.col;
      position_w.col_last <= event_c.col_last;
      position_w.row      <= event_c.drain ? event_c.row >> 1 : out_row;
      position_w.row_last <= event_c.row_last && (event_c.drain || event_c.row[0]);
    end
  end

  assign out_valid_o = emit_w;
  assign out_sample_o = sample_w;
  assign out_col_o = position_w.col;
  assign out_row_o = position_w.row;
  assign out_col_last_o = position_w.col_last;
  assign out_row_last_o = position_w.row_last;
  assign busy_o         = valid_h1 || valid_h2 || valid_r || pending_q || valid_d || valid_c ||
      valid_w || drain_q;

endmodule
