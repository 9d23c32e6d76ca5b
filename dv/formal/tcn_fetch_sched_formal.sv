module tcn_fetch_sched_formal
  import tcn_pkg::*;
  import tcn_fetch_pkg::*;
#(
    parameter int unsigned WIDTH  = 96,
    parameter int unsigned HEIGHT = 70,
    parameter int unsigned FRAMES = 2,
    parameter int unsigned REF    = 1
) (
    input logic clk_i,

    // free inputs chosen by the solver
    input logic              flush_i,
    input logic              start_i,
    input logic              tile_ready_i,
    input logic              req_ready_i,
    input logic              win_ready_i,
    input logic              win_done_i,
    input logic [SLOT_W-1:0] free_slots_i
);

  localparam int unsigned Columns = (WIDTH + TILE - 1) / TILE;
  localparam int unsigned Rows = (HEIGHT + TILE - 1) / TILE;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // job with the raw layout of the frame size
  tcn_fetch_job_t job;

  always_comb begin
    job             = '0;
    job.width       = WIDTH_W'(WIDTH);
    job.height      = HEIGHT_W'(HEIGHT);
    job.frames      = COUNT_W'(FRAMES);
    job.ref_index   = FRAME_W'(REF);
    job.in_base     = AXI_ADDR_W'(32'h0001_0000);
    job.frame_pitch = 32'h0000_8000;
    job.raw_stride  = 16'((3 * WIDTH / 2 + 63) / 64 * 64);
    job.tile_cols   = (TILE_COL_W + 1)'(Columns);
    job.tile_rows   = (TILE_ROW_W + 1)'(Rows);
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
  always_comb begin
    if (!rst_ni) begin
      assume (!flush_i && !start_i);
    end
    if (start_i) begin
      assume (!busy && !flush_i);
    end
    if (win_done_i) begin
      assume (windows_q != '0);
    end
  end

  // reference walk over the tiles and the windows of each tile
  logic [  TILE_COL_W-1:0] column_q;
  logic [  TILE_ROW_W-1:0] row_q;
  logic [TILE_INDEX_W-1:0] index_q;
  logic [     COUNT_W-1:0] window_q;
  logic                    final_column;
  logic                    final_row;
  logic [  TILE_DIM_W-1:0] tile_width;
  logic [  TILE_DIM_W-1:0] tile_height;
  logic [     FRAME_W-1:0] window_frame;

  assign final_column = (32'(column_q) == Columns - 1);
  assign final_row = (32'(row_q) == Rows - 1);
  assign tile_width   = TILE_DIM_W'((WIDTH - 32'(column_q) * TILE < TILE) ? WIDTH - 32'(column_q) * TILE : TILE);
  assign tile_height  = TILE_DIM_W'((HEIGHT - 32'(row_q) * TILE < TILE) ? HEIGHT - 32'(row_q) * TILE : TILE);

  function automatic logic [FRAME_W-1:0] window_frame_at(logic [COUNT_W-1:0] window);
    if (window == '0) begin
      return FRAME_W'(REF);
    end
    if (32'(window) <= REF) begin
      return FRAME_W'(window - 1'b1);
    end
    return FRAME_W'(window);
  endfunction

  assign window_frame = window_frame_at(window_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_q <= '0;
      row_q    <= '0;
      index_q  <= '0;
      window_q <= '0;
    end else if (flush_i) begin
      column_q <= '0;
      row_q    <= '0;
      index_q  <= '0;
      window_q <= '0;
    end else begin
      if (tile_fire) begin
        if (final_column && final_row) begin
          column_q <= '0;
          row_q    <= '0;
          index_q  <= '0;
        end else if (final_column) begin
          column_q <= '0;
          row_q    <= row_q + 1'b1;
          index_q  <= index_q + 1'b1;
        end else begin
          column_q <= column_q + 1'b1;
          index_q  <= index_q + 1'b1;
        end
      end
      if (win_fire) begin
        window_q <= (32'(window_q) == FRAMES - 1) ? '0 : window_q + 1'b1;
      end
    end
  end

  // properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // headers in raster order, each tile once, last only on the final tile
      if (tile_valid) begin
        assert (tile.col == column_q);
        assert (tile.row == row_q);
        assert (tile.index == index_q);
        assert (tile.last == (final_column && final_row));
        assert (tile.width == tile_width);
        assert (tile.height == tile_height);
      end

      // windows of a tile come reference first, then ascending
      if (win_valid) begin
        assert (win.frame == window_frame);
      end

      assert (32'(column_q) < Columns && 32'(row_q) < Rows);
    end
  end

  // lemmas on the scheduler state, so that the proof closes by induction
  localparam int unsigned Tiles = Columns * Rows;
  localparam logic [3:0] StateIdle = 4'd0;
  localparam logic [3:0] StateTile = 4'd1;
  localparam logic [3:0] StateGeometry1 = 4'd2;
  localparam logic [3:0] StateNext = 4'd8;

  function automatic logic [TILE_INDEX_W-1:0] advance(logic [TILE_INDEX_W-1:0] position);
    return (32'(position) == Tiles - 1) ? '0 : position + 1'b1;
  endfunction

  function automatic tcn_tile_t header_at(logic [TILE_INDEX_W-1:0] position);
    tcn_tile_t   header;
    int unsigned column;
    int unsigned row;
    column = 32'(position) % Columns;
    row = 32'(position) / Columns;
    header = '0;
    header.index = position;
    header.col = TILE_COL_W'(column);
    header.row = TILE_ROW_W'(row);
    header.width = TILE_DIM_W'((WIDTH - column * TILE < TILE) ? WIDTH - column * TILE : TILE);
    header.height = TILE_DIM_W'((HEIGHT - row * TILE < TILE) ? HEIGHT - row * TILE : TILE);
    header.last = (32'(position) == Tiles - 1);
    return header;
  endfunction

  logic [             3:0] state;
  logic [             1:0] queued;
  logic [TILE_INDEX_W-1:0] after_queued;
  logic [TILE_INDEX_W-1:0] position;

  assign state    = u_dut.state_q;
  assign queued   = u_dut.u_tile_fifo.count_q;
  assign position = TILE_INDEX_W'(32'(u_dut.row_q) * Columns + 32'(u_dut.col_q));

  always_comb begin
    after_queued = index_q;
    if (queued != '0) begin
      after_queued = advance(after_queued);
    end
    if (queued == 2'd2) begin
      after_queued = advance(after_queued);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (32'(index_q) == 32'(row_q) * Columns + 32'(column_q));
      assert (u_dut.index_q == position);
      assert (queued <= 2'd2);
      assert (u_dut.u_tile_fifo.wr_ptr_q == u_dut.u_tile_fifo.rd_ptr_q + queued[0]);
      assert (!u_dut.align_q);
      if (queued != '0) begin
        assert (u_dut.u_tile_fifo.mem_q[u_dut.u_tile_fifo.rd_ptr_q] == header_at(index_q));
      end
      if (queued == 2'd2) begin
        assert (u_dut.u_tile_fifo.mem_q[!u_dut.u_tile_fifo.rd_ptr_q] ==
                header_at(advance(index_q)));
      end
      if (state == StateIdle) begin
        assert (u_dut.col_q == '0);
        assert (u_dut.row_q == '0 || 32'(u_dut.row_q) == Rows);
        assert (after_queued == '0);
        assert (window_q == '0);
      end else begin
        assert (state <= StateNext);
        assert (u_dut.tile_cols_q == (TILE_COL_W + 1)'(Columns));
        assert (u_dut.tile_rows_q == (TILE_ROW_W + 1)'(Rows));
        assert (u_dut.width_q == WIDTH_W'(WIDTH));
        assert (u_dut.height_q == HEIGHT_W'(HEIGHT));
        assert (u_dut.frames_q == COUNT_W'(FRAMES));
        assert (u_dut.ref_q == FRAME_W'(REF));
        assert (32'(u_dut.col_q) < Columns && 32'(u_dut.row_q) < Rows);
      end
      if (state == StateTile) begin
        assert (position == after_queued);
        assert (window_q == '0);
      end
      if (state >= StateGeometry1 && state <= StateNext) begin
        assert (after_queued == advance(position));
        assert (32'(u_dut.order_q) < FRAMES);
      end
      if (state > StateGeometry1 && state < StateNext) begin
        assert (window_q == u_dut.order_q);
        assert (u_dut.frame_q == window_frame_at(u_dut.order_q));
      end
      if (state == StateGeometry1) begin
        assert (window_q == u_dut.order_q);
      end
      if (state == StateNext) begin
        assert (32'(window_q) == (32'(u_dut.order_q) + 1) % FRAMES);
      end
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (tile_fire && index_q == '0);
      cover (win_fire && window_q == COUNT_W'(1));
    end
  end

endmodule
