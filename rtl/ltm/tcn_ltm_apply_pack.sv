module tcn_ltm_apply_pack
  import tcn_pkg::AXI_ADDR_W;
  import tcn_pkg::AXI_DATA_W;
  import tcn_pkg::AXI_STRB_W;
  import tcn_pkg::BURST_LEN_W;
  import tcn_ltm_pkg::*;
  import tcn_ltm_apply_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                  start_i,
    input logic [AXI_ADDR_W-1:0] out_base_i,
    input logic [  STRIDE_W-1:0] out_stride_i,

    input logic                pair_valid_i,
    input tcn_ltm_apply_pair_t pair_i,

    // chunk buffers, claimed by the first quad of a chunk
    input  logic claim_i,
    output logic room_o,

    output logic            wr_beat_valid_o,
    input  logic            wr_beat_ready_i,
    output tcn_ltm_wbeat_t  wr_beat_o,
    output logic            wr_burst_valid_o,
    input  logic            wr_burst_ready_i,
    output tcn_ltm_wburst_t wr_burst_o,

    output logic done_o
);

  // four chunk buffers fill the same two macros as two, and a short last chunk of a row then
  // does not hold up the next row while its neighbour drains
  localparam int unsigned Buffers = 4;
  localparam int unsigned BufferW = $clog2(Buffers);
  localparam int unsigned RowBeats = CHUNK_MAX_QUADS / QUADS_PER_BEAT;
  localparam int unsigned BeatW = $clog2(RowBeats);
  localparam int unsigned QuadShift = $clog2(QUADS_PER_BEAT);
  localparam int unsigned RamDepth = Buffers * 2 * RowBeats;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned LaneW = AXI_DATA_W / QUADS_PER_BEAT;
  localparam int unsigned QuadCountW = CHUNK_QUAD_W + 1;
  localparam int unsigned BeatCountW = BeatW + 1;
  localparam int unsigned OpenW = $clog2(Buffers + 1);
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatCountFifoW = $clog2(BeatDepth + 1);
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned PendingW = $clog2(BurstDepth * RowBeats + 1);

  typedef struct packed {
    logic [BufferW-1:0] buffer;
    logic [AXI_ADDR_W-1:0] addr;
    logic [QuadCountW-1:0] quads;
    logic last;
  } chunk_t;

  typedef struct packed {
    tcn_ltm_wburst_t burst;
    logic last;
  } burst_t;

  // buffers in use, from the claim of a chunk's first quad to the read of its last beat
  logic [OpenW-1:0] open_q;
  logic             release_buffer;

  assign room_o = (open_q != OpenW'(Buffers));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (flush_i || start_i) begin
      open_q <= '0;
    end else if (claim_i != release_buffer) begin
      open_q <= claim_i ? open_q + 1'b1 : open_q - 1'b1;
    end
  end

  // fill side: pixel pairs into the chunk buffer, top row then bottom row of each quad
  logic   [     BufferW-1:0] fill_buffer_q;
  logic   [CHUNK_QUAD_W-1:0] quad_q;
  logic   [        QX_W-1:0] chunk_x_q;
  logic   [  AXI_ADDR_W-1:0] row_base_q;
  logic                      chunk_end;
  chunk_t                    chunk_in;

  assign chunk_end = pair_valid_i && pair_i.bottom && (pair_i.chunk_last || pair_i.x_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_buffer_q <= '0;
      quad_q        <= '0;
    end else if (flush_i || start_i) begin
      fill_buffer_q <= '0;
      quad_q        <= '0;
    end else if (chunk_end) begin
      fill_buffer_q <= fill_buffer_q + 1'b1;
      quad_q        <= '0;
    end else if (pair_valid_i && pair_i.bottom) begin
      quad_q <= quad_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      row_base_q <= out_base_i;
    end else if (chunk_end && pair_i.x_last) begin
      row_base_q <= row_base_q + AXI_ADDR_W'({out_stride_i, 1'b0});
    end
    if (pair_valid_i && !pair_i.bottom && (quad_q == '0)) begin
      chunk_x_q <= pair_i.x;
    end
  end

  assign chunk_in.buffer = fill_buffer_q;
  assign chunk_in.addr   = row_base_q + AXI_ADDR_W'({chunk_x_q, 2'b00});
  assign chunk_in.quads  = QuadCountW'(quad_q) + 1'b1;
  assign chunk_in.last   = pair_i.x_last && pair_i.y_last;

  // closed chunks; the claim keeps them within the buffers
  logic   chunk_valid;
  logic   chunk_take;
  chunk_t chunk_head;

  // verilator lint_off PINCONNECTEMPTY
  tcn_fifo #(
      .T    (chunk_t),
      .DEPTH(Buffers)
  ) u_chunks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (chunk_end),
      .in_ready_o (),
      .in_data_i  (chunk_in),
      .out_valid_o(chunk_valid),
      .out_ready_i(chunk_take),
      .out_data_o (chunk_head),
      .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // drain side: each row of a chunk in bursts split at 4 KB
  typedef enum logic [1:0] {
    DrainIdle,
    DrainPlan,
    DrainRead
  } drain_e;

  drain_e                      drain_q;
  logic   [       BufferW-1:0] buffer_q;
  logic   [    QuadCountW-1:0] quads_q;
  logic                        last_q;
  logic                        bottom_q;
  logic   [    AXI_ADDR_W-1:0] burst_addr_q;
  logic   [    AXI_ADDR_W-1:0] bottom_addr_q;
  logic   [    BeatCountW-1:0] row_left_q;
  logic   [    BeatCountW-1:0] burst_left_q;
  logic   [         BeatW-1:0] beat_q;
  logic   [    BeatCountW-1:0] row_beats;
  logic   [    BeatCountW-1:0] burst_beats;
  logic   [               8:0] page_beats;
  logic                        plan;
  logic                        read;
  logic                        burst_end;
  logic                        row_end;
  logic                        read_credit;
  logic                        burst_space;
  burst_t                      burst_in;
  logic   [BeatCountFifoW-1:0] beat_count;
  logic                        read_pending_q;
  logic   [    AXI_STRB_W-1:0] read_strb_q;
  logic   [    AXI_STRB_W-1:0] strb;

  assign row_beats      = BeatCountW'((quads_q + QuadCountW'(QUADS_PER_BEAT - 1)) >> QuadShift);
  assign page_beats     = beats_to_page(burst_addr_q[11:0]);
  assign burst_beats    = (9'(row_left_q) < page_beats) ? row_left_q : BeatCountW'(page_beats);
  assign chunk_take     = (drain_q == DrainIdle) && chunk_valid;
  assign plan           = (drain_q == DrainPlan) && burst_space;
  assign read_credit    = (32'(beat_count) + 32'(read_pending_q)) < BeatDepth;
  assign read           = (drain_q == DrainRead) && read_credit;
  assign burst_end      = (burst_left_q == BeatCountW'(1));
  assign row_end        = (row_left_q == BeatCountW'(1));

  // a buffer is free once its last beat is read
  assign release_buffer = read && row_end && bottom_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= DrainIdle;
    end else if (flush_i || start_i) begin
      drain_q <= DrainIdle;
    end else begin
      case (drain_q)
        DrainIdle: begin
          if (chunk_take) begin
            drain_q <= DrainPlan;
          end
        end
        DrainPlan: begin
          if (plan) begin
            drain_q <= DrainRead;
          end
        end
        default: begin
          if (read && burst_end) begin
            drain_q <= (row_end && bottom_q) ? DrainIdle : DrainPlan;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_take) begin
      buffer_q <= chunk_head.buffer;
      quads_q <= chunk_head.quads;
      last_q <= chunk_head.last;
      bottom_q <= 1'b0;
      burst_addr_q <= chunk_head.addr;
      bottom_addr_q <= chunk_head.addr + AXI_ADDR_W'(out_stride_i);
      row_left_q <= BeatCountW'((chunk_head.quads + QuadCountW'(QUADS_PER_BEAT - 1)) >> QuadShift);
      beat_q <= '0;
    end else if (plan) begin
      burst_left_q <= burst_beats;
    end else if (read) begin
      burst_left_q <= burst_left_q - 1'b1;
      row_left_q   <= row_left_q - 1'b1;
      beat_q       <= beat_q + 1'b1;
      burst_addr_q <= burst_addr_q + AXI_ADDR_W'(AXI_STRB_W);
      if (row_end) begin
        bottom_q     <= 1'b1;
        burst_addr_q <= bottom_addr_q;
        row_left_q   <= row_beats;
        beat_q       <= '0;
      end
    end
  end

  // strobes cover the quads of the row up to its last one
  always_comb begin
    logic [QuadCountW-1:0] quads_before;
    quads_before = QuadCountW'({beat_q, 2'b00});
    for (int lane = 0; lane < QUADS_PER_BEAT; lane++) begin
      strb[lane*4+:4] = (quads_before + QuadCountW'(lane) < quads_q) ? 4'hf : 4'h0;
    end
  end

  // chunk buffer, one 32-bit lane per quad
  logic [  RamAddrW-1:0] ram_waddr;
  logic [  RamAddrW-1:0] ram_raddr;
  logic [     LaneW-1:0] ram_lane;
  logic [AXI_DATA_W-1:0] ram_rdata;

  assign ram_lane  = {(LaneW / 2)'(pair_i.px[1]), (LaneW / 2)'(pair_i.px[0])};

  assign ram_waddr = {fill_buffer_q, pair_i.bottom, quad_q[CHUNK_QUAD_W-1:QuadShift]};
  assign ram_raddr = {buffer_q, bottom_q, beat_q};

  tcn_sram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH(AXI_DATA_W),
      .LANES(QUADS_PER_BEAT)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (pair_valid_i),
      .wlane_i(QUADS_PER_BEAT'(1) << quad_q[QuadShift-1:0]),
      .waddr_i(ram_waddr),
      .wdata_i({QUADS_PER_BEAT{ram_lane}}),
      .re_i   (read),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_strb_q <= strb;
    end
  end

  // beats, with the bytes past the row cleared
  tcn_ltm_wbeat_t beat_in;

  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      beat_in.data[b*8+:8] = read_strb_q[b] ? ram_rdata[b*8+:8] : 8'h00;
    end
    beat_in.strb = read_strb_q;
  end

  // verilator lint_off PINCONNECTEMPTY
  tcn_fifo #(
      .T    (tcn_ltm_wbeat_t),
      .DEPTH(BeatDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (),
      .in_data_i  (beat_in),
      .out_valid_o(wr_beat_valid_o),
      .out_ready_i(wr_beat_ready_i),
      .out_data_o (wr_beat_o),
      .count_o    (beat_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // a burst goes out once all its beats have been taken
  logic                  burst_valid;
  burst_t                burst_head;
  logic   [PendingW-1:0] pending_q;
  logic                  beat_sent;
  logic                  burst_sent;

  assign burst_in.burst.addr = burst_addr_q;
  assign burst_in.burst.len  = BURST_LEN_W'(burst_beats - 1'b1);
  assign burst_in.last       = last_q && bottom_q && (burst_beats == row_left_q);

  // verilator lint_off PINCONNECTEMPTY
  tcn_fifo #(
      .T    (burst_t),
      .DEPTH(BurstDepth)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (plan),
      .in_ready_o (burst_space),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_sent),
      .out_data_o (burst_head),
      .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign beat_sent        = wr_beat_valid_o && wr_beat_ready_i;
  assign wr_burst_valid_o = burst_valid && (pending_q > PendingW'(burst_head.burst.len));
  assign wr_burst_o       = burst_head.burst;
  assign burst_sent       = wr_burst_valid_o && wr_burst_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      done_o    <= 1'b0;
    end else if (flush_i) begin
      pending_q <= '0;
      done_o    <= 1'b0;
    end else begin
      pending_q <= pending_q + PendingW'(beat_sent)
                 - (burst_sent ? PendingW'(burst_head.burst.len) + 1'b1 : '0);
      done_o <= burst_sent && burst_head.last;
    end
  end

endmodule
