module tcn_tile_fetch_checker
  import tcn_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           gate_open_i,
    input logic                           me_tf_vec_valid_i,
    input logic                           tf_me_vec_ready_o,
    input logic                           jc_all_flush_i,
    input logic                           tf_jc_idle_o,
    input logic                           tf_jc_proto_err_o,
    input logic                           me_tf_rd_req_valid_i,
    input logic                           tf_me_rd_req_ready_o,
    input tcn_rreq_t                      me_tf_rd_req_i,
    input logic                           tf_me_rd_dat_valid_o,
    input logic                           me_tf_rd_dat_ready_i,
    input tcn_rdat_t                      tf_me_rd_dat_o,
    input logic                           tf_mg_tile_valid_o,
    input logic                           mg_tf_tile_ready_i,
    input tcn_tile_t                      tf_mg_tile_o,
    input logic                           tf_mg_win_valid_o,
    input logic                           mg_tf_win_ready_i,
    input tcn_win_beat_t                  tf_mg_win_o,
    input logic          [  AXI_ID_W-1:0] m_axi_arid_o,
    input logic          [AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic          [ AXI_LEN_W-1:0] m_axi_arlen_o,
    input logic          [           2:0] m_axi_arsize_o,
    input logic          [           1:0] m_axi_arburst_o,
    input logic          [           3:0] m_axi_arcache_o,
    input logic          [           2:0] m_axi_arprot_o,
    input logic                           m_axi_arvalid_o,
    input logic                           m_axi_arready_i,
    input logic          [  AXI_ID_W-1:0] m_axi_rid_i,
    input logic                           m_axi_rlast_i,
    input logic                           m_axi_rvalid_i,
    input logic                           m_axi_rready_o,
    input logic          [   AXI_IDS-1:0] id_allocated_i,
    input logic          [   AXI_IDS-1:0] id_open_i,
    input logic          [  TILE_COL_W:0] tile_cols_i,
    input logic          [  TILE_ROW_W:0] tile_rows_i,
    input logic          [   WIDTH_W-1:0] width_i,
    input logic          [  HEIGHT_W-1:0] height_i
);

  localparam int unsigned EstCountW = 10;

  logic [  AXI_IDS-1:0] outstanding_q;
  logic [          7:0] win_beat_q;
  logic [EstCountW-1:0] est_beats_q;
  logic                 ar_handshake;
  logic                 r_beat;
  logic [ AXI_ADDR_W:0] ar_end;

  assign ar_handshake = m_axi_arvalid_o && m_axi_arready_i;
  assign r_beat       = m_axi_rvalid_i && m_axi_rready_o;
  assign ar_end       = {1'b0, m_axi_araddr_o} + ((AXI_ADDR_W + 1)'(m_axi_arlen_o) << 4);

  // bursts on the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (r_beat && m_axi_rlast_i) begin
        outstanding_q[m_axi_rid_i] <= 1'b0;
      end
      if (ar_handshake) begin
        outstanding_q[m_axi_arid_o] <= 1'b1;
      end
    end
  end

  // beats on no outstanding id
  logic stray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= 1'b0;
    end else begin
      stray_q <= r_beat && !outstanding_q[m_axi_rid_i];
    end
  end

  // window beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_beat_q <= '0;
    end else if (jc_all_flush_i) begin
      win_beat_q <= '0;
    end else if (tf_mg_win_valid_o && mg_tf_win_ready_i) begin
      win_beat_q <= tf_mg_win_o.last ? '0 : win_beat_q + 1'b1;
    end
  end

  // estimator beats owed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_beats_q <= '0;
    end else if (jc_all_flush_i) begin
      est_beats_q <= '0;
    end else begin
      est_beats_q <= est_beats_q
                     + ((me_tf_rd_req_valid_i && tf_me_rd_req_ready_o) ? EstCountW'(me_tf_rd_req_i.len) + 1'b1 : '0)
                     - EstCountW'(tf_me_rd_dat_valid_o && me_tf_rd_dat_ready_i);
    end
  end

  // tile headers
  logic                    tile_handshake;
  logic                    header_seen_q;
  logic                    header_last_q;
  logic [TILE_INDEX_W-1:0] header_index_q;
  logic [  TILE_COL_W-1:0] header_col_q;
  logic [  TILE_ROW_W-1:0] header_row_q;
  logic                    final_column;
  logic                    final_row;

  logic [            15:0] width_left;
  logic [            15:0] height_left;
  logic [  TILE_DIM_W-1:0] expected_width;
  logic [  TILE_DIM_W-1:0] expected_height;

  assign tile_handshake  = tf_mg_tile_valid_o && mg_tf_tile_ready_i;
  assign width_left      = 16'(width_i) - {tf_mg_tile_o.col, 5'b0};
  assign height_left     = 16'(height_i) - {tf_mg_tile_o.row, 5'b0};
  assign expected_width  = TILE_DIM_W'((width_left < 16'(TILE)) ? width_left : 16'(TILE));
  assign expected_height = TILE_DIM_W'((height_left < 16'(TILE)) ? height_left : 16'(TILE));
  assign final_column    = ((TILE_COL_W + 1)'(tf_mg_tile_o.col) == tile_cols_i - 1'b1);
  assign final_row       = ((TILE_ROW_W + 1)'(tf_mg_tile_o.row) == tile_rows_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_seen_q <= 1'b0;
    end else if (jc_all_flush_i) begin
      header_seen_q <= 1'b0;
    end else if (tile_handshake) begin
      header_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_handshake) begin
      header_last_q  <= tf_mg_tile_o.last;
      header_index_q <= tf_mg_tile_o.index;
      header_col_q   <= tf_mg_tile_o.col;
      header_row_q   <= tf_mg_tile_o.row;
    end
  end

  // reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      assert (!m_axi_arvalid_o && !tf_mg_tile_valid_o && !tf_mg_win_valid_o
              && !tf_me_rd_dat_valid_o && !tf_me_rd_req_ready_o)
      else $error("valid or ready high during reset");
      // the top gates rready with rst_ni, so the unit holds it high through reset
      assert (m_axi_rready_o)
      else $error("rready low during reset, ahead of the top's reset gate");
    end
  end

  // read address channel
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable(
      m_axi_arid_o
  ) && $stable(
      m_axi_araddr_o
  ) && $stable(
      m_axi_arlen_o
  ))
  else $error("AR payload changed before the handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> m_axi_arlen_o < AXI_LEN_W'(AXI_MAX_BEATS) && m_axi_arsize_o == 3'd4
      && m_axi_arburst_o == 2'b01 && m_axi_arcache_o == 4'b0011 && m_axi_arprot_o == 3'b000
      && m_axi_araddr_o[3:0] == '0)
  else $error("AR attributes out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> ar_end[AXI_ADDR_W:12] == {1'b0, m_axi_araddr_o[AXI_ADDR_W-1:12]})
  else $error("read burst crosses 4 KB");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_handshake |-> !outstanding_q[m_axi_arid_o])
  else $error("read ID reused while outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rready_o)
  else $error("rready low out of reset");

  // stray beats, in the flush as well
  assert property (@(posedge clk_i) disable iff (!rst_ni) tf_jc_proto_err_o == stray_q)
  else $error("stray read beat not reported, or a known one reported");

  // id pool
  // These are sampled at the falling edge so that the internal state has settled.
  always @(negedge clk_i) begin
    if (rst_ni) begin
      assert ((id_open_i & ~id_allocated_i) == '0)
      else $error("open burst without an allocated id");
      assert ((outstanding_q & ~id_open_i) == '0)
      else $error("burst on the bus not tracked as open");
      assert (!tf_jc_idle_o || (!m_axi_arvalid_o && outstanding_q == '0))
      else $error("idle with reads outstanding");
    end
  end

  // merge channels
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    tf_mg_tile_valid_o && !mg_tf_tile_ready_i |=> tf_mg_tile_valid_o && $stable(
      tf_mg_tile_o
  ))
  else $error("tile header changed before the handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    tf_mg_win_valid_o && !mg_tf_win_ready_i |=> tf_mg_win_valid_o && $stable(
      tf_mg_win_o
  ))
  else $error("window beat changed before the handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tf_mg_win_valid_o |-> tf_mg_win_o.last == (win_beat_q == 8'(WIN_BEATS - 1)))
  else $error("window last flag not on beat 179");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tf_mg_win_valid_o && win_beat_q % WIN_BEATS_PER_ROW == WIN_BEATS_PER_ROW - 1
      |-> tf_mg_win_o.px[WIN_PX_PER_BEAT-1:WIN % WIN_PX_PER_BEAT] == '0)
  else $error("window columns 36 to 39 not zero");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    tile_handshake && (!header_seen_q || header_last_q) |->
      tf_mg_tile_o.col == '0 && tf_mg_tile_o.row == '0 && tf_mg_tile_o.index == '0)
  else $error("job does not start at tile 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    tile_handshake && header_seen_q && !header_last_q |->
      tf_mg_tile_o.index == header_index_q + 1'b1 &&
      ((tf_mg_tile_o.col == header_col_q + 1'b1 && tf_mg_tile_o.row == header_row_q) ||
       (tf_mg_tile_o.col == '0 && tf_mg_tile_o.row == header_row_q + 1'b1)))
  else $error("tile %0d,%0d out of raster order", tf_mg_tile_o.col, tf_mg_tile_o.row);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tf_mg_tile_valid_o |-> tf_mg_tile_o.last == (final_column && final_row))
  else $error("last flag wrong on tile %0d,%0d", tf_mg_tile_o.col, tf_mg_tile_o.row);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tf_mg_tile_valid_o |-> (TILE_COL_W + 1)'(tf_mg_tile_o.col) < tile_cols_i &&
      (TILE_ROW_W + 1)'(tf_mg_tile_o.row) < tile_rows_i)
  else $error("tile %0d,%0d outside the frame", tf_mg_tile_o.col, tf_mg_tile_o.row);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tf_mg_tile_valid_o |-> tf_mg_tile_o.width == expected_width && tf_mg_tile_o.height == expected_height)
  else
    $error(
        "tile size wrong: %0d,%0d is %0dx%0d",
        tf_mg_tile_o.col,
        tf_mg_tile_o.row,
        tf_mg_tile_o.width,
        tf_mg_tile_o.height
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tf_mg_tile_valid_o |-> 32'(tf_mg_tile_o.index) ==
      32'(tf_mg_tile_o.row) * 32'(tile_cols_i) + 32'(tf_mg_tile_o.col))
  else
    $error("tile index not row * columns + column at %0d,%0d", tf_mg_tile_o.col, tf_mg_tile_o.row);

  // estimator channel
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
    tf_me_rd_dat_valid_o && !me_tf_rd_dat_ready_i |=> tf_me_rd_dat_valid_o && $stable(
      tf_me_rd_dat_o
  ))
  else $error("estimator data changed before the handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tf_me_rd_dat_valid_o |-> est_beats_q != '0)
  else $error("estimator data beyond its requests");

  // clock gate open for every transfer
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_tf_vec_valid_i |-> gate_open_i)
  else $error("vectors offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_tf_rd_req_valid_i |-> gate_open_i)
  else $error("estimator read offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> gate_open_i)
  else $error("read data offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o && m_axi_arready_i |-> gate_open_i)
  else $error("read address accepted while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tf_me_rd_dat_valid_o && me_tf_rd_dat_ready_i |-> gate_open_i)
  else $error("estimator data taken while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tf_mg_tile_valid_o && mg_tf_tile_ready_i |-> gate_open_i)
  else $error("tile header taken while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tf_mg_win_valid_o && mg_tf_win_ready_i |-> gate_open_i)
  else $error("window beat taken while the clock gate is closed");

endmodule

bind tcn_tile_fetch tcn_tile_fetch_checker u_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .gate_open_i         (u_gate.en_latched),
    .me_tf_vec_valid_i   (me_tf_vec_valid_i),
    .tf_me_vec_ready_o   (tf_me_vec_ready_o),
    .jc_all_flush_i      (jc_all_flush_i),
    .tf_jc_idle_o        (tf_jc_idle_o),
    .tf_jc_proto_err_o   (tf_jc_proto_err_o),
    .me_tf_rd_req_valid_i(me_tf_rd_req_valid_i),
    .tf_me_rd_req_ready_o(tf_me_rd_req_ready_o),
    .me_tf_rd_req_i      (me_tf_rd_req_i),
    .tf_me_rd_dat_valid_o(tf_me_rd_dat_valid_o),
    .me_tf_rd_dat_ready_i(me_tf_rd_dat_ready_i),
    .tf_me_rd_dat_o      (tf_me_rd_dat_o),
    .tf_mg_tile_valid_o  (tf_mg_tile_valid_o),
    .mg_tf_tile_ready_i  (mg_tf_tile_ready_i),
    .tf_mg_tile_o        (tf_mg_tile_o),
    .tf_mg_win_valid_o   (tf_mg_win_valid_o),
    .mg_tf_win_ready_i   (mg_tf_win_ready_i),
    .tf_mg_win_o         (tf_mg_win_o),
    .m_axi_arid_o        (m_axi_arid_o),
    .m_axi_araddr_o      (m_axi_araddr_o),
    .m_axi_arlen_o       (m_axi_arlen_o),
    .m_axi_arsize_o      (m_axi_arsize_o),
    .m_axi_arburst_o     (m_axi_arburst_o),
    .m_axi_arcache_o     (m_axi_arcache_o),
    .m_axi_arprot_o      (m_axi_arprot_o),
    .m_axi_arvalid_o     (m_axi_arvalid_o),
    .m_axi_arready_i     (m_axi_arready_i),
    .m_axi_rid_i         (m_axi_rid_i),
    .m_axi_rlast_i       (m_axi_rlast_i),
    .m_axi_rvalid_i      (m_axi_rvalid_i),
    .m_axi_rready_o      (m_axi_rready_o),
    .id_allocated_i      (u_axi_rd.allocated_q),
    .id_open_i           (u_axi_rd.open_q),
    .tile_cols_i         (u_sched.tile_cols_q),
    .tile_rows_i         (u_sched.tile_rows_q),
    .width_i             (u_sched.width_q),
    .height_i            (u_sched.height_q)
);
