module tcn_ingress_stream
  import tcn_pkg::*;
  import tcn_ingress_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    halt_i,
    input  logic                    s_axis_tvalid_i,
    output logic                    s_axis_tready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [31:0] s_axis_tdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [ 3:0] s_axis_tuser_i,
    input  logic                    s_axis_tlast_i,
    input  logic                    start_i,
    input  tcn_job_t                job_i,
    output logic                    active_o,
    output logic                    active_d_o,
    output logic                    job_last_o,
    output tcn_in_events_t          events_o,
    output logic                    beat_valid_o,
    input  logic                    beat_ready_i,
    output tcn_in_raw_beat_t        beat_o,
    output logic                    frame_push_o,
    output tcn_in_frame_t           frame_o,
    input  logic                    frame_full_i
);

  typedef struct packed {
    logic [1:0][PIX_W-1:0] px;
    logic                  sof;
    logic [EXP_W-1:0]      exp_index;
    logic                  last;
  } stream_beat_t;

  stream_beat_t                               input_beat;
  stream_beat_t                               candidate;
  logic                                       candidate_valid;
  logic                                       accept;

  stream_beat_t                               hold_q;
  stream_beat_t                               hold_d;
  logic                                       hold_valid_q;
  logic                                       hold_valid_d;
  logic           [           1:0]            settle_q;
  logic           [           1:0]            settle_d;
  logic                                       settling;
  logic                                       settling_d;
  logic                                       tready_q;
  logic                                       tready_d;
  logic                                       pad_q;
  logic                                       pad_d;
  logic                                       pad_frame_q;
  logic                                       pad_frame_d;
  logic                                       job_active_q;
  logic                                       job_active_d;
  logic                                       frame_active_q;
  logic                                       frame_active_d;
  logic                                       overrun_q;
  logic                                       overrun_d;
  logic                                       armed_q;
  logic                                       armed_d;
  logic                                       frame_error_q;
  logic                                       frame_error_d;
  logic                                       job_last;
  logic                                       job_last_q;
  logic                                       frame_push;
  logic                                       frame_push_q;
  logic                                       frame_busy;
  tcn_in_frame_t                              frame_context;
  tcn_in_frame_t                              frame_context_q;
  logic           [   FRAME_W-1:0]            frame_q;
  logic           [   FRAME_W-1:0]            frame_d;
  logic           [   FRAME_W-1:0]            next_frame_q;
  logic           [   FRAME_W-1:0]            next_frame_d;
  logic           [PAIR_COL_W-1:0]            col_q;
  logic           [PAIR_COL_W-1:0]            col_d;
  logic           [  HEIGHT_W-1:0]            row_q;
  logic           [  HEIGHT_W-1:0]            row_d;
  logic           [ TIMEOUT_W-1:0]            idle_q;
  logic           [ TIMEOUT_W-1:0]            idle_d;
  logic           [AXI_ADDR_W-1:0]            next_base_q;
  logic           [AXI_ADDR_W-1:0]            base_after_first;
  logic           [AXI_ADDR_W-1:0]            base_after_next;
  tcn_in_events_t                             events_q;

  // the descriptor also carries merge settings that ingress does not use
  /* verilator lint_off UNUSEDSIGNAL */
  tcn_desc_t                                  desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [   WIDTH_W-2:0]            half_width;
  logic                                       take;
  logic                                       mismatch;
  logic           [   FRAME_W-1:0]            take_index;
  logic                                       begin_frame;
  logic                                       advance;
  logic                                       advance_pad;
  logic                                       advance_last;
  logic           [PAIR_COL_W-1:0]            col_now;
  logic           [  HEIGHT_W-1:0]            row_now;
  logic           [   FRAME_W-1:0]            frame_now;
  logic                                       fault;
  logic                                       error_reported;
  logic                                       sequence_error;
  logic                                       dropped;
  logic                                       push;
  logic           [           1:0][PIX_W-1:0] push_px;
  logic                                       push_row_last;
  logic           [AXI_ADDR_W-1:0]            region_base;

  assign desc                 = job_i.desc;
  assign half_width           = desc.width[WIDTH_W-1:1];

  assign input_beat.px[0]     = s_axis_tdata_i[PIX_W-1:0];
  assign input_beat.px[1]     = s_axis_tdata_i[16+:PIX_W];
  assign input_beat.sof       = s_axis_tuser_i[0];
  assign input_beat.exp_index = s_axis_tuser_i[3:1];
  assign input_beat.last      = s_axis_tlast_i;

  // after a job's last beat the stream waits up to three cycles for the next start, because
  // in_jc_last leaves a cycle later, the job controller answers it two cycles after that, and a
  // start of frame right behind the last beat belongs to the next queued job
  assign settling             = (settle_q != '0) && !job_active_q;

  // ready is a flop loaded with the next cycle's value. the top masks it with reset and raises
  // it with the halt, which reaches the flop a cycle late, so a halt accepts beats here too.
  assign s_axis_tready_o      = tready_q;
  assign accept               = s_axis_tvalid_i && (tready_q || halt_i);
  assign candidate            = hold_valid_q ? hold_q : input_beat;
  assign candidate_valid      = hold_valid_q ? (!pad_q && !settling) : accept;

  // exposure match
  always_comb begin
    take       = 1'b0;
    take_index = next_frame_q;
    mismatch   = 1'b0;
    if (job_active_q) begin
      if (!desc.en.exp_match) begin
        take = 1'b1;
      end else if (next_frame_q == '0) begin
        take = (candidate.exp_index == desc.frame[0].exp_index);
      end else if (candidate.exp_index == desc.frame[next_frame_q].exp_index) begin
        take = 1'b1;
      end else begin
        mismatch   = 1'b1;
        take       = (candidate.exp_index == desc.frame[0].exp_index);
        take_index = '0;
      end
    end
  end

  assign region_base = (take_index == '0) ? desc.in_base : next_base_q;

  // frame context
  always_comb begin
    frame_context                 = '0;
    frame_context.pyr.tag         = job_i.tag;
    frame_context.pyr.region_base = region_base;
    frame_context.pyr.width       = desc.width;
    frame_context.pyr.height      = desc.height;
    frame_context.pyr.gain        = desc.frame[take_index].gain;
    frame_context.pyr.pedestal    = desc.pedestal;
    frame_context.pyr.ceiling     = desc.ceiling;
    frame_context.pyr.layout      = job_i.layout;
    frame_context.bayer           = desc.bayer;
    frame_context.defect          = desc.en.defect;
    frame_context.pyramid         = desc.en.pyramid || desc.en.align;
    frame_context.job_last        = ({1'b0, take_index} == desc.frames - 1'b1);
    frame_context.threshold       = desc.defect_threshold;
    frame_context.black           = desc.frame[take_index].black;
  end

  // the ring sees a push one cycle late, so a start of frame right behind a push waits
  assign frame_busy = frame_full_i || frame_push_q;

  // beat decision
  always_comb begin
    hold_valid_d   = hold_valid_q;
    hold_d         = hold_q;
    pad_d          = pad_q;
    pad_frame_d    = pad_frame_q;
    job_active_d   = job_active_q;
    frame_active_d = frame_active_q;
    overrun_d      = overrun_q;
    armed_d        = armed_q;
    frame_error_d  = frame_error_q;
    frame_d        = frame_q;
    next_frame_d   = next_frame_q;
    col_d          = col_q;
    row_d          = row_q;
    idle_d         = idle_q;
    fault          = 1'b0;
    sequence_error = 1'b0;
    dropped        = 1'b0;
    begin_frame    = 1'b0;
    advance        = 1'b0;
    advance_pad    = 1'b0;
    push           = 1'b0;
    push_px        = '0;
    push_row_last  = 1'b0;
    job_last       = 1'b0;
    frame_push     = 1'b0;

    if (halt_i) begin
      hold_valid_d   = 1'b0;
      pad_d          = 1'b0;
      frame_active_d = 1'b0;
      overrun_d      = 1'b0;
      armed_d        = 1'b0;
      dropped        = accept && input_beat.sof;
    end else if (pad_q) begin
      if (beat_ready_i) begin
        push        = 1'b1;
        advance     = 1'b1;
        advance_pad = 1'b1;
      end
    end else if (candidate_valid) begin
      if (candidate.sof) begin
        if (frame_active_q) begin
          // pad the unfinished frame first, the start of frame waits in the hold register
          fault        = 1'b1;
          pad_d        = 1'b1;
          pad_frame_d  = 1'b1;
          hold_valid_d = 1'b1;
          hold_d       = candidate;
        end else if (take && (!beat_ready_i || frame_busy)) begin
          hold_valid_d = 1'b1;
          hold_d       = candidate;
        end else begin
          hold_valid_d   = 1'b0;
          armed_d        = 1'b0;
          overrun_d      = 1'b0;
          sequence_error = mismatch;
          if (take) begin
            begin_frame    = 1'b1;
            frame_push     = 1'b1;
            frame_d        = take_index;
            frame_active_d = 1'b1;
            frame_error_d  = 1'b0;
            idle_d         = '0;
            push           = 1'b1;
            push_px        = candidate.px;
            advance        = 1'b1;
          end else begin
            dropped = 1'b1;
            if (job_active_q && desc.en.exp_match) begin
              next_frame_d = '0;
            end
          end
        end
      end else if (frame_active_q && !overrun_q) begin
        if (!beat_ready_i) begin
          hold_valid_d = 1'b1;
          hold_d       = candidate;
        end else begin
          hold_valid_d = 1'b0;
          push         = 1'b1;
          push_px      = candidate.px;
          advance      = 1'b1;
          idle_d       = '0;
        end
      end else begin
        hold_valid_d = 1'b0;
        if (frame_active_q) begin
          fault  = 1'b1;
          idle_d = '0;
          if (candidate.last) begin
            overrun_d = 1'b0;
          end
        end else if (armed_q) begin
          fault = 1'b1;
        end
      end
    end else if (frame_active_q && (desc.line_timeout != '0) && !hold_valid_q) begin
      // cycles spent with a beat held for a full write path do not count toward the timeout
      idle_d = idle_q + 1'b1;
      if (idle_d == desc.line_timeout) begin
        fault       = 1'b1;
        pad_d       = 1'b1;
        pad_frame_d = 1'b1;
        idle_d      = '0;
      end
    end

    // line and frame position
    col_now      = begin_frame ? '0 : col_q;
    row_now      = begin_frame ? '0 : row_q;
    frame_now    = begin_frame ? take_index : frame_q;
    advance_last = !advance_pad && candidate.last;
    if (advance) begin
      if ({1'b0, col_now} == half_width - 1'b1) begin
        col_d         = '0;
        row_d         = row_now + 1'b1;
        push_row_last = 1'b1;
        // A last beat without tlast is a fault at once. Waiting for the late beats would miss
        // it after a frame's last line, where a start of frame can follow.
        if (!advance_pad && !advance_last) begin
          fault     = 1'b1;
          overrun_d = 1'b1;
        end
        if (pad_q && !pad_frame_q) begin
          pad_d = 1'b0;
        end
        if (row_now == desc.height - 1'b1) begin
          frame_active_d = 1'b0;
          pad_d          = 1'b0;
          overrun_d      = 1'b0;
          if ({1'b0, frame_now} == desc.frames - 1'b1) begin
            job_active_d = 1'b0;
            armed_d      = 1'b0;
            // in_jc_last is registered, so the registered error of a late last line still
            // reaches the job controller while this job is ingesting
            job_last     = 1'b1;
          end else begin
            next_frame_d = frame_now + 1'b1;
            armed_d      = 1'b1;
          end
        end
      end else begin
        col_d = col_now + 1'b1;
        row_d = row_now;
        if (advance_last) begin
          fault       = 1'b1;
          pad_d       = 1'b1;
          pad_frame_d = 1'b0;
        end
      end
    end

    error_reported = frame_error_q && !begin_frame;
    if (fault) begin
      frame_error_d = 1'b1;
    end

    if (start_i) begin
      job_active_d = 1'b1;
      next_frame_d = '0;
      armed_d      = 1'b0;
    end

    // settling and ready of the next cycle
    if (job_last) begin
      settle_d = 2'd3;
    end else if (settle_q != '0) begin
      settle_d = settle_q - 1'b1;
    end else begin
      settle_d = '0;
    end
    settling_d = (settle_d != '0) && !job_active_d;
    tready_d   = halt_i || (!hold_valid_d && !pad_d && !settling_d);
  end

  assign beat_valid_o    = push;
  assign beat_o.px       = push_px;
  assign beat_o.row_last = push_row_last;
  assign active_o        = job_active_q;
  assign active_d_o      = job_active_d && !flush_i;
  assign job_last_o      = job_last_q;
  assign frame_push_o    = frame_push_q;
  assign frame_o         = frame_context_q;
  assign events_o        = events_q;

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q   <= 1'b0;
      settle_q       <= '0;
      tready_q       <= 1'b1;
      pad_q          <= 1'b0;
      pad_frame_q    <= 1'b0;
      job_active_q   <= 1'b0;
      frame_active_q <= 1'b0;
      overrun_q      <= 1'b0;
      armed_q        <= 1'b0;
      frame_error_q  <= 1'b0;
      job_last_q     <= 1'b0;
      frame_push_q   <= 1'b0;
      frame_q        <= '0;
      next_frame_q   <= '0;
      col_q          <= '0;
      row_q          <= '0;
      idle_q         <= '0;
      events_q       <= '0;
    end else if (flush_i) begin
      hold_valid_q   <= 1'b0;
      settle_q       <= '0;
      tready_q       <= 1'b1;
      pad_q          <= 1'b0;
      pad_frame_q    <= 1'b0;
      job_active_q   <= 1'b0;
      frame_active_q <= 1'b0;
      overrun_q      <= 1'b0;
      armed_q        <= 1'b0;
      frame_error_q  <= 1'b0;
      job_last_q     <= 1'b0;
      frame_push_q   <= 1'b0;
      frame_q        <= '0;
      next_frame_q   <= '0;
      col_q          <= '0;
      row_q          <= '0;
      idle_q         <= '0;
      events_q       <= '{frame_dropped: accept && input_beat.sof, default: 1'b0};
    end else begin
      hold_valid_q            <= hold_valid_d;
      settle_q                <= settle_d;
      tready_q                <= tready_d;
      pad_q                   <= pad_d;
      pad_frame_q             <= pad_frame_d;
      job_active_q            <= job_active_d;
      frame_active_q          <= frame_active_d;
      overrun_q               <= overrun_d;
      armed_q                 <= armed_d;
      frame_error_q           <= frame_error_d;
      job_last_q              <= job_last;
      frame_push_q            <= frame_push;
      frame_q                 <= frame_d;
      next_frame_q            <= next_frame_d;
      col_q                   <= col_d;
      row_q                   <= row_d;
      idle_q                  <= idle_d;
      events_q.frame_error    <= fault && !error_reported;
      events_q.sequence_error <= sequence_error;
      events_q.frame_dropped  <= dropped;
    end
  end

  // held beat and frame context
  always_ff @(posedge clk_i) begin
    if (hold_valid_d && !hold_valid_q) begin
      hold_q <= hold_d;
    end
    if (frame_push) begin
      frame_context_q <= frame_context;
    end
  end

  // both possible next bases come from flops, so the stream only steers the mux
  assign base_after_first = desc.in_base + AXI_ADDR_W'(desc.frame_pitch);
  assign base_after_next  = next_base_q + AXI_ADDR_W'(desc.frame_pitch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_base_q <= '0;
    end else if (frame_push) begin
      next_base_q <= (take_index == '0) ? base_after_first : base_after_next;
    end
  end

endmodule
