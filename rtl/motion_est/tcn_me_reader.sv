module tcn_me_reader
  import tcn_pkg::*;
  import tcn_me_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     halt_i,
    input  logic                     start_i,
    input  logic                     load_valid_i,
    output logic                     load_ready_o,
    input  tcn_me_load_t             load_i,
    output logic                     me_tf_rd_req_valid_o,
    input  logic                     tf_me_rd_req_ready_i,
    output tcn_rreq_t                me_tf_rd_req_o,
    input  logic                     tf_me_rd_dat_valid_i,
    output logic                     me_tf_rd_dat_ready_o,
    // rows are counted in beats, so the burst end is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_rdat_t                tf_me_rd_dat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     write_o,
    output logic                     write_ref_o,
    output logic                     write_wide_o,
    output logic                     write_bank_o,
    output logic         [ROW_W-1:0] write_row_o,
    output tcn_me_row_t              write_data_o,
    output logic                     done_o,
    output logic                     idle_o
);

  localparam int unsigned PageBeats = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned RowPx = ROW_BEATS_MAX * BEAT_PX;
  localparam int unsigned IndexW = $clog2(RowPx);
  localparam int unsigned FlightW = 8;
  localparam int unsigned KeptBeats = 2;
  localparam int unsigned KeptW = KeptBeats * AXI_DATA_W;
  localparam int unsigned G1Rows = 20;
  localparam int unsigned G2Rows = 12;
  localparam int unsigned Slots = SEEDS;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned KeptRows = 64;
  localparam int unsigned KeptRowW = $clog2(KeptRows);

  typedef struct packed {
    logic signed [COORD_W-1:0] row;
    logic signed [COORD_W-1:0] beat;
  } kept_t;

  typedef enum logic [2:0] {
    StIdle,
    StClamp,
    StIndex,
    StAddress,
    StIssue,
    StWait
  } state_e;

  state_e state_q;
  tcn_me_load_t load_q;
  logic halt_q;

  // window geometry
  logic signed [COORD_W-1:0] col_min_q;
  logic signed [COORD_W-1:0] row_clamped_q;
  logic [2:0] beats_q;
  logic [31:0] row_offset_q;
  logic [1:0] reuse_q;
  logic reuse_shift_q;
  logic [2:0] fetch_beats_q;
  logic signed [COORD_W-1:0] first_beat;
  logic signed [COORD_W-1:0] last_beat;
  logic [1:0] reuse_match;
  logic [SlotW-1:0] reuse_slot;
  logic [SlotW-1:0] keep_slot;
  logic [WIN_COLS-1:0][IndexW-1:0] index_q;

  // request side
  logic [AXI_ADDR_W-1:0] row_addr_q;
  logic signed [COORD_W-1:0] row_unclamped_q;
  logic [ROW_W-1:0] rows_issued_q;
  logic second_q;
  logic [2:0] page_room;
  logic [2:0] first_beats;
  logic split;
  logic req_fire;
  logic row_issued;
  logic [FlightW-1:0] in_flight_q;

  // receive side
  logic [ROW_BEATS_MAX-1:0][AXI_DATA_W-1:0] beat_q;
  logic [1:0] beat_index_q;
  logic [ROW_W-1:0] rows_received_q;
  logic extract_q;
  logic [ROW_W-1:0] extract_row_q;
  logic [RowPx-1:0][GRAY_W-1:0] row_pixels;
  logic [ROW_BEATS_MAX-1:0][AXI_DATA_W-1:0] row_beats;

  // last beats of every G1 window row, per frame
  logic [MAX_FRAMES-1:0] kept_valid_q;
  logic signed [MAX_FRAMES-1:0][COORD_W-1:0] kept_row_q;
  logic signed [MAX_FRAMES-1:0][COORD_W-1:0] kept_beat_q;

  // last beats of every row of three G2 windows, per frame
  logic [MAX_FRAMES-1:0][Slots-1:0] slot_valid_q;
  kept_t [MAX_FRAMES-1:0][Slots-1:0] slot_q;
  logic [Slots-1:0][1:0] slot_shared;
  logic [KeptRowW-1:0] kept_read_base_q;
  logic [KeptRowW-1:0] kept_write_base_q;
  logic [KeptBeats-1:0][AXI_DATA_W-1:0] kept_rdata;
  logic [KeptBeats-1:0][AXI_DATA_W-1:0] kept_wdata;
  logic beat_fire;
  logic row_done;

  function automatic logic signed [COORD_W-1:0] clamp(logic signed [COORD_W-1:0] value,
                                                      logic signed [COORD_W-1:0] top);
    if (value < 0) begin
      return '0;
    end
    if (value > top) begin
      return top;
    end
    return value;
  endfunction

  logic signed [COORD_W-1:0] width_top;
  logic signed [COORD_W-1:0] height_top;
  logic signed [COORD_W-1:0] col_max;
  logic signed [COORD_W-1:0] col_first;

  assign width_top  = COORD_W'(load_q.level_width) - 16'sd1;
  assign height_top = COORD_W'(load_q.level_height) - 16'sd1;
  assign col_first  = clamp(load_q.col_start, width_top);
  assign col_max    = clamp(load_q.col_start + COORD_W'(load_q.cols) - 16'sd1, width_top);

  assign load_ready_o = (state_q == StIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else if (flush_i) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (load_valid_i) begin
            state_q <= StClamp;
          end
        end
        StClamp:   state_q <= StIndex;
        StIndex:   state_q <= StAddress;
        StAddress: state_q <= StIssue;
        StIssue: begin
          if (row_issued && (rows_issued_q == load_q.rows - 1'b1)) begin
            state_q <= StWait;
          end
        end
        StWait: begin
          if (done_o) begin
            state_q <= StIdle;
          end
        end
        default:   state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_valid_i && load_ready_o) begin
      load_q <= load_i;
    end
  end

  // geometry setup
  assign first_beat = col_first >>> 3;
  assign last_beat  = col_max >>> 3;

  always_ff @(posedge clk_i) begin
    if (state_q == StClamp) begin
      col_min_q     <= {col_first[COORD_W-1:3], 3'd0};
      beats_q       <= 3'(last_beat - first_beat + 16'sd1);
      row_clamped_q <= clamp(load_q.row_start, height_top);
    end
  end

  function automatic logic [1:0] beats_shared(logic valid, kept_t kept,
                                              logic signed [COORD_W-1:0] row_start,
                                              logic signed [COORD_W-1:0] first_beat_index);
    if (!valid || (kept.row != row_start)) begin
      return 2'd0;
    end
    if (kept.beat == first_beat_index) begin
      return 2'd2;
    end
    if (kept.beat + 16'sd1 == first_beat_index) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_shared[slot] = beats_shared(
        slot_valid_q[load_q.frame][slot],
        slot_q[load_q.frame][slot],
        load_q.row_start,
        col_min_q >>> 3
      );
    end
  end

  // beats shared with the frame's kept G1 window of the tile to the left, or with one of its three
  // kept G2 windows. a G2 window that takes beats from a slot refills that slot, so the other two
  // stay for the later seeds of the same block.
  always_comb begin
    reuse_match = '0;
    reuse_slot  = '0;
    if (load_q.reuse) begin
      if (load_q.level == LEVEL_G1) begin
        reuse_match = beats_shared(
          kept_valid_q[load_q.frame],
          '{row: kept_row_q[load_q.frame], beat: kept_beat_q[load_q.frame]},
          load_q.row_start,
          col_min_q >>> 3
        );
      end else begin
        for (int slot = Slots - 1; slot >= 0; slot--) begin
          if ((slot_shared[slot] != '0) && (slot_shared[slot] >= reuse_match)) begin
            reuse_match = slot_shared[slot];
            reuse_slot  = SlotW'(slot);
          end
        end
      end
    end
    keep_slot = (reuse_match != '0) ? reuse_slot : SlotW'(load_q.slot);
  end

  // at least one beat per row is fetched, because rows are counted on the bus.
  always_ff @(posedge clk_i) begin
    if (state_q == StIndex) begin
      reuse_q       <= (3'(reuse_match) < beats_q) ? reuse_match : 2'(beats_q - 1'b1);
      reuse_shift_q <= (reuse_match == 2'd1);
      fetch_beats_q <= (3'(reuse_match) < beats_q) ? beats_q - 3'(reuse_match) : 3'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_valid_q <= '0;
    end else if (flush_i) begin
      kept_valid_q <= '0;
    end else if ((state_q == StIndex) && load_q.keep && (load_q.level == LEVEL_G1)) begin
      kept_valid_q[load_q.frame] <= (beats_q >= 3'(KeptBeats));
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == StIndex) && load_q.keep && (load_q.level == LEVEL_G1)) begin
      kept_row_q[load_q.frame]  <= load_q.row_start;
      kept_beat_q[load_q.frame] <= last_beat - 16'sd1;
    end
  end

  // G2 slots are keyed by frame, row and beat, so they stay valid for the whole job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else if (flush_i || start_i) begin
      slot_valid_q <= '0;
    end else if ((state_q == StIndex) && load_q.keep && (load_q.level == LEVEL_G2)) begin
      slot_valid_q[load_q.frame][keep_slot] <= (beats_q >= 3'(KeptBeats));
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == StIndex) && load_q.keep && (load_q.level == LEVEL_G2)) begin
      slot_q[load_q.frame][keep_slot] <= '{row: load_q.row_start, beat: last_beat - 16'sd1};
    end
  end

  // G1 rows sit at the start of a frame's words, then the three G2 slots
  always_ff @(posedge clk_i) begin
    if (state_q == StIndex) begin
      if (load_q.level == LEVEL_G1) begin
        kept_read_base_q  <= '0;
        kept_write_base_q <= '0;
      end else begin
        kept_read_base_q  <= KeptRowW'(G1Rows + G2Rows * 32'(reuse_slot));
        kept_write_base_q <= KeptRowW'(G1Rows + G2Rows * 32'(keep_slot));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIndex) begin
      row_offset_q <= 32'($unsigned(row_clamped_q)) * 32'(load_q.stride);
      for (int column = 0; column < WIN_COLS; column++) begin
        index_q[column] <=
            IndexW'(clamp(load_q.col_start + COORD_W'(column), width_top) - col_min_q);
      end
    end
  end

  // row requests
  assign page_room   = (row_addr_q[11:4] > 8'(PageBeats - ROW_BEATS_MAX))
                       ? 3'(PageBeats - 32'(row_addr_q[11:4])) : 3'(ROW_BEATS_MAX);
  assign split = !second_q && (page_room < fetch_beats_q);
  assign first_beats = split ? page_room : fetch_beats_q;

  // the halt is registered before it withdraws the request, so a request can still be taken
  // in the first cycle of a halt. the fetcher then never issues it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
    end else begin
      halt_q <= halt_i;
    end
  end

  assign me_tf_rd_req_valid_o = (state_q == StIssue) && !halt_q;
  assign me_tf_rd_req_o.addr = second_q ? row_addr_q + AXI_ADDR_W'({page_room, 4'd0}) : row_addr_q;
  assign me_tf_rd_req_o.len   = second_q ? BURST_LEN_W'(fetch_beats_q - page_room - 1'b1)
                                         : BURST_LEN_W'(first_beats - 1'b1);
  assign req_fire = me_tf_rd_req_valid_o && tf_me_rd_req_ready_i;
  assign row_issued = req_fire && !split;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q      <= 1'b0;
      rows_issued_q <= '0;
    end else if (flush_i) begin
      second_q      <= 1'b0;
      rows_issued_q <= '0;
    end else if (state_q == StAddress) begin
      second_q      <= 1'b0;
      rows_issued_q <= '0;
    end else if (req_fire) begin
      second_q <= split;
      if (!split) begin
        rows_issued_q <= rows_issued_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StAddress) begin
      row_addr_q      <= load_q.base + AXI_ADDR_W'(row_offset_q) + AXI_ADDR_W'({col_min_q, 1'b0})
                         + AXI_ADDR_W'({reuse_q, 4'd0});
      row_unclamped_q <= load_q.row_start;
    end else if (row_issued) begin
      row_unclamped_q <= row_unclamped_q + 16'sd1;
      if ((row_unclamped_q >= 0) && (row_unclamped_q < height_top)) begin
        row_addr_q <= row_addr_q + AXI_ADDR_W'(load_q.stride);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (flush_i) begin
      in_flight_q <= '0;
    end else if (req_fire || beat_fire) begin
      in_flight_q <= in_flight_q + (req_fire ? FlightW'(me_tf_rd_req_o.len) + 1'b1 : '0)
                     - FlightW'(beat_fire);
    end
  end

  // row assembly
  assign me_tf_rd_dat_ready_o = 1'b1;
  assign beat_fire = tf_me_rd_dat_valid_i;
  assign row_done = beat_fire && (beat_index_q == 2'(beats_q - 1'b1));

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      beat_q[beat_index_q] <= tf_me_rd_dat_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q    <= '0;
      rows_received_q <= '0;
      extract_q       <= 1'b0;
    end else if (flush_i) begin
      beat_index_q    <= '0;
      rows_received_q <= '0;
      extract_q       <= 1'b0;
    end else begin
      extract_q <= row_done;
      if (state_q == StAddress) begin
        beat_index_q    <= reuse_q;
        rows_received_q <= '0;
      end else if (beat_fire) begin
        beat_index_q <= row_done ? reuse_q : beat_index_q + 1'b1;
        if (row_done) begin
          rows_received_q <= rows_received_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_done) begin
      extract_row_q <= rows_received_q;
    end
  end

  // kept beats are read for the row being received, so the data is ready in
  // the cycle its row is extracted. no read is enabled while idle, because the load
  // register has no reset and its reuse bit is unknown until the first load.
  tcn_sram_1r1w #(
      .DEPTH    (MAX_FRAMES * KeptRows),
      .WIDTH    (KeptW),
      .READ_HOLD(1'b0)
  ) u_kept_beats (
      .clk_i  (clk_i),
      .we_i   (extract_q && load_q.keep),
      .wlane_i(1'b1),
      .waddr_i({load_q.frame, kept_write_base_q + KeptRowW'(extract_row_q)}),
      .wdata_i(kept_wdata),
      .re_i   (load_q.reuse && !load_ready_o),
      .raddr_i({load_q.frame, kept_read_base_q + KeptRowW'(rows_received_q)}),
      .rdata_o(kept_rdata)
  );

  always_comb begin
    row_beats = beat_q;
    if (reuse_q != '0) begin
      row_beats[0] = reuse_shift_q ? kept_rdata[1] : kept_rdata[0];
    end
    if (reuse_q == 2'd2) begin
      row_beats[1] = kept_rdata[1];
    end
    kept_wdata[0] = row_beats[2'(beats_q-3'd2)];
    kept_wdata[1] = row_beats[2'(beats_q-3'd1)];
  end

  // window row with the edge columns replicated
  assign row_pixels = row_beats;

  always_comb begin
    for (int column = 0; column < WIN_COLS; column++) begin
      write_data_o[column] = row_pixels[index_q[column]];
    end
  end

  assign write_o      = extract_q;
  assign write_ref_o  = load_q.to_ref;
  assign write_wide_o = load_q.wide;
  assign write_bank_o = load_q.bank;
  assign write_row_o  = extract_row_q;
  assign done_o       = extract_q && (extract_row_q == load_q.rows - 1'b1);

  // data of a halted job is dropped by the fetcher, so only the bus is waited for.
  assign idle_o       = halt_q || ((state_q == StIdle) && (in_flight_q == '0));

endmodule
