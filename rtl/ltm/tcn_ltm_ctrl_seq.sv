module tcn_ltm_ctrl_seq
  import tcn_ltm_pkg::*;
#(
    localparam int unsigned Units = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic job_start_i,
    // a pass reads only the stream fields of the shadow set
    /* verilator lint_off UNUSEDSIGNAL */
    input tcn_ltm_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic halt_start_i,

    // fences
    input logic rd_done_i,
    input logic luma_done_i,
    input logic pyramid_done_i,
    input logic recon_done_i,
    input logic apply_done_i,
    input logic wr_idle_i,

    output logic                        pass_start_o,
    output tcn_ltm_pass_t               pass_o,
    output logic                        busy_o,
    output logic                        job_done_o,
    output tcn_ltm_pass_e               status_pass_o,
    output logic          [LEVEL_W-1:0] status_level_o
);

  // one done flag per unit
  localparam int unsigned UnitRd = 0;
  localparam int unsigned UnitLuma = 1;
  localparam int unsigned UnitPyramid = 2;
  localparam int unsigned UnitRecon = 3;
  localparam int unsigned UnitApply = 4;

  logic                        busy_q;
  logic                        first_q;
  logic                        load_q;
  logic                        pass_start_q;
  logic                        active_q;
  logic          [  Units-1:0] seen_q;
  logic                        all_seen_q;
  tcn_ltm_pass_t               pass_q;

  logic          [  Units-1:0] done;
  logic          [  Units-1:0] participants;
  logic                        all_seen;
  logic                        fence_done;
  logic                        job_done;
  logic                        pass_load;
  tcn_ltm_pass_e               next_kind;
  logic          [LEVEL_W-1:0] next_level;
  tcn_ltm_pass_t               next_pass;

  function automatic tcn_ltm_rd_stream_t level_stream(tcn_ltm_layout_t layout,
                                                      logic [LEVEL_W-1:0] level, logic e_plane);
    tcn_ltm_rd_stream_t stream;
    stream.enable  = 1'b1;
    stream.chunked = 1'b0;
    stream.rows    = layout.height[level];
    if (e_plane) begin
      stream.base      = layout.e_base[level];
      stream.stride    = STRIDE_W'(layout.e_stride[level]);
      stream.row_bytes = 16'({layout.width[level], 2'b00});
    end else begin
      stream.base      = layout.g_base[level];
      stream.stride    = STRIDE_W'(layout.g_stride[level]);
      stream.row_bytes = 16'({layout.width[level], 1'b0});
    end
    return stream;
  endfunction

  // units taking part in each pass
  always_comb begin
    participants = '0;
    participants[UnitRd] = 1'b1;
    case (pass_q.kind)
      PASS_PYRAMID: begin
        participants[UnitLuma]    = 1'b1;
        participants[UnitPyramid] = 1'b1;
      end
      PASS_RECON: begin
        participants[UnitRecon] = 1'b1;
      end
      PASS_APPLY: begin
        participants[UnitLuma]  = 1'b1;
        participants[UnitApply] = 1'b1;
      end
      default: begin
        participants[UnitLuma]    = 1'b1;
        participants[UnitPyramid] = 1'b1;
        participants[UnitApply]   = 1'b1;
      end
    endcase
  end

  assign done[UnitRd]      = rd_done_i;
  assign done[UnitLuma]    = luma_done_i;
  assign done[UnitPyramid] = pyramid_done_i;
  assign done[UnitRecon]   = recon_done_i;
  assign done[UnitApply]   = apply_done_i;

  // fence
  assign all_seen          = (seen_q | ~participants) == '1;
  assign fence_done        = active_q && !pass_start_q && all_seen_q && wr_idle_i && !halt_start_i;
  assign job_done          = fence_done && pass_q.last;
  assign pass_load         = load_q && !halt_start_i;

  // done pulses count from the cycle after the start. the idle flag is read from the second
  // cycle after the last of them, so a write master that goes busy a cycle late is still seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q     <= '0;
      all_seen_q <= 1'b0;
    end else if (pass_load || pass_start_q) begin
      seen_q     <= '0;
      all_seen_q <= 1'b0;
    end else if (active_q) begin
      seen_q     <= seen_q | (done & participants);
      all_seen_q <= all_seen;
    end
  end

  // job and pass state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      first_q      <= 1'b0;
      load_q       <= 1'b0;
      pass_start_q <= 1'b0;
      active_q     <= 1'b0;
    end else if (halt_start_i) begin
      busy_q       <= 1'b0;
      first_q      <= 1'b0;
      load_q       <= 1'b0;
      pass_start_q <= 1'b0;
      active_q     <= 1'b0;
    end else begin
      pass_start_q <= pass_load;
      if (job_start_i) begin
        busy_q  <= 1'b1;
        first_q <= 1'b1;
        load_q  <= 1'b1;
      end else if (pass_load) begin
        first_q  <= 1'b0;
        load_q   <= 1'b0;
        active_q <= 1'b1;
      end else if (fence_done) begin
        active_q <= 1'b0;
        load_q   <= !pass_q.last;
        busy_q   <= !pass_q.last;
      end
    end
  end

  // next pass
  always_comb begin
    next_kind  = PASS_RECON;
    next_level = pass_q.level - 1'b1;
    if (first_q) begin
      next_kind  = (job_i.desc.ctrl.seq == SEQ_FUSED) ? PASS_FUSED : PASS_PYRAMID;
      next_level = '0;
    end else if ((pass_q.kind == PASS_PYRAMID) || (pass_q.kind == PASS_FUSED)) begin
      next_level = job_i.desc.ctrl.levels - 1'b1;
    end else if (pass_q.level == LEVEL_W'(1)) begin
      next_kind  = PASS_APPLY;
      next_level = '0;
    end
  end

  always_comb begin
    tcn_ltm_rd_stream_t raw;
    tcn_ltm_rd_stream_t gain_plane;

    raw = '0;
    raw.enable = 1'b1;
    raw.chunked = 1'b1;
    raw.base = job_i.desc.in_base;
    raw.stride = job_i.desc.in_stride;
    raw.row_bytes  = job_i.desc.ctrl.in_16 ? 16'({job_i.desc.width, 1'b0})
                                           : 16'({job_i.desc.width, 2'b00});
    raw.rows = job_i.desc.height;

    gain_plane = level_stream(job_i.layout, LEVEL_W'(1), 1'b1);

    next_pass = '0;
    next_pass.kind = next_kind;
    case (next_kind)
      PASS_PYRAMID: begin
        next_pass.hist  = job_i.desc.ctrl.hist;
        next_pass.rd[0] = raw;
      end
      PASS_RECON: begin
        next_pass.level = next_level;
        next_pass.last  = (next_level == LEVEL_W'(1)) && (job_i.desc.ctrl.seq == SEQ_FUSED);
        next_pass.rd[0] = level_stream(job_i.layout, next_level, 1'b0);
        next_pass.rd[1] = level_stream(job_i.layout, next_level + 1'b1, 1'b0);
        if ((next_level + 1'b1) < job_i.desc.ctrl.levels) begin
          next_pass.rd[2] = level_stream(job_i.layout, next_level + 1'b1, 1'b1);
        end
      end
      PASS_APPLY: begin
        next_pass.gain_in    = 1'b1;
        next_pass.last       = 1'b1;
        next_pass.rd[0]      = raw;
        next_pass.rd[1]      = gain_plane;
        next_pass.rd[1].base = job_i.desc.gain_out_base;
      end
      default: begin
        next_pass.gain_in = job_i.desc.ctrl.gain_in;
        next_pass.hist    = job_i.desc.ctrl.hist;
        next_pass.rd[0]   = raw;
        if (job_i.desc.ctrl.gain_in) begin
          next_pass.rd[1]      = gain_plane;
          next_pass.rd[1].base = job_i.desc.gain_in_base;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= '0;
    end else if (pass_load) begin
      pass_q <= next_pass;
    end
  end

  assign pass_start_o   = pass_start_q;
  assign pass_o         = pass_q;
  assign busy_o         = busy_q;
  assign job_done_o     = job_done;

  // status shows the pass once it is loaded
  assign status_pass_o  = (busy_q && !first_q) ? pass_q.kind : PASS_PYRAMID;
  assign status_level_o = (busy_q && !first_q) ? pass_q.level : '0;

endmodule
