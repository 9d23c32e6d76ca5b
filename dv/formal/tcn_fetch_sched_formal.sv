module tcn_fetch_sched_formal
  import tcn_pkg::*;
  import tcn_fetch_pkg::*;
#(
    parameter int unsigned WIDTH_LIMIT  = MAX_WIDTH,
    parameter int unsigned HEIGHT_LIMIT = MAX_HEIGHT
) (
    input logic clk_i,

    // free inputs chosen by the solver
    input logic                flush_i,
    input logic                start_i,
    input logic [ WIDTH_W-1:0] width_i,
    input logic [HEIGHT_W-1:0] height_i,
    input logic [ COUNT_W-1:0] frames_i,
    input logic [ FRAME_W-1:0] ref_i,
    input logic                tile_ready_i,
    input logic                req_ready_i,
    input logic                win_ready_i,
    input logic                win_done_i,
    input logic [  SLOT_W-1:0] free_slots_i
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // job with the tile grid and raw layout of the frame size
  logic           [TILE_COL_W:0] columns;
  logic           [TILE_ROW_W:0] rows;
  tcn_fetch_job_t                job;

  assign columns = (TILE_COL_W + 1)'((32'(width_i) + TILE - 1) / TILE);
  assign rows    = (TILE_ROW_W + 1)'((32'(height_i) + TILE - 1) / TILE);

  always_comb begin
    job             = '0;
    job.width       = width_i;
    job.height      = height_i;
    job.frames      = frames_i;
    job.ref_index   = ref_i;
    job.in_base     = AXI_ADDR_W'(32'h0001_0000);
    job.frame_pitch = 32'h0100_0000;
    job.raw_stride  = 16'((3 * 32'(width_i) / 2 + 63) / 64 * 64);
    job.tile_cols   = columns;
    job.tile_rows   = rows;
  end

  // design under test
  logic           vec_ready;
  logic           tile_valid;
  tcn_tile_t      tile;
  logic           req_valid;
  tcn_fetch_req_t req;
  logic           win_valid;
  tcn_fetch_win_t win;
  logic           busy;

  tcn_fetch_sched u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     (start_i),
      .job_i       (job),
      .vec_valid_i (1'b0),
      .vec_ready_o (vec_ready),
      .vec_i       ('0),
      .tile_valid_o(tile_valid),
      .tile_ready_i(tile_ready_i),
      .tile_o      (tile),
      .req_valid_o (req_valid),
      .req_ready_i (req_ready_i),
      .req_o       (req),
      .win_valid_o (win_valid),
      .win_ready_i (win_ready_i),
      .win_o       (win),
      .win_done_i  (win_done_i),
      .free_slots_i(free_slots_i),
      .busy_o      (busy)
  );

  // windows handed out and not yet done
  logic [3:0] windows_q;
  logic       win_fire;
  logic       tile_fire;

  assign win_fire  = win_valid && win_ready_i;
  assign tile_fire = tile_valid && tile_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windows_q <= '0;
    end else if (flush_i) begin
      windows_q <= '0;
    end else begin
      windows_q <= windows_q + 4'(win_fire) - 4'(win_done_i);
    end
  end

  // environment
  // The merge stage takes every header of a job before the next job starts, so a
  // start comes only with the header queue empty.
  always_comb begin
    if (!rst_ni) begin
      assume (!flush_i && !start_i);
    end
    if (start_i) begin
      assume (!busy && !flush_i && !tile_valid);
      assume (width_i[0] == 1'b0 && 32'(width_i) >= MIN_SIZE && 32'(width_i) <= WIDTH_LIMIT);
      assume (height_i[0] == 1'b0 && 32'(height_i) >= MIN_SIZE && 32'(height_i) <= HEIGHT_LIMIT);
      assume (32'(frames_i) >= 2 && 32'(frames_i) <= MAX_FRAMES);
      assume (COUNT_W'(ref_i) < frames_i);
    end
    if (win_done_i) begin
      assume (windows_q != '0);
    end
  end

  // job as started
  logic [ WIDTH_W-1:0] width_q;
  logic [HEIGHT_W-1:0] height_q;
  logic [ COUNT_W-1:0] frames_q;
  logic [ FRAME_W-1:0] ref_q;
  logic [TILE_COL_W:0] columns_q;
  logic [TILE_ROW_W:0] rows_q;
  logic                job_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_seen_q <= 1'b0;
    end else if (flush_i) begin
      job_seen_q <= 1'b0;
    end else if (start_i) begin
      job_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      width_q   <= width_i;
      height_q  <= height_i;
      frames_q  <= frames_i;
      ref_q     <= ref_i;
      columns_q <= columns;
      rows_q    <= rows;
    end
  end

  // reference walk over the tiles and the windows of each tile
  typedef struct packed {
    logic [TILE_INDEX_W-1:0] index;
    logic [TILE_COL_W-1:0]   column;
    logic [TILE_ROW_W-1:0]   row;
  } place_t;

  function automatic logic final_column_at(place_t place);
    return (TILE_COL_W + 1)'(place.column) == columns_q - 1'b1;
  endfunction

  function automatic logic final_row_at(place_t place);
    return (TILE_ROW_W + 1)'(place.row) == rows_q - 1'b1;
  endfunction

  function automatic place_t advance(place_t place);
    place_t next;
    next = '0;
    if (!(final_column_at(place) && final_row_at(place))) begin
      next.index = place.index + 1'b1;
      if (final_column_at(place)) begin
        next.row = place.row + 1'b1;
      end else begin
        next.column = place.column + 1'b1;
        next.row    = place.row;
      end
    end
    return next;
  endfunction

  function automatic tcn_tile_t header_at(place_t place);
    tcn_tile_t        header;
    logic      [15:0] width_left;
    logic      [15:0] height_left;
    width_left    = 16'(width_q) - {place.column, 5'b0};
    height_left   = 16'(height_q) - {place.row, 5'b0};
    header        = '0;
    header.index  = place.index;
    header.col    = place.column;
    header.row    = place.row;
    header.width  = TILE_DIM_W'((width_left < 16'(TILE)) ? width_left : 16'(TILE));
    header.height = TILE_DIM_W'((height_left < 16'(TILE)) ? height_left : 16'(TILE));
    header.last   = final_column_at(place) && final_row_at(place);
    return header;
  endfunction

  function automatic logic [FRAME_W-1:0] window_frame_at(logic [COUNT_W-1:0] window);
    if (window == '0) begin
      return ref_q;
    end
    if (window <= COUNT_W'(ref_q)) begin
      return FRAME_W'(window - 1'b1);
    end
    return FRAME_W'(window);
  endfunction

  place_t                  place_q;
  logic      [COUNT_W-1:0] window_q;
  tcn_tile_t               expected;

  assign expected = header_at(place_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q  <= '0;
      window_q <= '0;
    end else if (flush_i) begin
      place_q  <= '0;
      window_q <= '0;
    end else begin
      if (tile_fire) begin
        place_q <= advance(place_q);
      end
      if (win_fire) begin
        window_q <= (window_q == frames_q - 1'b1) ? '0 : window_q + 1'b1;
      end
    end
  end

  // properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // headers in raster order, each tile once, last only on the final tile
      if (tile_valid) begin
        assert (job_seen_q);
        assert (tile.col == place_q.column);
        assert (tile.row == place_q.row);
        assert (tile.index == place_q.index);
        assert (tile.last == (final_column_at(place_q) && final_row_at(place_q)));
        assert (tile.width == expected.width);
        assert (tile.height == expected.height);
        assert ((TILE_COL_W + 1)'(tile.col) < columns_q && (TILE_ROW_W + 1)'(tile.row) < rows_q);
      end

      // windows of a tile come reference first, then ascending
      if (win_valid) begin
        assert (job_seen_q);
        assert (win.frame == window_frame_at(window_q));
      end

      // the walk stays in the frame and counts the tiles in raster order
      if (job_seen_q) begin
        assert ((TILE_COL_W + 1)'(place_q.column) < columns_q);
        assert ((TILE_ROW_W + 1)'(place_q.row) < rows_q);
        assert (32'(place_q.index) == 32'(place_q.row) * 32'(columns_q) + 32'(place_q.column));
        assert (window_q < frames_q);
      end
    end
  end

  // lemmas on the scheduler state, so that the proof closes by induction
  localparam logic [3:0] StateIdle = 4'd0;
  localparam logic [3:0] StateTile = 4'd1;
  localparam logic [3:0] StateGeometry1 = 4'd2;
  localparam logic [3:0] StateNext = 4'd8;

  logic   [3:0] state;
  logic   [1:0] queued;
  place_t       after_queued;
  place_t       position;

  assign state    = u_dut.state_q;
  assign queued   = u_dut.u_tile_fifo.count_q;
  assign position = '{index: u_dut.index_q, column: u_dut.col_q, row: u_dut.row_q};

  always_comb begin
    after_queued = place_q;
    if (queued != '0) begin
      after_queued = advance(after_queued);
    end
    if (queued == 2'd2) begin
      after_queued = advance(after_queued);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (queued <= 2'd2);
      assert (u_dut.u_tile_fifo.wr_ptr_q == u_dut.u_tile_fifo.rd_ptr_q + queued[0]);
      assert (!u_dut.align_q);
      if (queued != '0) begin
        assert (job_seen_q);
        assert (u_dut.u_tile_fifo.mem_q[u_dut.u_tile_fifo.rd_ptr_q] == header_at(place_q));
      end
      if (queued == 2'd2) begin
        assert (u_dut.u_tile_fifo.mem_q[!u_dut.u_tile_fifo.rd_ptr_q] ==
                header_at(advance(place_q)));
      end
      if (!job_seen_q) begin
        assert (state == StateIdle);
        assert (place_q == '0);
      end
      if (state == StateIdle) begin
        assert (after_queued == '0);
        assert (window_q == '0);
      end else begin
        assert (job_seen_q);
        assert (state <= StateNext);
        assert (u_dut.tile_cols_q == columns_q);
        assert (u_dut.tile_rows_q == rows_q);
        assert (u_dut.width_q == width_q);
        assert (u_dut.height_q == height_q);
        assert (u_dut.frames_q == frames_q);
        assert (u_dut.ref_q == ref_q);
        assert ((TILE_COL_W + 1)'(u_dut.col_q) < columns_q);
        assert ((TILE_ROW_W + 1)'(u_dut.row_q) < rows_q);
      end
      if (state == StateTile) begin
        assert (position == after_queued);
        assert (window_q == '0);
      end
      if (state >= StateGeometry1 && state <= StateNext) begin
        assert (after_queued == advance(position));
        assert (u_dut.order_q < frames_q);
      end
      if (state > StateGeometry1 && state < StateNext) begin
        assert (window_q == u_dut.order_q);
        assert (u_dut.frame_q == window_frame_at(u_dut.order_q));
      end
      if (state == StateGeometry1) begin
        assert (window_q == u_dut.order_q);
      end
      if (state == StateNext) begin
        assert (window_q == ((u_dut.order_q == frames_q - 1'b1) ? '0 : u_dut.order_q + 1'b1));
      end
    end
  end

  // job limits, so that the frame size is free within them
  always_ff @(posedge clk_i) begin
    if (rst_ni && job_seen_q) begin
      assert (width_q[0] == 1'b0 && 32'(width_q) >= MIN_SIZE && 32'(width_q) <= WIDTH_LIMIT);
      assert (height_q[0] == 1'b0 && 32'(height_q) >= MIN_SIZE && 32'(height_q) <= HEIGHT_LIMIT);
      assert (32'(frames_q) >= 2 && 32'(frames_q) <= MAX_FRAMES);
      assert (COUNT_W'(ref_q) < frames_q);
      assert (32'(columns_q) == (32'(width_q) + TILE - 1) / TILE);
      assert (32'(rows_q) == (32'(height_q) + TILE - 1) / TILE);
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (tile_fire && place_q.index == '0);
      cover (win_fire && window_q == COUNT_W'(1));
      cover (tile_fire && place_q.index == TILE_INDEX_W'(1) && columns_q > 9'd100);
      cover (win_fire && window_q == '0 && ref_q == FRAME_W'(MAX_FRAMES - 1));
    end
  end

endmodule
