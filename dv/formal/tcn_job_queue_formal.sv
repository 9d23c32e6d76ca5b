module tcn_job_queue_formal
  import tcn_pkg::*;
(
    input logic clk_i,

    // free inputs chosen by the solver
    input logic                   check_done_i,
    input logic [            3:0] check_code_i,
    input logic [            3:0] job_id_i,
    input logic                   abort_request_i,
    input logic                   read_error_valid_i,
    input logic                   write_error_valid_i,
    input logic                   cause_clear_i,
    input logic                   in_jc_ready_i,
    input logic                   in_jc_last_i,
    input logic                   in_jc_written_i,
    input logic [      TAG_W-1:0] in_jc_written_tag_i,
    input logic                   frame_error_i,
    input logic                   sequence_error_i,
    input logic                   in_jc_idle_i,
    input logic                   me_jc_idle_i,
    input logic [QUEUE_DEPTH-1:0] ow_jc_pending_i,
    input logic                   ow_jc_done_i,
    input logic                   ow_jc_idle_i,
    input logic                   tf_jc_idle_i
);

  // cycles from every unit idle during a halt to the flush that raises the cause
  localparam int unsigned AbortBound = 4;
  localparam logic [2:0] QueueFull = 3'(QUEUE_DEPTH);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // descriptor reduced to a short job id, every other field zero
  tcn_desc_t   staging;
  tcn_layout_t layout;

  always_comb begin
    staging        = '0;
    staging.job_id = JOB_ID_W'(job_id_i);
    layout         = '0;
  end

  // design under test
  logic                                     axi_error_pending;
  logic                                     aborted_pending;
  logic                                     jc_in_start;
  tcn_job_t                                 jc_in_job;
  logic                                     jc_mg_start;
  tcn_job_t                                 jc_mg_job;
  logic                                     jc_all_halt;
  logic                                     jc_all_flush;
  logic     [            2:0]               queue_count;
  logic                                     ingest_busy;
  logic                                     merge_busy;
  logic                                     halted;
  logic                                     draining;
  logic     [   JOB_ID_W-1:0]               job_done_id;
  logic                                     job_done_frame_error;
  logic                                     job_done_sequence_error;
  logic                                     ingest_done;
  logic     [   JOB_ID_W-1:0]               ingest_done_id;
  logic                                     halt_done;
  logic                                     halt_error;
  logic     [QUEUE_DEPTH-1:0][JOB_ID_W-1:0] entry_job_id;
  logic     [            1:0]               curve_busy;

  tcn_job_queue u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .check_done_i             (check_done_i),
      .check_code_i             (check_code_i),
      .staging_i                (staging),
      .layout_i                 (layout),
      .abort_request_i          (abort_request_i),
      .read_error_valid_i       (read_error_valid_i),
      .write_error_valid_i      (write_error_valid_i),
      .axi_error_pending_i      (axi_error_pending),
      .aborted_pending_i        (aborted_pending),
      .jc_in_start_o            (jc_in_start),
      .jc_in_job_o              (jc_in_job),
      .in_jc_ready_i            (in_jc_ready_i),
      .in_jc_last_i             (in_jc_last_i),
      .in_jc_written_i          (in_jc_written_i),
      .in_jc_written_tag_i      (in_jc_written_tag_i),
      .frame_error_i            (frame_error_i),
      .sequence_error_i         (sequence_error_i),
      .in_jc_idle_i             (in_jc_idle_i),
      .me_jc_idle_i             (me_jc_idle_i),
      .jc_mg_start_o            (jc_mg_start),
      .jc_mg_job_o              (jc_mg_job),
      .ow_jc_pending_i          (ow_jc_pending_i),
      .ow_jc_done_i             (ow_jc_done_i),
      .ow_jc_idle_i             (ow_jc_idle_i),
      .tf_jc_idle_i             (tf_jc_idle_i),
      .jc_all_halt_o            (jc_all_halt),
      .jc_all_flush_o           (jc_all_flush),
      .queue_count_o            (queue_count),
      .ingest_busy_o            (ingest_busy),
      .merge_busy_o             (merge_busy),
      .halted_o                 (halted),
      .draining_o               (draining),
      .job_done_id_o            (job_done_id),
      .job_done_frame_error_o   (job_done_frame_error),
      .job_done_sequence_error_o(job_done_sequence_error),
      .ingest_done_o            (ingest_done),
      .ingest_done_id_o         (ingest_done_id),
      .halt_done_o              (halt_done),
      .halt_error_o             (halt_error),
      .entry_job_id_o           (entry_job_id),
      .curve_busy_o             (curve_busy)
  );

  // interrupt causes as the register block keeps them, which reports a cause as pending from
  // its flop, after this cycle's clear and before this cycle's raise
  logic axi_error_cause_q;
  logic aborted_cause_q;

  assign axi_error_pending = axi_error_cause_q && !cause_clear_i;
  assign aborted_pending   = aborted_cause_q && !cause_clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_error_cause_q <= 1'b0;
      aborted_cause_q   <= 1'b0;
    end else begin
      axi_error_cause_q <= axi_error_pending || (halt_done && halt_error);
      aborted_cause_q   <= aborted_pending || (halt_done && !halt_error);
    end
  end

  // reference queue
  logic                   halt_begin;
  logic                   push_accepted;
  logic [            2:0] count_q;
  logic [      TAG_W-1:0] push_tag_q;
  logic [      TAG_W-1:0] ingest_tag_q;
  logic [      TAG_W-1:0] merge_tag_q;
  logic [            3:0] pushed_id_q        [QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] ingesting_q;
  logic [QUEUE_DEPTH-1:0] last_seen_q;
  logic [QUEUE_DEPTH-1:0] written_seen_q;
  logic [QUEUE_DEPTH-1:0] ingest_complete_q;
  logic [QUEUE_DEPTH-1:0] ingest_complete;
  logic                   stage_busy_q;
  logic [      TAG_W-1:0] stage_tag_q;
  logic                   merging_q;

  // the push decision, which the register block answers on the bus
  assign halt_begin = !halted && (abort_request_i || read_error_valid_i || write_error_valid_i);
  assign push_accepted = check_done_i && (check_code_i == 4'd0) && (count_q != QueueFull)
                         && !halted && !halt_begin;

  // an ingest is complete once its writes are handed over and none is pending
  always_comb begin
    for (int tag = 0; tag < QUEUE_DEPTH; tag++) begin
      ingest_complete[tag] = ingest_complete_q[tag] ||
                             (written_seen_q[tag] && !ow_jc_pending_i[tag]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q           <= '0;
      push_tag_q        <= '0;
      ingest_tag_q      <= '0;
      merge_tag_q       <= '0;
      ingesting_q       <= '0;
      last_seen_q       <= '0;
      written_seen_q    <= '0;
      ingest_complete_q <= '0;
      stage_busy_q      <= 1'b0;
      stage_tag_q       <= '0;
      merging_q         <= 1'b0;
    end else if (halt_begin) begin
      count_q           <= '0;
      push_tag_q        <= '0;
      ingest_tag_q      <= '0;
      merge_tag_q       <= '0;
      ingesting_q       <= '0;
      last_seen_q       <= '0;
      written_seen_q    <= '0;
      ingest_complete_q <= '0;
      stage_busy_q      <= 1'b0;
      merging_q         <= 1'b0;
    end else begin
      count_q <= count_q + 3'(push_accepted) - 3'(ow_jc_done_i);
      if (push_accepted) begin
        pushed_id_q[push_tag_q] <= job_id_i;
        push_tag_q              <= push_tag_q + 1'b1;
      end
      if (jc_in_start) begin
        ingest_tag_q               <= ingest_tag_q + 1'b1;
        ingesting_q[jc_in_job.tag] <= 1'b1;
        stage_busy_q               <= 1'b1;
        stage_tag_q                <= jc_in_job.tag;
      end else if (in_jc_last_i && stage_busy_q) begin
        stage_busy_q             <= 1'b0;
        last_seen_q[stage_tag_q] <= 1'b1;
      end
      if (in_jc_written_i) begin
        written_seen_q[in_jc_written_tag_i] <= 1'b1;
      end
      ingest_complete_q <= ingest_complete;
      if (jc_mg_start) begin
        merge_tag_q <= merge_tag_q + 1'b1;
        merging_q   <= 1'b1;
      end else if (ow_jc_done_i) begin
        merging_q <= 1'b0;
      end
      if (ow_jc_done_i) begin
        ingesting_q[jc_mg_job.tag]       <= 1'b0;
        last_seen_q[jc_mg_job.tag]       <= 1'b0;
        written_seen_q[jc_mg_job.tag]    <= 1'b0;
        ingest_complete_q[jc_mg_job.tag] <= 1'b0;
      end
    end
  end

  // environment
  logic halt_idle;
  logic halt_idle_q;
  logic [3:0] idle_cycles_q;

  assign halt_idle = jc_all_halt && in_jc_idle_i && ow_jc_idle_i && tf_jc_idle_i && me_jc_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_idle_q   <= 1'b0;
      idle_cycles_q <= '0;
    end else begin
      halt_idle_q   <= halt_idle;
      idle_cycles_q <= halt_idle ? idle_cycles_q + (idle_cycles_q != '1) : '0;
    end
  end

  always_comb begin
    // ingress events only for the job it is ingesting, outside a halt
    if (in_jc_last_i) begin
      assume (stage_busy_q && !jc_in_start && !halted);
    end
    if (in_jc_written_i) begin
      assume (last_seen_q[in_jc_written_tag_i] && !written_seen_q[in_jc_written_tag_i] && !halted);
    end
    for (int tag = 0; tag < QUEUE_DEPTH; tag++) begin
      if (ow_jc_pending_i[tag]) begin
        assume (ingesting_q[tag] && !ingest_complete_q[tag]);
      end
    end

    // the writer reports completion once for the merge it runs
    if (ow_jc_done_i) begin
      assume (merging_q && !jc_mg_start && !halted);
    end

    // a unit that has gone idle in a halt stays idle until the flush
    if (halt_idle_q && jc_all_halt) begin
      assume (in_jc_idle_i && ow_jc_idle_i && tf_jc_idle_i && me_jc_idle_i);
    end
  end

  // properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // occupancy matches the reference and stays within the depth
      assert (queue_count == count_q);
      assert (count_q <= QueueFull);
      if (ow_jc_done_i) begin
        assert (count_q != 3'd0);
      end

      // a completion finds its job merging, and the registers get that job's id
      if (ow_jc_done_i) begin
        assert (merge_busy && !halted && (job_done_id == jc_mg_job.desc.job_id));
      end

      // shadow sets move only with their start pulse
      if (!jc_in_start) begin
        assert (jc_in_job == $past(jc_in_job));
      end
      if (!jc_mg_start) begin
        assert (jc_mg_job == $past(jc_mg_job));
      end

      // stages take jobs in push order and carry the pushed descriptor
      if (jc_in_start) begin
        assert (!jc_all_halt && !halted);
        assert (jc_in_job.tag == ingest_tag_q);
        assert (jc_in_job.desc.job_id == JOB_ID_W'(pushed_id_q[ingest_tag_q]));
        assert (!stage_busy_q);
      end
      if (jc_mg_start) begin
        assert (!jc_all_halt && !halted);
        assert (jc_mg_job.tag == merge_tag_q);
        assert (jc_mg_job.desc.job_id == JOB_ID_W'(pushed_id_q[merge_tag_q]));
        assert (ingest_complete_q[jc_mg_job.tag]);
        assert (!merging_q);
      end

      // the cause follows the idle units within the bound
      assert (idle_cycles_q <= 4'(AbortBound));
      if (jc_all_flush) begin
        assert (halt_done && $past(halt_idle));
      end
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (queue_count == QueueFull);
      cover (jc_mg_start && jc_mg_job.tag == TAG_W'(1));
      cover (ow_jc_done_i && jc_in_start);
      cover (jc_all_flush && halt_error);
      cover (idle_cycles_q == 4'(AbortBound));
    end
  end

endmodule
