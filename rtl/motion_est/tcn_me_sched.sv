module tcn_me_sched
  import tcn_pkg::*;
  import tcn_me_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            start_i,
    input  tcn_job_t                        jc_mg_job_i,
    output logic                            load_valid_o,
    input  logic                            load_ready_i,
    output tcn_me_load_t                    load_o,
    input  logic                            load_done_i,
    output logic                            search_valid_o,
    input  logic                            search_ready_i,
    output tcn_me_search_t                  search_o,
    input  logic                            result_valid_i,
    input  tcn_me_result_t                  result_i,
    output logic                            vec_valid_o,
    input  logic                            vec_ready_i,
    output tcn_vec_t       [MAX_FRAMES-1:0] vec_o,
    output logic                            busy_o
);


  typedef enum logic [3:0] {
    StIdle,
    StTile,
    StItem,
    StRefBase,
    StRefLoad,
    StRefWait,
    StAltSelect,
    StPredRead,
    StPredLatch,
    StSeedSelect,
    StAltLoad,
    StAltWait,
    StSearch,
    StFinish
  } state_e;

  // searches of one tile, in this order
  typedef enum logic [2:0] {
    ItemG3First = 3'd0,
    ItemG3Right = 3'd1,
    ItemG3Below = 3'd2,
    ItemG2First = 3'd3,
    ItemG2Ahead = 3'd4,
    ItemG1      = 3'd5
  } item_e;

  typedef struct packed {
    logic [FRAME_W-1:0] ref_index;
    logic [COUNT_W-1:0] frames;
    logic [AXI_ADDR_W-1:0] in_base;
    logic [31:0] frame_pitch;
    logic [CEIL_W-1:0] ceiling;
    logic [MARGIN_W-1:0] margin;
    tcn_layout_t layout;
  } job_t;

  typedef struct packed {
    logic signed [COORD_W-1:0] x;
    logic signed [COORD_W-1:0] y;
  } point_t;

  state_e state_q;
  job_t job_q;
  item_e item_q;
  item_e item_first;
  item_e item_after;
  logic [ItemG1:0] items_needed;
  tcn_me_level_e level_q;
  logic [TILE_ROW_W-1:0] tile_row_q;
  logic [TILE_COL_W-1:0] tile_col_q;
  logic [TILE_ROW_W-1:0] block_a_q;
  logic [TILE_COL_W-1:0] block_b_q;
  logic [FRAME_W:0] alt_q;
  logic [FRAME_W-1:0] alt;
  logic alt_last;
  logic last_tile;

  // G3 and G2 grids
  logic [GRID_W-1:0] g3_rows;
  logic [GRID_W-1:0] g3_cols;
  logic [GRID_W-1:0] tile_a3;
  logic [GRID_W-1:0] tile_b3;
  logic g3_corner;
  logic [GRID_W-1:0] g2_rows;
  logic [GRID_W-1:0] g2_cols;
  logic [GRID_W-1:0] g2_half;
  logic [GRID_W-1:0] ahead_a;
  logic [GRID_W-1:0] ahead_b;

  // level geometry
  logic [31:0] level_offset;
  logic [15:0] level_stride;
  logic [WIDTH_W-1:0] level_width;
  logic [HEIGHT_W-1:0] level_height;
  logic [2:0] radius;
  logic wide;
  logic [COORD_W-1:0] block_row;
  logic [COORD_W-1:0] block_col;
  logic [4:0] rows_in_q;
  logic [4:0] cols_in_q;
  logic [N_W-1:0] pixels_q;
  logic [34:0] frame_offset_q;

  // seeds and vectors
  logic [1:0] read_index_q;
  tcn_vec_t [SEEDS-1:0] seed;
  logic [SEEDS:0] seed_skip;
  logic [1:0] seed_index_q;
  logic [1:0] seeds_last;
  logic later_seed;
  logic segment_q;
  tcn_vec_t final_vec_q;
  tcn_vec_t fallback;
  tcn_vec_t g1_fallback;
  tcn_vec_t [MAX_FRAMES-1:0] left_q;
  tcn_vec_t [MAX_FRAMES-1:0] row_first_q;
  tcn_vec_t [MAX_FRAMES-1:0] vec_set_q;
  point_t pred_q;

  // search in flight
  logic search_busy_q;
  logic search_last_q;
  logic store_q;
  logic bank_q;
  logic ref_bank_q;
  logic handoff;
  logic hazard;
  logic [FRAME_W-1:0] search_alt_q;
  tcn_me_level_e search_level_q;
  logic [TILE_ROW_W-1:0] search_block_a_q;
  logic [TILE_COL_W-1:0] search_block_b_q;
  logic search_push_q;
  tcn_vec_t search_fallback_q;
  logic push_pending_q;
  point_t left;
  point_t left_step;
  logic left_exists;
  logic left_in_window;

  function automatic logic signed [COORD_W-1:0] widen(logic signed [VEC_W-1:0] value);
    return COORD_W'(value);
  endfunction

  function automatic logic [4:0] block_extent(logic [COORD_W-1:0] start, logic [COORD_W-1:0] size,
                                              logic large_block);
    logic [COORD_W-1:0] room;
    room = size - start;
    if (large_block) begin
      return (room > 16) ? 5'd16 : 5'(room);
    end
    return (room > 8) ? 5'd8 : 5'(room);
  endfunction

  assign alt = alt_q[FRAME_W-1:0];
  assign alt_last = (alt_q + 1'b1 == (FRAME_W + 1)'(job_q.frames))
                    || ((alt_q + 1'b1 == (FRAME_W + 1)'(job_q.ref_index))
                        && (alt_q + (FRAME_W + 1)'(2) == (FRAME_W + 1)'(job_q.frames)));
  assign last_tile = (32'(tile_row_q) == 32'(job_q.layout.tile_rows) - 1)
                     && (32'(tile_col_q) == 32'(job_q.layout.tile_cols) - 1);

  // searches of this tile
  assign g3_rows = (GRID_W'(job_q.layout.tile_rows) + GRID_W'(7)) >> 3;
  assign g3_cols = (GRID_W'(job_q.layout.tile_cols) + GRID_W'(7)) >> 3;
  assign tile_a3 = GRID_W'(tile_row_q >> 3);
  assign tile_b3 = GRID_W'(tile_col_q >> 3);
  assign g3_corner = (tile_row_q[2:0] == '0) && (tile_col_q[2:0] == '0);

  assign g2_rows = (GRID_W'(job_q.layout.tile_rows) + 1'b1) >> 1;
  assign g2_cols = (GRID_W'(job_q.layout.tile_cols) + 1'b1) >> 1;
  assign g2_half = (g2_cols + 1'b1) >> 1;
  assign ahead_a = GRID_W'(tile_row_q >> 1) + 1'b1;
  assign ahead_b = tile_row_q[0] ? g2_half + GRID_W'(tile_col_q >> 2) : GRID_W'(tile_col_q >> 2);

  // G3 runs a block row ahead, and a block ahead along the first row, so that a G2 block finds
  // the seeds below and to its right. G2 also runs a block row ahead, one block every four
  // tiles over two tile rows, which keeps blocks with three seeds under the merge's rate.
  assign items_needed[ItemG3First] = g3_corner && (tile_row_q == '0) && (tile_col_q == '0);
  assign items_needed[ItemG3Right] = g3_corner && (tile_row_q == '0) && (tile_b3 + 1'b1 < g3_cols);
  assign items_needed[ItemG3Below] = g3_corner && (tile_a3 + 1'b1 < g3_rows);
  assign items_needed[ItemG2First] = (tile_row_q == '0) && !tile_col_q[0];
  assign items_needed[ItemG2Ahead] = (tile_col_q[1:0] == '0) && (ahead_a < g2_rows)
                                     && (ahead_b < (tile_row_q[0] ? g2_cols : g2_half));
  assign items_needed[ItemG1] = 1'b1;

  always_comb begin
    item_first = ItemG1;
    item_after = ItemG1;
    for (int item = int'(ItemG1) - 1; item >= 0; item--) begin
      if (items_needed[item]) begin
        item_first = item_e'(item);
        if (3'(item) > item_q) begin
          item_after = item_e'(item);
        end
      end
    end
  end

  always_comb begin
    unique case (level_q)
      LEVEL_G3: begin
        level_offset = job_q.layout.g3_offset;
        level_stride = job_q.layout.g3_stride;
        level_width  = job_q.layout.g3_width;
        level_height = job_q.layout.g3_height;
        radius       = 3'd4;
        wide         = 1'b0;
      end
      LEVEL_G2: begin
        level_offset = job_q.layout.g2_offset;
        level_stride = job_q.layout.g2_stride;
        level_width  = job_q.layout.g2_width;
        level_height = job_q.layout.g2_height;
        radius       = 3'd2;
        wide         = 1'b0;
      end
      default: begin
        level_offset = job_q.layout.g1_offset;
        level_stride = job_q.layout.g1_stride;
        level_width  = job_q.layout.g1_width;
        level_height = job_q.layout.g1_height;
        radius       = 3'd2;
        wide         = 1'b1;
      end
    endcase
  end

  assign block_row = wide ? COORD_W'({block_a_q, 4'd0}) : COORD_W'({block_a_q, 3'd0});
  assign block_col = wide ? COORD_W'({block_b_q, 4'd0}) : COORD_W'({block_b_q, 3'd0});

  // tile and item sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      item_q       <= ItemG1;
      level_q      <= LEVEL_G3;
      tile_row_q   <= '0;
      tile_col_q   <= '0;
      alt_q        <= '0;
      read_index_q <= '0;
      seed_index_q <= '0;
    end else if (flush_i) begin
      state_q      <= StIdle;
      item_q       <= ItemG1;
      level_q      <= LEVEL_G3;
      tile_row_q   <= '0;
      tile_col_q   <= '0;
      alt_q        <= '0;
      read_index_q <= '0;
      seed_index_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q    <= StTile;
            tile_row_q <= '0;
            tile_col_q <= '0;
          end
        end
        StTile: begin
          state_q <= StItem;
          item_q  <= item_first;
        end
        StItem: begin
          state_q <= StRefBase;
          unique case (item_q)
            ItemG1: level_q <= LEVEL_G1;
            ItemG2First, ItemG2Ahead: level_q <= LEVEL_G2;
            default: level_q <= LEVEL_G3;
          endcase
        end
        StRefBase: state_q <= StRefLoad;
        StRefLoad: begin
          if (load_ready_i) begin
            state_q <= StRefWait;
          end
        end
        StRefWait: begin
          if (load_done_i) begin
            state_q <= StAltSelect;
            alt_q   <= '0;
          end
        end
        StAltSelect: begin
          if (alt_q == (FRAME_W + 1)'(job_q.frames)) begin
            if (item_q != ItemG1) begin
              state_q <= StItem;
              item_q  <= item_after;
            end else if (last_tile) begin
              state_q <= StFinish;
            end else begin
              state_q <= StTile;
              if (32'(tile_col_q) == 32'(job_q.layout.tile_cols) - 1) begin
                tile_col_q <= '0;
                tile_row_q <= tile_row_q + 1'b1;
              end else begin
                tile_col_q <= tile_col_q + 1'b1;
              end
            end
          end else if (alt == job_q.ref_index) begin
            alt_q <= alt_q + 1'b1;
          end else if (!hazard) begin
            state_q      <= StPredRead;
            read_index_q <= '0;
          end
        end
        StPredRead: begin
          read_index_q <= read_index_q + 1'b1;
          if (read_index_q == seeds_last) begin
            state_q <= StPredLatch;
          end
        end
        StPredLatch: begin
          state_q      <= StSeedSelect;
          seed_index_q <= '0;
        end
        StSeedSelect: begin
          if (seed_index_q > seeds_last) begin
            state_q <= StAltSelect;
            alt_q   <= alt_q + 1'b1;
          end else if (seed_skip[seed_index_q]) begin
            seed_index_q <= seed_index_q + 1'b1;
          end else begin
            state_q <= StAltLoad;
          end
        end
        StAltLoad: begin
          if (load_ready_i) begin
            state_q <= StAltWait;
          end
        end
        StAltWait: begin
          if (load_done_i) begin
            state_q <= StSearch;
          end
        end
        StSearch: begin
          if (handoff) begin
            state_q      <= StSeedSelect;
            seed_index_q <= seed_index_q + 1'b1;
          end
        end
        StFinish: begin
          if (!search_busy_q && !push_pending_q) begin
            state_q <= StIdle;
          end
        end
        default:   state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == StIdle) && start_i) begin
      job_q <= '{
          ref_index: jc_mg_job_i.desc.ref_index,
          frames: jc_mg_job_i.desc.frames,
          in_base: jc_mg_job_i.desc.in_base,
          frame_pitch: jc_mg_job_i.desc.frame_pitch,
          ceiling: jc_mg_job_i.desc.ceiling,
          margin: jc_mg_job_i.desc.align_margin,
          layout: jc_mg_job_i.layout
      };
    end
  end

  // block of the item
  always_ff @(posedge clk_i) begin
    if (state_q == StItem) begin
      unique case (item_q)
        ItemG3First: begin
          block_a_q <= '0;
          block_b_q <= '0;
        end
        ItemG3Right: begin
          block_a_q <= '0;
          block_b_q <= TILE_COL_W'(tile_b3 + 1'b1);
        end
        ItemG3Below: begin
          block_a_q <= TILE_ROW_W'(tile_a3 + 1'b1);
          block_b_q <= TILE_COL_W'(tile_b3);
        end
        ItemG2First: begin
          block_a_q <= '0;
          block_b_q <= tile_col_q >> 1;
        end
        ItemG2Ahead: begin
          block_a_q <= TILE_ROW_W'(ahead_a);
          block_b_q <= TILE_COL_W'(ahead_b);
        end
        default: begin
          block_a_q <= tile_row_q;
          block_b_q <= tile_col_q;
        end
      endcase
    end
  end

  // block extent and frame offset
  always_ff @(posedge clk_i) begin
    if (state_q == StRefBase) begin
      rows_in_q      <= block_extent(block_row, COORD_W'(level_height), wide);
      cols_in_q      <= block_extent(block_col, COORD_W'(level_width), wide);
      frame_offset_q <= 35'(job_q.ref_index) * 35'(job_q.frame_pitch);
    end else if (state_q == StPredRead) begin
      frame_offset_q <= 35'(alt) * 35'(job_q.frame_pitch);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StRefLoad) begin
      pixels_q <= rows_in_q * cols_in_q;
    end
  end

  // window loads
  assign load_valid_o = (state_q == StRefLoad) || (state_q == StAltLoad);

  always_comb begin
    load_o.base         = job_q.in_base + AXI_ADDR_W'(frame_offset_q) + AXI_ADDR_W'(level_offset);
    load_o.stride       = level_stride;
    load_o.level_width  = level_width;
    load_o.level_height = level_height;
    load_o.to_ref       = (state_q == StRefLoad);
    load_o.bank         = (state_q == StRefLoad) ? ref_bank_q : bank_q;
    load_o.frame        = alt;
    load_o.wide         = wide;
    load_o.level        = level_q;
    load_o.slot         = seed_index_q;
    load_o.keep         = (state_q == StAltLoad) && (level_q != LEVEL_G3);
    load_o.reuse        = load_o.keep && ((level_q == LEVEL_G2) || (tile_col_q != '0));
    if (state_q == StRefLoad) begin
      load_o.row_start = block_row;
      load_o.col_start = block_col;
      load_o.rows      = wide ? ROW_W'(16) : ROW_W'(8);
      load_o.cols      = wide ? COL_W'(16) : COL_W'(8);
    end else begin
      load_o.row_start = block_row + pred_q.y - COORD_W'(radius);
      load_o.col_start = block_col + pred_q.x - COORD_W'(radius);
      load_o.rows      = wide ? ROW_W'(20) : (level_q == LEVEL_G3) ? ROW_W'(16) : ROW_W'(12);
      load_o.cols      = wide ? COL_W'(20) : (level_q == LEVEL_G3) ? COL_W'(16) : COL_W'(12);
    end
  end

  // seeds, fallback and stored vectors
  always_comb begin
    if (tile_col_q != '0) begin
      g1_fallback = left_q[alt];
    end else if (tile_row_q != '0) begin
      g1_fallback = row_first_q[alt];
    end else begin
      g1_fallback = '0;
    end
  end

  tcn_me_vectors u_vectors (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .level_i        (level_q),
      .block_a_i      (block_a_q),
      .block_b_i      (block_b_q),
      .g3_rows_i      (g3_rows),
      .g3_cols_i      (g3_cols),
      .frame_i        (alt),
      .read_i         (state_q == StPredRead),
      .read_index_i   (read_index_q),
      .g1_fallback_i  (g1_fallback),
      .write_i        (store_q),
      .write_level_i  (search_level_q),
      .write_block_a_i(search_block_a_q),
      .write_block_b_i(search_block_b_q),
      .write_frame_i  (search_alt_q),
      .write_vec_i    (final_vec_q),
      .seed_o         (seed),
      .seed_skip_o    (seed_skip),
      .fallback_o     (fallback)
  );

  assign seeds_last = (level_q == LEVEL_G2) ? 2'd2 : 2'd0;

  always_comb begin
    later_seed = 1'b0;
    for (int index = 1; index < SEEDS; index++) begin
      if ((2'(index) > seed_index_q) && (2'(index) <= seeds_last) && !seed_skip[index]) begin
        later_seed = 1'b1;
      end
    end
  end


  always_ff @(posedge clk_i) begin
    if ((state_q == StSeedSelect) && (seed_index_q <= seeds_last)) begin
      pred_q <= '{x: widen(seed[seed_index_q].dx) <<< 2, y: widen(seed[seed_index_q].dy) <<< 2};
    end
  end

  // searches
  // the left block's vector, at G2 the fallback read from the block store
  assign left = (level_q == LEVEL_G1) ? '{x: widen(left_q[alt].dx), y: widen(left_q[alt].dy)}
                                      : '{x: widen(fallback.dx), y: widen(fallback.dy)};
  assign left_step = '{x: left.x - pred_q.x, y: left.y - pred_q.y};
  assign left_exists = (level_q == LEVEL_G1) ? (tile_col_q != '0)
                                             : (level_q == LEVEL_G2) && (block_b_q != '0);
  assign left_in_window = left_exists
                          && (left_step.x >= -2) && (left_step.x <= 2)
                          && (left_step.y >= -2) && (left_step.y <= 2)
                          && ((level_q != LEVEL_G1)
                              || ((left.x >= -G1_LIMIT) && (left.x <= G1_LIMIT)
                                  && (left.y >= -G1_LIMIT) && (left.y <= G1_LIMIT)));

  // the next item's windows load while the last search of an item runs, but its vector reads
  // wait for a search of the same frame, which may store the vector they need. a G1 search also
  // waits until the tile before has pushed its vector set.
  assign hazard = search_busy_q && (search_alt_q == alt);
  assign search_valid_o = (state_q == StSearch) && !search_busy_q
                          && !((level_q == LEVEL_G1) && push_pending_q);
  assign handoff = search_valid_o && search_ready_i;
  assign search_o = '{
          first: !segment_q,
          last: !later_seed,
          bank: bank_q,
          ref_bank: ref_bank_q,
          wide: wide,
          limit: (level_q == LEVEL_G1),
          radius: radius,
          rows_in: rows_in_q,
          cols_in: cols_in_q,
          pixels: pixels_q,
          pred_x: pred_q.x,
          pred_y: pred_q.y,
          left_in_window: left_in_window,
          left_dx: 4'(left_step.x),
          left_dy: 4'(left_step.y),
          margin: (level_q == LEVEL_G1) ? job_q.margin : job_q.margin >> 2,
          ceiling: job_q.ceiling
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_busy_q <= 1'b0;
      search_last_q <= 1'b0;
      segment_q     <= 1'b0;
      store_q       <= 1'b0;
      bank_q        <= 1'b0;
      ref_bank_q    <= 1'b0;
    end else if (flush_i) begin
      search_busy_q <= 1'b0;
      search_last_q <= 1'b0;
      segment_q     <= 1'b0;
      store_q       <= 1'b0;
      bank_q        <= 1'b0;
      ref_bank_q    <= 1'b0;
    end else begin
      if (state_q == StItem) begin
        ref_bank_q <= !ref_bank_q;
      end
      store_q <= search_busy_q && result_valid_i && search_last_q;
      if (state_q == StPredRead) begin
        segment_q <= 1'b0;
      end else if (handoff) begin
        segment_q <= 1'b1;
      end
      if (handoff) begin
        search_busy_q <= 1'b1;
        search_last_q <= !later_seed;
        bank_q        <= !bank_q;
      end else if (store_q || (result_valid_i && !search_last_q)) begin
        search_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (handoff) begin
      search_alt_q      <= alt;
      search_level_q    <= level_q;
      search_block_a_q  <= block_a_q;
      search_block_b_q  <= block_b_q;
      search_push_q     <= (level_q == LEVEL_G1) && alt_last;
      search_fallback_q <= fallback;
    end
  end

  // final vector
  always_ff @(posedge clk_i) begin
    if (search_busy_q && result_valid_i && search_last_q) begin
      if (result_i.left_kept) begin
        final_vec_q <= (search_level_q == LEVEL_G1) ? left_q[search_alt_q] : search_fallback_q;
      end else if (result_i.best_valid) begin
        final_vec_q.dx <= VEC_W'(result_i.best_x);
        final_vec_q.dy <= VEC_W'(result_i.best_y);
      end else begin
        final_vec_q <= search_fallback_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_q && (search_level_q == LEVEL_G1)) begin
      left_q[search_alt_q] <= final_vec_q;
      if (search_block_b_q == '0) begin
        row_first_q[search_alt_q] <= final_vec_q;
      end
    end
  end

  // vector set of a tile, pushed once its last frame is stored
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_set_q      <= '0;
      push_pending_q <= 1'b0;
    end else if (flush_i) begin
      vec_set_q      <= '0;
      push_pending_q <= 1'b0;
    end else if (push_pending_q) begin
      if (vec_ready_i) begin
        vec_set_q      <= '0;
        push_pending_q <= 1'b0;
      end
    end else if (store_q && (search_level_q == LEVEL_G1)) begin
      vec_set_q[search_alt_q] <= final_vec_q;
      push_pending_q          <= search_push_q;
    end
  end

  assign vec_valid_o = push_pending_q;
  assign vec_o       = vec_set_q;
  assign busy_o      = (state_q != StIdle);

endmodule
