module tcn_cover
  import tcn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register port
    input logic                  s_apb_psel_i,
    input logic                  s_apb_penable_i,
    input logic                  s_apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input logic [APB_DATA_W-1:0] s_apb_pwdata_i,
    input logic [           3:0] s_apb_pstrb_i,
    input logic                  s_apb_pready_i,
    input logic                  s_apb_pslverr_i,

    // bus handshakes
    input logic [AXI_ID_W-1:0] m_axi_arid_i,
    input logic                m_axi_arvalid_i,
    input logic                m_axi_arready_i,
    input logic [AXI_ID_W-1:0] m_axi_rid_i,
    input logic [         1:0] m_axi_rresp_i,
    input logic                m_axi_rlast_i,
    input logic                m_axi_rvalid_i,
    input logic                m_axi_rready_i,
    input logic [AXI_ID_W-1:0] m_axi_awid_i,
    input logic                m_axi_awvalid_i,
    input logic                m_axi_awready_i,
    input logic [AXI_ID_W-1:0] m_axi_bid_i,
    input logic [         1:0] m_axi_bresp_i,
    input logic                m_axi_bvalid_i,
    input logic                m_axi_bready_i,

    // unit boundaries
    input logic          jc_mg_start_i,
    input tcn_job_t      jc_mg_job_i,
    input logic          jc_all_halt_i,
    input logic          jc_all_flush_i,
    input logic          ow_jc_done_i,
    input logic          tf_mg_tile_valid_i,
    input logic          mg_tf_tile_ready_i,
    input tcn_tile_t     tf_mg_tile_i,
    input logic          tf_mg_win_valid_i,
    input logic          mg_tf_win_ready_i,
    input tcn_win_beat_t tf_mg_win_i,
    input logic          mg_ow_stats_valid_i,
    input logic          ow_mg_stats_ready_i,
    input tcn_stats_t    mg_ow_stats_i,

    // ingress internals
    input logic       stream_fault_i,
    input logic       stream_pad_i,
    input logic       stream_pad_frame_i,
    input logic       stream_hold_i,
    input logic       pyramid_px_valid_i,
    input logic       pyramid_px_first_i,
    input logic       pyramid_in_frame_i,
    input logic [1:0] pyramid_slot_busy_i
);

  import "DPI-C" pure function int unsigned tcn_reg_const(input string name);

  localparam int unsigned CurveBankBytes = 'h400;
  localparam int unsigned CurveBase = 'h800;
  localparam int unsigned CurveWords = 129;
  localparam int unsigned WinRowW = $clog2(WIN);
  localparam int unsigned WinWordW = $clog2(WIN_BEATS_PER_ROW);
  localparam int unsigned CountW = $clog2(AXI_IDS) + 2;
  localparam int unsigned HeldW = $clog2(QUEUE_DEPTH) + 2;

  logic [APB_ADDR_W-1:0] ctrl_address;
  logic [APB_ADDR_W-1:0] irq_status_address;
  logic [APB_DATA_W-1:0] push_bit;
  logic [APB_DATA_W-1:0] abort_bit;
  logic [APB_DATA_W-1:0] halt_cause_bits;

  assign ctrl_address = APB_ADDR_W'(tcn_reg_const("CTRL"));
  assign irq_status_address = APB_ADDR_W'(tcn_reg_const("IRQ_STATUS"));
  assign push_bit = tcn_reg_const("CTRL_PUSH");
  assign abort_bit = tcn_reg_const("CTRL_ABORT");
  assign halt_cause_bits = tcn_reg_const("IRQ_AXI_ERROR") | tcn_reg_const("IRQ_ABORTED");

  // register accesses
  logic                         write_done;
  logic        [APB_ADDR_W-1:0] word;
  logic                         full_strobes;
  logic                         push_done;
  logic                         push_accepted;
  logic                         push_refused;
  logic                         abort_written;
  logic                         cause_cleared;
  logic                         curve_refused;
  int unsigned                  curve_offset;

  always_comb begin
    write_done = s_apb_psel_i && s_apb_penable_i && s_apb_pready_i && s_apb_pwrite_i;
    word = {s_apb_paddr_i[APB_ADDR_W-1:2], 2'b00};
    full_strobes = s_apb_pstrb_i == 4'hf;
    push_done = write_done && full_strobes && word == ctrl_address
                && (s_apb_pwdata_i & push_bit) != '0;
    push_accepted = push_done && !s_apb_pslverr_i;
    push_refused = push_done && s_apb_pslverr_i;
    abort_written = write_done && full_strobes && !s_apb_pslverr_i && word == ctrl_address
                    && (s_apb_pwdata_i & abort_bit) != '0;
    cause_cleared = write_done && word == irq_status_address
                    && (s_apb_pwdata_i & halt_cause_bits) != '0;
    curve_offset = (int'(word) - CurveBase) % CurveBankBytes;
    curve_refused = write_done && full_strobes && s_apb_pslverr_i && word >= APB_ADDR_W'(CurveBase)
                    && curve_offset < 4 * CurveWords;
  end

  // outstanding bursts by id
  logic               ar_fire;
  logic               r_fire;
  logic               aw_fire;
  logic               b_fire;
  logic               r_stray;
  logic               b_stray;
  logic               r_retire;
  logic [ CountW-1:0] reads_q;
  logic [AXI_IDS-1:0] read_busy_q;
  logic [AXI_IDS-1:0] write_busy_q;

  assign ar_fire  = m_axi_arvalid_i && m_axi_arready_i;
  assign r_fire   = m_axi_rvalid_i && m_axi_rready_i;
  assign aw_fire  = m_axi_awvalid_i && m_axi_awready_i;
  assign b_fire   = m_axi_bvalid_i && m_axi_bready_i;
  assign r_stray  = r_fire && !read_busy_q[m_axi_rid_i];
  assign b_stray  = b_fire && !write_busy_q[m_axi_bid_i];
  assign r_retire = r_fire && m_axi_rlast_i && !r_stray;

  // an id is never reused while outstanding (the bus checker asserts it), so one bit per id is enough
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
      reads_q      <= '0;
    end else begin
      for (int id = 0; id < AXI_IDS; id++) begin
        if (ar_fire && m_axi_arid_i == AXI_ID_W'(id)) begin
          read_busy_q[id] <= 1'b1;
        end else if (r_retire && m_axi_rid_i == AXI_ID_W'(id)) begin
          read_busy_q[id] <= 1'b0;
        end
        if (aw_fire && m_axi_awid_i == AXI_ID_W'(id)) begin
          write_busy_q[id] <= 1'b1;
        end else if (b_fire && !b_stray && m_axi_bid_i == AXI_ID_W'(id)) begin
          write_busy_q[id] <= 1'b0;
        end
      end
      reads_q <= reads_q + CountW'(ar_fire) - CountW'(r_retire);
    end
  end

  // halt and queue, as the host sees them
  logic             read_error;
  logic             write_error;
  logic             halt_start;
  logic             halted_q;
  logic [HeldW-1:0] held_q;

  assign read_error  = r_fire && !r_stray && m_axi_rresp_i[1];
  assign write_error = b_fire && !b_stray && m_axi_bresp_i[1];
  assign halt_start  = !halted_q && (read_error || write_error || abort_written);

  // a clear written during the drain leaves the halt on, because the cause is raised only at its end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
    end else if (halt_start) begin
      halted_q <= 1'b1;
    end else if (cause_cleared && !jc_all_halt_i && !jc_all_flush_i) begin
      halted_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (halt_start || halted_q) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(push_accepted) - HeldW'(ow_jc_done_i && held_q != '0);
    end
  end

  // merging job
  tcn_job_t job_q;

  always_ff @(posedge clk_i) begin
    if (jc_mg_start_i) begin
      job_q <= jc_mg_job_i;
    end
  end

  // displaced windows
  logic tile_fire;
  logic off_left;
  logic off_right;
  logic off_top;
  logic off_bottom;

  assign tile_fire = tf_mg_tile_valid_i && mg_tf_tile_ready_i;

  always_comb begin
    int x;
    int y;
    off_left   = 1'b0;
    off_right  = 1'b0;
    off_top    = 1'b0;
    off_bottom = 1'b0;
    if (tile_fire && job_q.desc.en.align) begin
      for (int f = 0; f < MAX_FRAMES; f++) begin
        if (f < int'(job_q.desc.frames) && f != int'(job_q.desc.ref_index)) begin
          x = TILE * int'(tf_mg_tile_i.col) + 2 * int'(tf_mg_tile_i.vec[f].dx);
          y = TILE * int'(tf_mg_tile_i.row) + 2 * int'(tf_mg_tile_i.vec[f].dy);
          off_left |= x < 0;
          off_right |= x + int'(tf_mg_tile_i.width) > int'(job_q.desc.width);
          off_top |= y < 0;
          off_bottom |= y + int'(tf_mg_tile_i.height) > int'(job_q.desc.height);
        end
      end
    end
  end

  // clipped pixels of the tile, per frame
  logic                  win_fire;
  logic [   WinRowW-1:0] win_row_q;
  logic [  WinWordW-1:0] win_word_q;
  logic [   COUNT_W-1:0] windows_q;
  logic [  TILE_COL_W:0] tile_col_q;
  logic [  TILE_ROW_W:0] tile_row_q;
  logic [  TILE_DIM_W:0] tile_width;
  logic [  TILE_DIM_W:0] tile_height;
  logic [  TILE_DIM_W:0] done_width_q;
  logic [  TILE_DIM_W:0] done_height_q;
  logic                  tile_done;
  logic                  tile_done_q;
  logic [MAX_FRAMES-1:0] clipped_q     [TILE][TILE];
  logic                  clip_hit_q;
  logic [MAX_FRAMES-1:0] frame_mask;
  logic [MAX_FRAMES-1:0] shortest;

  assign win_fire  = tf_mg_win_valid_i && mg_tf_win_ready_i;
  assign tile_done = win_fire && tf_mg_win_i.last && windows_q == job_q.desc.frames - 1'b1;

  always_comb begin
    int columns_left;
    int rows_left;
    columns_left = int'(job_q.desc.width) - TILE * int'(tile_col_q);
    rows_left = int'(job_q.desc.height) - TILE * int'(tile_row_q);
    tile_width = (TILE_DIM_W + 1)'(columns_left < TILE ? columns_left : TILE);
    tile_height = (TILE_DIM_W + 1)'(rows_left < TILE ? rows_left : TILE);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_row_q   <= '0;
      win_word_q  <= '0;
      windows_q   <= '0;
      tile_col_q  <= '0;
      tile_row_q  <= '0;
      tile_done_q <= 1'b0;
    end else if (jc_mg_start_i || jc_all_flush_i) begin
      win_row_q   <= '0;
      win_word_q  <= '0;
      windows_q   <= '0;
      tile_col_q  <= '0;
      tile_row_q  <= '0;
      tile_done_q <= 1'b0;
    end else begin
      tile_done_q <= tile_done;
      if (win_fire) begin
        if (tf_mg_win_i.last) begin
          win_row_q  <= '0;
          win_word_q <= '0;
          windows_q  <= tile_done ? '0 : windows_q + 1'b1;
        end else if (win_word_q == WinWordW'(WIN_BEATS_PER_ROW - 1)) begin
          win_row_q  <= win_row_q + 1'b1;
          win_word_q <= '0;
        end else begin
          win_word_q <= win_word_q + 1'b1;
        end
      end
      if (tile_done) begin
        if (TILE * (int'(tile_col_q) + 1) >= int'(job_q.desc.width)) begin
          tile_col_q <= '0;
          tile_row_q <= tile_row_q + 1'b1;
        end else begin
          tile_col_q <= tile_col_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_fire) begin
      for (int k = 0; k < WIN_PX_PER_BEAT; k++) begin
        int x;
        int y;
        int channel;
        int level;
        x = WIN_PX_PER_BEAT * int'(win_word_q) + k - HALO;
        y = int'(win_row_q) - HALO;
        if (x >= 0 && x < TILE && y >= 0 && y < TILE) begin
          channel = 2 * (y % 2) + x % 2;
          level = int'(tf_mg_win_i.px[k]) + int'(job_q.desc.frame[tf_mg_win_i.frame].black[channel])
                  - int'(job_q.desc.pedestal);
          clipped_q[y][x][tf_mg_win_i.frame] <= level > int'(job_q.desc.clip);
        end
      end
    end
    if (tile_done) begin
      done_width_q  <= tile_width;
      done_height_q <= tile_height;
    end
  end

  // the shortest exposure has the largest gain, and a tie leaves no shortest frame
  always_comb begin
    int best;
    int ties;
    frame_mask = '0;
    shortest = '0;
    best = 0;
    ties = 0;
    for (int f = 0; f < MAX_FRAMES; f++) begin
      if (f < int'(job_q.desc.frames)) begin
        frame_mask[f] = 1'b1;
        if (int'(job_q.desc.frame[f].gain) > best) begin
          best = int'(job_q.desc.frame[f].gain);
          ties = 1;
          shortest = '0;
          shortest[f] = 1'b1;
        end else if (int'(job_q.desc.frame[f].gain) == best) begin
          ties++;
        end
      end
    end
    if (ties != 1) begin
      shortest = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_hit_q <= 1'b0;
    end else begin
      clip_hit_q <= 1'b0;
      if (tile_done_q && job_q.desc.frames >= 3 && shortest != '0) begin
        for (int y = 0; y < int'(done_height_q); y++) begin
          for (int x = 0; x < int'(done_width_q); x++) begin
            if ((~clipped_q[y][x] & frame_mask) == shortest) begin
              clip_hit_q <= 1'b1;
            end
          end
        end
      end
    end
  end

  // statistics slots with a mean weight of zero
  logic                stats_fire;
  logic [MAX_ALTS-1:0] slot_rejected;

  assign stats_fire = mg_ow_stats_valid_i && ow_mg_stats_ready_i;

  always_comb begin
    slot_rejected = '0;
    for (int s = 0; s < MAX_ALTS; s++) begin
      slot_rejected[s] = stats_fire && s < int'(job_q.desc.frames) - 1
                         && mg_ow_stats_i.mean_weight[s] == '0;
    end
  end

  // job shapes at merge start
  logic      video;
  logic      burst;
  logic      bracket;
  logic      partial_width;
  tcn_desc_t start_desc;

  assign start_desc = jc_mg_job_i.desc;
  assign video = jc_mg_start_i && start_desc.mode == MODE_VIDEO;
  assign burst = jc_mg_start_i && start_desc.mode == MODE_BURST;
  assign bracket = jc_mg_start_i && start_desc.mode == MODE_BRACKET;
  assign partial_width = jc_mg_start_i && start_desc.width[4:0] != '0;

  // ingress events
  logic line_timeout;
  logic pyramid_stall;

  // the timeout is the only fault that pads the rest of the frame without holding a beat
  assign line_timeout = stream_fault_i && stream_pad_i && stream_pad_frame_i && !stream_hold_i;
  assign pyramid_stall = pyramid_px_valid_i && pyramid_px_first_i && !pyramid_in_frame_i
                         && (&pyramid_slot_busy_i);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // windows off the frame
  window_off_left :
  cover property (off_left);
  window_off_right :
  cover property (off_right);
  window_off_top :
  cover property (off_top);
  window_off_bottom :
  cover property (off_bottom);

  // highlights
  clipped_but_shortest :
  cover property (clip_hit_q);

  // partial tile columns per bayer phase
  partial_width_bayer0 :
  cover property (partial_width && start_desc.bayer == 2'd0);
  partial_width_bayer1 :
  cover property (partial_width && start_desc.bayer == 2'd1);
  partial_width_bayer2 :
  cover property (partial_width && start_desc.bayer == 2'd2);
  partial_width_bayer3 :
  cover property (partial_width && start_desc.bayer == 2'd3);

  // halts with the read master full
  slverr_sixteen_reads :
  cover property (read_error && m_axi_rresp_i == AXI_RESP_SLVERR && reads_q == CountW'(AXI_IDS));
  abort_sixteen_reads :
  cover property (abort_written && !halted_q && reads_q == CountW'(AXI_IDS));

  // queue and pushes
  push_queue_full :
  cover property (push_refused && held_q == HeldW'(QUEUE_DEPTH));
  push_while_halted :
  cover property (push_refused && halted_q);

  // responses nobody waits for
  stray_read_response :
  cover property (r_stray);
  stray_write_response :
  cover property (b_stray);

  // stream and curve
  line_timeout_padded :
  cover property (line_timeout);
  curve_write_refused :
  cover property (curve_refused);

  // frame count limits of each mode
  video_2_frames :
  cover property (video && start_desc.frames == 4'd2);
  video_3_frames :
  cover property (video && start_desc.frames == 4'd3);
  burst_2_frames :
  cover property (burst && start_desc.frames == 4'd2);
  burst_8_frames :
  cover property (burst && start_desc.frames == 4'd8);
  bracket_2_frames :
  cover property (bracket && start_desc.frames == 4'd2);
  bracket_8_frames :
  cover property (bracket && start_desc.frames == 4'd8);

  // alternates rejected over a whole tile
  slot0_rejected :
  cover property (slot_rejected[0]);
  slot1_rejected :
  cover property (slot_rejected[1]);
  slot2_rejected :
  cover property (slot_rejected[2]);
  slot3_rejected :
  cover property (slot_rejected[3]);
  slot4_rejected :
  cover property (slot_rejected[4]);
  slot5_rejected :
  cover property (slot_rejected[5]);
  slot6_rejected :
  cover property (slot_rejected[6]);

  // pyramid builder
  pyramid_slots_full :
  cover property (pyramid_stall);

endmodule
