module tcn_dn_seq
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic [ WIDTH_W-1:0] frame_width_i,
    input logic [HEIGHT_W-1:0] frame_height_i,

    // merge tile headers
    input  logic      tile_valid_i,
    output logic      tile_ready_o,
    input  tcn_rect_t tile_i,

    // output rectangle of each tile, pushed as its stream starts
    input  logic      rect_space_i,
    output logic      rect_push_o,
    output tcn_rect_t rect_o,

    // merge pixels and output credit
    input  logic px_valid_i,
    output logic px_ready_o,
    input  logic credit_i,

    // one slot per issue
    output logic                                   issue_o,
    output tcn_dn_slot_t                           slot_o,
    output logic                                   line_read_o,
    output logic                                   threshold_read_o,
    output logic                                   row_read_o,
    output logic                                   column_read_o,
    output logic         [COLUMN_CARRY_ADDR_W-1:0] column_read_address_o,
    output logic                                   busy_o
);

  // geometry of a merge tile header
  logic                      first_row;
  logic                      first_column;
  logic                      last_row;
  logic                      last_column;
  logic         [ ROW_W-1:0] row_input_last;
  logic         [PAIR_W-1:0] pair_input_last;
  tcn_dn_geom_t              geometry;

  assign first_row       = (tile_i.y == '0);
  assign first_column    = (tile_i.x == '0);
  assign last_row        = (HEIGHT_W'(tile_i.y + HEIGHT_W'(tile_i.height)) == frame_height_i);
  assign last_column     = (WIDTH_W'(tile_i.x + WIDTH_W'(tile_i.width)) == frame_width_i);
  assign row_input_last  = ROW_W'(tile_i.height) + ROW_W'(TOP_ROWS - 1);
  assign pair_input_last = PAIR_W'(tile_i.width >> 1) + PAIR_W'(LEFT_PAIRS - 1);

  always_comb begin
    geometry = '0;
    geometry.row_first = first_row ? ROW_W'(TOP_ROWS) : '0;
    geometry.row_input_last = row_input_last;
    geometry.row_last = last_row ? row_input_last + ROW_W'(REACH_ROWS) : row_input_last;
    geometry.pair_first = first_column ? PAIR_W'(LEFT_PAIRS) : '0;
    geometry.pair_input_last = pair_input_last;
    geometry.pair_last = last_column ? pair_input_last + PAIR_W'(REACH_PAIRS) : pair_input_last;
    geometry.center_row_first = first_row ? ROW_W'(TOP_ROWS) : ROW_W'(TOP_ROWS - SHIFT_ROWS);
    geometry.center_row_last = last_row ? row_input_last : ROW_W'(TOP_ROWS + TILE - SHIFT_ROWS - 1);
    geometry.center_pair_first = first_column ? PAIR_W'(LEFT_PAIRS) : PAIR_W'(LEFT_PAIRS - SHIFT_PAIRS);
    geometry.center_pair_last  = last_column ? pair_input_last
                                              : PAIR_W'(LEFT_PAIRS + TILE_PAIRS - SHIFT_PAIRS - 1);
    geometry.emit_row_first = geometry.center_row_first + ROW_W'(REACH_ROWS);
    geometry.emit_row_last = geometry.center_row_last + ROW_W'(REACH_ROWS);
    geometry.emit_pair_first = geometry.center_pair_first + PAIR_W'(REACH_PAIRS);
    geometry.emit_pair_last = geometry.center_pair_last + PAIR_W'(REACH_PAIRS);
    geometry.top_edge = first_row;
    geometry.bottom_edge = last_row;
    geometry.left_edge = first_column;
    geometry.right_edge = last_column;
    geometry.column_base = ROW_CARRY_ADDR_W'(tile_i.x >> 1) - ROW_CARRY_ADDR_W'(LEFT_PAIRS);
    geometry.column_half = tile_i.x[$clog2(TILE)];
    geometry.rect.x = first_column ? '0 : tile_i.x - WIDTH_W'(2 * SHIFT_PAIRS);
    geometry.rect.y = first_row ? '0 : tile_i.y - HEIGHT_W'(SHIFT_ROWS);
    geometry.rect.width = RECT_DIM_W'({
      geometry.center_pair_last - geometry.center_pair_first + 1'b1, 1'b0
    });
    geometry.rect.height = RECT_DIM_W'(geometry.center_row_last - geometry.center_row_first + 1'b1);
    geometry.rect.last = tile_i.last;
  end

  // next tile, taken ahead so that streams follow without a gap
  logic         next_valid_q;
  tcn_dn_geom_t next_q;
  logic         tile_take;

  assign tile_ready_o = !next_valid_q;
  assign tile_take    = tile_valid_i && !next_valid_q;

  always_ff @(posedge clk_i) begin
    if (tile_take) begin
      next_q <= geometry;
    end
  end

  // slot counters
  logic                                    active_q;
  // the first slot and the rectangle of a tile are read from the next tile as it starts
  // verilator lint_off UNUSEDSIGNAL
  tcn_dn_geom_t                            geometry_q;
  // verilator lint_on UNUSEDSIGNAL
  logic         [               ROW_W-1:0] row_q;
  logic         [              PAIR_W-1:0] pair_q;
  logic         [COLUMN_CARRY_COUNT_W-1:0] column_read_count_q;
  logic         [COLUMN_CARRY_COUNT_W-1:0] column_write_count_q;
  logic                                    advance;
  logic                                    at_end;
  logic                                    start;

  assign at_end = (row_q == geometry_q.row_last) && (pair_q == geometry_q.pair_last);
  assign start  = (!active_q || (advance && at_end)) && next_valid_q && rect_space_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      next_valid_q <= 1'b0;
    end else if (clear_i) begin
      active_q     <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
      end else if (advance && at_end) begin
        active_q <= 1'b0;
      end
      if (tile_take) begin
        next_valid_q <= 1'b1;
      end else if (start) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      geometry_q <= next_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      row_q  <= next_q.row_first;
      pair_q <= next_q.pair_first;
    end else if (advance) begin
      if (pair_q == geometry_q.pair_last) begin
        row_q  <= row_q + 1'b1;
        pair_q <= geometry_q.pair_first;
      end else begin
        pair_q <= pair_q + 1'b1;
      end
    end
  end

  assign rect_push_o = start;
  assign rect_o      = next_q.rect;

  // slot of the current position
  logic         input_row;
  logic         input_pair;
  logic         input_slot;
  logic         center_row;
  logic         center_pair;
  logic         emit_row;
  logic         emit_pair;
  tcn_dn_slot_t slot;

  assign input_row = (row_q <= geometry_q.row_input_last);
  assign input_pair = (pair_q <= geometry_q.pair_input_last);
  assign input_slot = input_row && input_pair;
  assign center_row  = (row_q >= geometry_q.center_row_first)
                    && (row_q <= geometry_q.center_row_last);
  assign center_pair = (pair_q >= geometry_q.center_pair_first)
                    && (pair_q <= geometry_q.center_pair_last);
  assign emit_row = (row_q >= geometry_q.emit_row_first) && (row_q <= geometry_q.emit_row_last);
  assign emit_pair   = (pair_q >= geometry_q.emit_pair_first)
                    && (pair_q <= geometry_q.emit_pair_last);

  always_comb begin
    slot      = '0;
    slot.row  = row_q;
    slot.pair = pair_q;
    if (!input_slot) begin
      slot.source = SOURCE_NONE;
    end else if (pair_q < PAIR_W'(LEFT_PAIRS)) begin
      slot.source = SOURCE_COLUMN_CARRY;
    end else if (row_q < ROW_W'(TOP_ROWS)) begin
      slot.source = SOURCE_ROW_CARRY;
    end else begin
      slot.source = SOURCE_MERGE;
    end
    slot.line_write = input_slot;
    slot.column_write = input_slot && !geometry_q.right_edge && (pair_q >= PAIR_W'(TILE_PAIRS));
    slot.column_address = {!geometry_q.column_half, column_write_count_q};
    slot.row_write = input_slot && !geometry_q.bottom_edge && (row_q >= ROW_W'(TILE))
                  && (pair_q >= PAIR_W'(LEFT_PAIRS));
    slot.row_address = geometry_q.column_base + ROW_CARRY_ADDR_W'(pair_q);
    slot.center_next = input_slot && center_row && center_pair;
    slot.window = emit_row;
    slot.emit = emit_row && emit_pair;
    slot.last = slot.emit && (row_q == geometry_q.emit_row_last)
             && (pair_q == geometry_q.emit_pair_last);
    slot.edges.top.mirror = geometry_q.top_edge && (row_q >= ROW_W'(TOP_ROWS + REACH_ROWS))
                       && (row_q < ROW_W'(TOP_ROWS + 2 * REACH_ROWS));
    slot.edges.top.distance = row_q[1:0];
    slot.edges.bottom.mirror = geometry_q.bottom_edge && !input_row;
    slot.edges.bottom.distance = 2'(geometry_q.row_last - row_q);
    slot.edges.left.mirror = geometry_q.left_edge && (pair_q >= PAIR_W'(LEFT_PAIRS + REACH_PAIRS))
                        && (pair_q < PAIR_W'(LEFT_PAIRS + 2 * REACH_PAIRS));
    slot.edges.left.distance = {1'b0, pair_q[0]};
    slot.edges.right.mirror = geometry_q.right_edge && !input_pair;
    slot.edges.right.distance = 2'(geometry_q.pair_last - pair_q);
  end

  // a merge slot waits for its pixel and an emitting slot for output space
  logic needs_pixel;

  assign needs_pixel = (slot.source == SOURCE_MERGE);
  assign advance = active_q && (!needs_pixel || px_valid_i) && (!slot.emit || credit_i);
  assign px_ready_o = active_q && needs_pixel && (!slot.emit || credit_i);

  assign issue_o = advance;
  assign slot_o = slot;
  assign line_read_o = advance && emit_row && input_pair;
  assign threshold_read_o = advance && emit_row && center_pair;
  assign row_read_o = advance && (slot.source == SOURCE_ROW_CARRY);
  assign column_read_o = advance && (slot.source == SOURCE_COLUMN_CARRY);
  assign column_read_address_o = {geometry_q.column_half, column_read_count_q};
  assign busy_o = active_q || next_valid_q;

  // column carry positions, in stream order within a tile
  always_ff @(posedge clk_i) begin
    if (start) begin
      column_read_count_q  <= '0;
      column_write_count_q <= '0;
    end else begin
      if (column_read_o) begin
        column_read_count_q <= column_read_count_q + 1'b1;
      end
      if (advance && slot.column_write) begin
        column_write_count_q <= column_write_count_q + 1'b1;
      end
    end
  end

endmodule
