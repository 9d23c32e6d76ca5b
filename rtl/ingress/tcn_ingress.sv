module tcn_ingress
  import tcn_pkg::*;
  import tcn_ingress_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       s_axis_tvalid_i,
    output logic                       s_axis_tready_o,
    input  logic           [     31:0] s_axis_tdata_i,
    input  logic           [      3:0] s_axis_tuser_i,
    input  logic                       s_axis_tlast_i,
    input  logic                       jc_in_start_i,
    input  tcn_job_t                   jc_in_job_i,
    output logic                       in_jc_ready_o,
    output logic                       in_jc_last_o,
    output logic                       in_jc_written_o,
    output logic           [TAG_W-1:0] in_jc_written_tag_o,
    output tcn_in_events_t             in_jc_events_o,
    output logic                       in_jc_idle_o,
    input  logic                       jc_all_halt_i,
    input  logic                       jc_all_flush_i,
    output logic                       in_ow_req_valid_o,
    input  logic                       ow_in_req_ready_i,
    output tcn_wreq_t                  in_ow_req_o,
    output logic                       in_ow_dat_valid_o,
    input  logic                       ow_in_dat_ready_i,
    output tcn_wdat_t                  in_ow_dat_o
);

  localparam int unsigned BeatDepth = 4;
  localparam int unsigned ForkDepth = 2;
  localparam int unsigned PyramidFrames = 4;
  localparam int unsigned JobSlots = 2;

  typedef struct packed {
    tcn_in_px_beat_t beat;
    tcn_pyr_frame_t  frame;
    logic            pyramid;
    logic            job_last;
  } fork_entry_t;

  // the datapath behind the stream parser runs on a gated clock, open while a job is ingesting
  // or anything is in flight, and the parser keeps the free-running clock to watch for frames
  // between jobs
  logic datapath_enable;
  logic datapath_clk;
  logic datapath_idle;

  tcn_clock_gate u_datapath_gate (
      .clk_i    (clk_i),
      .en_i     (datapath_enable),
      .test_en_i(1'b0),
      .clk_o    (datapath_clk)
  );

  // stream parsing
  logic             stream_active;
  logic             stream_active_d;
  logic             stream_beat_valid;
  logic             stream_beat_ready;
  tcn_in_raw_beat_t stream_beat;
  logic             frame_push;
  tcn_in_frame_t    frame_context;
  logic             frame_full;

  tcn_ingress_stream u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (jc_all_flush_i),
      .halt_i         (jc_all_halt_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .start_i        (jc_in_start_i),
      .job_i          (jc_in_job_i),
      .active_o       (stream_active),
      .active_d_o     (stream_active_d),
      .job_last_o     (in_jc_last_o),
      .events_o       (in_jc_events_o),
      .beat_valid_o   (stream_beat_valid),
      .beat_ready_i   (stream_beat_ready),
      .beat_o         (stream_beat),
      .frame_push_o   (frame_push),
      .frame_o        (frame_context),
      .frame_full_i   (frame_full)
  );

  logic                                       raw_valid;
  logic                                       raw_ready;
  tcn_in_raw_beat_t                           raw_beat;
  logic             [$clog2(BeatDepth+1)-1:0] beat_count;

  tcn_fifo #(
      .T    (tcn_in_raw_beat_t),
      .DEPTH(BeatDepth)
  ) u_beat_fifo (
      .clk_i      (datapath_clk),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_flush_i),
      .in_valid_i (stream_beat_valid),
      .in_ready_o (stream_beat_ready),
      .in_data_i  (stream_beat),
      .out_valid_o(raw_valid),
      .out_ready_i(raw_ready),
      .out_data_o (raw_beat),
      .count_o    (beat_count)
  );

  // defect window, black level and pedestal
  logic            px_valid;
  logic            px_ready;
  tcn_in_px_beat_t px_beat;
  tcn_pyr_frame_t  px_frame;
  logic            px_pyramid;
  logic            px_job_last;
  logic            defect_idle;

  tcn_ingress_defect u_defect (
      .clk_i        (datapath_clk),
      .rst_ni       (rst_ni),
      .flush_i      (jc_all_flush_i),
      .beat_valid_i (raw_valid),
      .beat_ready_o (raw_ready),
      .beat_i       (raw_beat),
      .frame_push_i (frame_push),
      .frame_i      (frame_context),
      .frame_full_o (frame_full),
      .px_valid_o   (px_valid),
      .px_ready_i   (px_ready),
      .px_o         (px_beat),
      .px_frame_o   (px_frame),
      .px_pyramid_o (px_pyramid),
      .px_job_last_o(px_job_last),
      .idle_o       (defect_idle)
  );

  // fork to the packer and the pyramid
  fork_entry_t                           fork_entry;
  fork_entry_t                           fork_head;
  logic                                  fork_valid;
  logic                                  fork_ready;
  logic        [$clog2(ForkDepth+1)-1:0] fork_count;
  logic                                  pack_sent_q;
  logic                                  pyramid_sent_q;
  logic                                  pack_valid;
  logic                                  pack_ready;
  logic                                  pyramid_valid;
  logic                                  pyramid_ready;
  logic                                  pack_done;
  logic                                  pyramid_done;
  logic                                  frame_list_ready;
  logic                                  frame_list_head;
  logic                                  frame_list_valid;
  logic                                  py_frame_written;
  logic        [              TAG_W-1:0] py_frame_written_tag;

  assign fork_entry.beat     = px_beat;
  assign fork_entry.frame    = px_frame;
  assign fork_entry.pyramid  = px_pyramid;
  assign fork_entry.job_last = px_job_last;

  // the defect output is registered here, so the fork's handshakes never cross from one
  // layout part to the next in a cycle
  tcn_fifo #(
      .T    (fork_entry_t),
      .DEPTH(ForkDepth)
  ) u_fork_fifo (
      .clk_i      (datapath_clk),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_flush_i),
      .in_valid_i (px_valid),
      .in_ready_o (px_ready),
      .in_data_i  (fork_entry),
      .out_valid_o(fork_valid),
      .out_ready_i(fork_ready),
      .out_data_o (fork_head),
      .count_o    (fork_count)
  );

  assign pack_valid = fork_valid && !pack_sent_q;
  assign pyramid_valid = fork_valid && fork_head.pyramid && !pyramid_sent_q &&
                         (!fork_head.beat.frame_first || frame_list_ready);
  assign pack_done = pack_sent_q || (pack_valid && pack_ready);
  assign pyramid_done = !fork_head.pyramid || pyramid_sent_q || (pyramid_valid && pyramid_ready);
  assign fork_ready = pack_done && pyramid_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_sent_q    <= 1'b0;
      pyramid_sent_q <= 1'b0;
    end else if (jc_all_flush_i) begin
      pack_sent_q    <= 1'b0;
      pyramid_sent_q <= 1'b0;
    end else if (fork_valid) begin
      pack_sent_q    <= pack_done && !fork_ready;
      pyramid_sent_q <= pyramid_done && fork_head.pyramid && !fork_ready;
    end
  end

  // raw packing
  logic            raw_req_valid;
  logic            raw_req_ready;
  tcn_in_raw_req_t raw_req;
  logic            raw_dat_valid;
  logic            raw_dat_ready;
  tcn_wdat_t       raw_dat;
  logic            pack_idle;

  tcn_ingress_pack u_pack (
      .clk_i        (datapath_clk),
      .rst_ni       (rst_ni),
      .flush_i      (jc_all_flush_i),
      .px_valid_i   (pack_valid),
      .px_ready_o   (pack_ready),
      .px_i         (fork_head.beat),
      .region_base_i(fork_head.frame.region_base),
      .raw_stride_i (fork_head.frame.layout.raw_stride),
      .tag_i        (fork_head.frame.tag),
      .job_last_i   (fork_head.job_last),
      .req_valid_o  (raw_req_valid),
      .req_ready_i  (raw_req_ready),
      .req_o        (raw_req),
      .dat_valid_o  (raw_dat_valid),
      .dat_ready_i  (raw_dat_ready),
      .dat_o        (raw_dat),
      .idle_o       (pack_idle)
  );

  // gray pyramid
  logic      py_req_valid;
  logic      py_req_ready;
  tcn_wreq_t py_req;
  logic      py_dat_valid;
  logic      py_dat_ready;
  tcn_wdat_t py_dat;
  logic      py_idle;

  tcn_ingress_pyramid u_pyramid (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_i               (jc_all_flush_i),
      .px_valid_i            (pyramid_valid),
      .px_ready_o            (pyramid_ready),
      .px_i                  (fork_head.beat.px),
      .px_first_i            (fork_head.beat.frame_first),
      .px_last_i             (fork_head.beat.frame_last),
      .frame_i               (fork_head.frame),
      .py_req_valid_o        (py_req_valid),
      .py_req_ready_i        (py_req_ready),
      .py_req_o              (py_req),
      .py_dat_valid_o        (py_dat_valid),
      .py_dat_ready_i        (py_dat_ready),
      .py_dat_o              (py_dat),
      .py_frame_written_o    (py_frame_written),
      .py_frame_written_tag_o(py_frame_written_tag),
      .py_idle_o             (py_idle)
  );

  // which pyramid frames end their job

  /* verilator lint_off PINCONNECTEMPTY */
  tcn_fifo #(
      .T    (logic),
      .DEPTH(PyramidFrames)
  ) u_frame_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_flush_i),
      .in_valid_i (pyramid_valid && pyramid_ready && fork_head.beat.frame_first),
      .in_ready_o (frame_list_ready),
      .in_data_i  (fork_head.job_last),
      .out_valid_o(frame_list_valid),
      .out_ready_i(py_frame_written),
      .out_data_o (frame_list_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // write arbitration
  logic             raw_done;
  logic [TAG_W-1:0] raw_done_tag;
  logic             py_pending;
  logic [TAG_W-1:0] py_pending_tag;
  logic             burst_open_d;
  logic             arb_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  tcn_ingress_wr_arb u_wr_arb (
      .clk_i           (datapath_clk),
      .rst_ni          (rst_ni),
      .flush_i         (jc_all_flush_i),
      .halt_i          (jc_all_halt_i),
      .raw_req_valid_i (raw_req_valid),
      .raw_req_ready_o (raw_req_ready),
      .raw_req_i       (raw_req),
      .raw_dat_valid_i (raw_dat_valid),
      .raw_dat_ready_o (raw_dat_ready),
      .raw_dat_i       (raw_dat),
      .py_req_valid_i  (py_req_valid),
      .py_req_ready_o  (py_req_ready),
      .py_req_i        (py_req),
      .py_dat_valid_i  (py_dat_valid),
      .py_dat_ready_o  (py_dat_ready),
      .py_dat_i        (py_dat),
      .req_valid_o     (in_ow_req_valid_o),
      .req_ready_i     (ow_in_req_ready_i),
      .req_o           (in_ow_req_o),
      .dat_valid_o     (in_ow_dat_valid_o),
      .dat_ready_i     (ow_in_dat_ready_i),
      .dat_o           (in_ow_dat_o),
      .raw_done_o      (raw_done),
      .raw_done_tag_o  (raw_done_tag),
      .py_pending_o    (py_pending),
      .py_pending_tag_o(py_pending_tag),
      .burst_open_o    (),
      .burst_open_d_o  (burst_open_d),
      .idle_o          (arb_idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // job completion, in start order
  logic [JobSlots-1:0]            job_valid_q;
  logic [JobSlots-1:0]            job_valid_d;
  logic [JobSlots-1:0][TAG_W-1:0] job_tag_q;
  logic [JobSlots-1:0][TAG_W-1:0] job_tag_d;
  logic [JobSlots-1:0]            job_pyramid_q;
  logic [JobSlots-1:0]            job_pyramid_d;
  logic [JobSlots-1:0]            job_raw_done_q;
  logic [JobSlots-1:0]            job_raw_done_d;
  logic [JobSlots-1:0]            job_pyramid_done_q;
  logic [JobSlots-1:0]            job_pyramid_done_d;
  logic                           job_head_q;
  logic                           job_head_d;
  logic                           job_tail;
  logic                           job_tail_d;
  logic                           job_complete;
  logic                           pyramid_job_done_q;
  logic [   TAG_W-1:0]            pyramid_job_tag_q;
  logic                           written_q;
  logic [   TAG_W-1:0]            written_tag_q;
  logic                           ready_q;
  logic                           ready_d;
  logic                           idle_q;
  logic                           idle_d;

  // a pyramid burst leaves its builder before the write master takes its request, so a job
  // also waits for its own pyramid request to leave the arbiter
  assign job_tail = job_head_q ^ job_valid_q[job_head_q];
  assign job_complete = job_valid_q[job_head_q] && job_raw_done_q[job_head_q] &&
                        (job_pyramid_done_q[job_head_q] || !job_pyramid_q[job_head_q]) &&
                        !(py_pending && (py_pending_tag == job_tag_q[job_head_q]));

  always_comb begin
    job_valid_d        = job_valid_q;
    job_tag_d          = job_tag_q;
    job_pyramid_d      = job_pyramid_q;
    job_raw_done_d     = job_raw_done_q;
    job_pyramid_done_d = job_pyramid_done_q;
    job_head_d         = job_head_q;
    for (int j = 0; j < JobSlots; j++) begin
      if (job_valid_q[j] && raw_done && (job_tag_q[j] == raw_done_tag)) begin
        job_raw_done_d[j] = 1'b1;
      end
      if (job_valid_q[j] && pyramid_job_done_q && (job_tag_q[j] == pyramid_job_tag_q)) begin
        job_pyramid_done_d[j] = 1'b1;
      end
    end
    if (job_complete) begin
      job_valid_d[job_head_q] = 1'b0;
      job_head_d              = !job_head_q;
    end
    if (jc_in_start_i) begin
      job_valid_d[job_tail]        = 1'b1;
      job_tag_d[job_tail]          = jc_in_job_i.tag;
      job_pyramid_d[job_tail]      = jc_in_job_i.desc.en.pyramid || jc_in_job_i.desc.en.align;
      job_raw_done_d[job_tail]     = 1'b0;
      job_pyramid_done_d[job_tail] = 1'b0;
    end
    if (jc_all_flush_i) begin
      job_valid_d        = '0;
      job_tag_d          = '0;
      job_pyramid_d      = '0;
      job_raw_done_d     = '0;
      job_pyramid_done_d = '0;
      job_head_d         = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q        <= '0;
      job_tag_q          <= '0;
      job_pyramid_q      <= '0;
      job_raw_done_q     <= '0;
      job_pyramid_done_q <= '0;
      job_head_q         <= 1'b0;
    end else begin
      job_valid_q        <= job_valid_d;
      job_tag_q          <= job_tag_d;
      job_pyramid_q      <= job_pyramid_d;
      job_raw_done_q     <= job_raw_done_d;
      job_pyramid_done_q <= job_pyramid_done_d;
      job_head_q         <= job_head_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pyramid_job_done_q <= 1'b0;
      pyramid_job_tag_q  <= '0;
      written_q          <= 1'b0;
      written_tag_q      <= '0;
    end else if (jc_all_flush_i) begin
      pyramid_job_done_q <= 1'b0;
      pyramid_job_tag_q  <= '0;
      written_q          <= 1'b0;
      written_tag_q      <= '0;
    end else begin
      pyramid_job_done_q <= py_frame_written && frame_list_valid && frame_list_head;
      if (py_frame_written) begin
        pyramid_job_tag_q <= py_frame_written_tag;
      end
      written_q <= job_complete;
      if (job_complete) begin
        written_tag_q <= job_tag_q[job_head_q];
      end
    end
  end

  assign in_jc_written_o = written_q;
  assign in_jc_written_tag_o = written_tag_q;

  assign datapath_idle = (beat_count == '0) && defect_idle && (fork_count == '0) && pack_idle &&
                         arb_idle && py_idle;
  assign datapath_enable = stream_active || jc_in_start_i || jc_all_flush_i || !datapath_idle;

  // Ready and idle are registered from next cycle's state. The unit idles read a cycle late can
  // only hold idle low for one cycle more, because no work enters the datapath without a job.
  // During a halt only an open burst counts, buffered data is dropped by the flush.
  assign job_tail_d = job_head_d ^ job_valid_d[job_head_d];
  assign ready_d = !stream_active_d && !job_valid_d[job_tail_d] && !jc_all_halt_i;
  assign idle_d = jc_all_halt_i ? !burst_open_d :
                  (!stream_active_d && (job_valid_d == '0) && datapath_idle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b1;
      idle_q  <= 1'b1;
    end else begin
      ready_q <= ready_d;
      idle_q  <= idle_d;
    end
  end

  assign in_jc_ready_o = ready_q;
  assign in_jc_idle_o  = idle_q;

endmodule
