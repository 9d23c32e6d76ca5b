module tcn_job_queue
  import tcn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // push
    input logic              check_done_i,
    input logic        [3:0] check_code_i,
    input tcn_desc_t         staging_i,
    input tcn_layout_t       layout_i,

    // halt causes
    input logic abort_request_i,
    input logic read_error_valid_i,
    input logic write_error_valid_i,
    input logic axi_error_pending_i,
    input logic aborted_pending_i,

    // ingest stage
    output logic                 jc_in_start_o,
    output tcn_job_t             jc_in_job_o,
    input  logic                 in_jc_ready_i,
    input  logic                 in_jc_last_i,
    input  logic                 in_jc_written_i,
    input  logic     [TAG_W-1:0] in_jc_written_tag_i,
    input  logic                 frame_error_i,
    input  logic                 sequence_error_i,
    input  logic                 in_jc_idle_i,
    input  logic                 me_jc_idle_i,

    // merge stage
    output logic                       jc_mg_start_o,
    output tcn_job_t                   jc_mg_job_o,
    input  logic     [QUEUE_DEPTH-1:0] ow_jc_pending_i,
    input  logic                       ow_jc_done_i,
    input  logic                       ow_jc_idle_i,
    input  logic                       tf_jc_idle_i,

    output logic jc_all_halt_o,
    output logic jc_all_flush_o,

    // state and events toward the registers
    output logic [            2:0]               queue_count_o,
    output logic                                 ingest_busy_o,
    output logic                                 merge_busy_o,
    output logic                                 halted_o,
    output logic                                 draining_o,
    output logic [   JOB_ID_W-1:0]               job_done_id_o,
    output logic                                 job_done_frame_error_o,
    output logic                                 job_done_sequence_error_o,
    output logic                                 ingest_done_o,
    output logic [   JOB_ID_W-1:0]               ingest_done_id_o,
    output logic                                 halt_done_o,
    output logic                                 halt_error_o,
    output logic [QUEUE_DEPTH-1:0][JOB_ID_W-1:0] entry_job_id_o,
    output logic [            1:0]               curve_busy_o
);

  localparam logic [3:0] CodeOk = 4'd0;
  localparam logic [3:0] CodeQueueFull = 4'd1;
  localparam logic [3:0] CodeHalted = 4'd2;
  localparam logic [2:0] QueueFull = 3'(QUEUE_DEPTH);

  // the units see the halt for this many cycles before their idle flags are trusted
  localparam logic [1:0] HaltSettle = 2'd3;

  tcn_desc_t   [QUEUE_DEPTH-1:0] entry_desc;
  tcn_layout_t [QUEUE_DEPTH-1:0] entry_layout;
  logic        [QUEUE_DEPTH-1:0] entry_write;
  logic                          ingest_clk;
  logic                          merge_clk;
  logic        [QUEUE_DEPTH-1:0] valid_q;
  logic        [QUEUE_DEPTH-1:0] started_q;
  logic        [QUEUE_DEPTH-1:0] written_q;
  logic        [QUEUE_DEPTH-1:0] ingest_done_q;
  logic        [QUEUE_DEPTH-1:0] frame_error_q;
  logic        [QUEUE_DEPTH-1:0] sequence_error_q;
  logic        [            2:0] count_q;
  logic        [      TAG_W-1:0] head_q;
  logic        [      TAG_W-1:0] tail_q;
  logic        [      TAG_W-1:0] ingest_next_q;
  logic        [      TAG_W-1:0] ingest_settle_q;

  logic                          ingest_busy_q;
  logic        [      TAG_W-1:0] ingest_tag_q;
  logic                          merge_busy_q;
  logic                          in_start_q;
  logic                          mg_start_q;
  tcn_job_t                      ingest_job_q;
  tcn_job_t                      merge_job_q;

  logic                          halted_q;
  logic                          draining_q;
  logic                          halt_q;
  logic                          flush_q;
  logic                          halt_error_q;
  logic        [            1:0] halt_age_q;

  logic                          halt_start;
  logic        [            3:0] push_code;
  logic                          push_accept;
  logic                          ingest_start;
  logic                          ingest_complete;
  logic                          merge_start;
  logic                          job_complete;
  logic                          written_valid;
  logic                          units_idle;
  logic                          cause_pending;

  // push decision, which the registers repeat for the APB response
  always_comb begin
    push_code = check_code_i;
    if (count_q == QueueFull) begin
      push_code = CodeQueueFull;
    end else if (halted_q || halt_start) begin
      push_code = CodeHalted;
    end
  end

  assign push_accept = check_done_i && (push_code == CodeOk);

  // stage decisions
  assign halt_start = !halted_q && (read_error_valid_i || write_error_valid_i || abort_request_i);

  assign ingest_start = !halted_q && !halt_start && !ingest_busy_q && in_jc_ready_i
                        && valid_q[ingest_next_q]
                        && !started_q[ingest_next_q];

  assign written_valid = !halted_q && in_jc_written_i && started_q[in_jc_written_tag_i];

  assign ingest_complete = !halted_q
                           && valid_q[ingest_settle_q]
                           && written_q[ingest_settle_q]
                           && !ingest_done_q[ingest_settle_q]
                           && !(ingest_busy_q && (ingest_tag_q == ingest_settle_q))
                           && !ow_jc_pending_i[ingest_settle_q];

  assign merge_start = !halted_q && !halt_start && !merge_busy_q
                       && valid_q[head_q]
                       && ingest_done_q[head_q];

  assign job_complete = !halted_q && merge_busy_q && ow_jc_done_i;

  // entry flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q          <= '0;
      started_q        <= '0;
      written_q        <= '0;
      ingest_done_q    <= '0;
      frame_error_q    <= '0;
      sequence_error_q <= '0;
    end else if (halt_start) begin
      valid_q          <= '0;
      started_q        <= '0;
      written_q        <= '0;
      ingest_done_q    <= '0;
      frame_error_q    <= '0;
      sequence_error_q <= '0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if ((push_accept && (tail_q == TAG_W'(i))) || (job_complete && (head_q == TAG_W'(i)))) begin
          valid_q[i]          <= push_accept && (tail_q == TAG_W'(i));
          started_q[i]        <= 1'b0;
          written_q[i]        <= 1'b0;
          ingest_done_q[i]    <= 1'b0;
          frame_error_q[i]    <= 1'b0;
          sequence_error_q[i] <= 1'b0;
        end else begin
          if (ingest_start && (ingest_next_q == TAG_W'(i))) begin
            started_q[i] <= 1'b1;
          end
          if (written_valid && (in_jc_written_tag_i == TAG_W'(i))) begin
            written_q[i] <= 1'b1;
          end
          if (ingest_complete && (ingest_settle_q == TAG_W'(i))) begin
            ingest_done_q[i] <= 1'b1;
          end
          if (ingest_busy_q && (ingest_tag_q == TAG_W'(i))) begin
            frame_error_q[i]    <= frame_error_q[i] || frame_error_i;
            sequence_error_q[i] <= sequence_error_q[i] || sequence_error_i;
          end
        end
      end
    end
  end

  // entry contents, each entry clocked only for its own push
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    logic        entry_clk;
    tcn_desc_t   entry_desc_q;
    tcn_layout_t entry_layout_q;

    assign entry_write[i] = push_accept && (tail_q == TAG_W'(i));

    tcn_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (entry_write[i]),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    // the gate carries the write enable, so the flops need no hold path
    always_ff @(posedge entry_clk) begin
      entry_desc_q   <= staging_i;
      entry_layout_q <= layout_i;
    end

    assign entry_desc[i]     = entry_desc_q;
    assign entry_layout[i]   = entry_layout_q;
    assign entry_job_id_o[i] = entry_desc_q.job_id;
  end

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      ingest_next_q   <= '0;
      ingest_settle_q <= '0;
    end else if (halt_start) begin
      count_q         <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      ingest_next_q   <= '0;
      ingest_settle_q <= '0;
    end else begin
      if (push_accept != job_complete) begin
        count_q <= push_accept ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (push_accept) begin
        tail_q <= tail_q + 1'b1;
      end
      if (job_complete) begin
        head_q <= head_q + 1'b1;
      end
      if (ingest_start) begin
        ingest_next_q <= ingest_next_q + 1'b1;
      end
      if (ingest_complete) begin
        ingest_settle_q <= ingest_settle_q + 1'b1;
      end
    end
  end

  // stage occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingest_busy_q <= 1'b0;
      ingest_tag_q  <= '0;
      merge_busy_q  <= 1'b0;
      in_start_q    <= 1'b0;
      mg_start_q    <= 1'b0;
    end else begin
      in_start_q <= ingest_start;
      mg_start_q <= merge_start;
      if (halt_start) begin
        ingest_busy_q <= 1'b0;
        merge_busy_q  <= 1'b0;
      end else begin
        if (ingest_start) begin
          ingest_busy_q <= 1'b1;
          ingest_tag_q  <= ingest_next_q;
        end else if (in_jc_last_i && !halted_q) begin
          ingest_busy_q <= 1'b0;
        end
        if (merge_start) begin
          merge_busy_q <= 1'b1;
        end else if (job_complete) begin
          merge_busy_q <= 1'b0;
        end
      end
    end
  end

  // shadow sets, clocked only when their stage starts
  tcn_clock_gate u_ingest_gate (
      .clk_i    (clk_i),
      .en_i     (ingest_start),
      .test_en_i(1'b0),
      .clk_o    (ingest_clk)
  );

  always_ff @(posedge ingest_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ingest_job_q <= '0;
    end else begin
      ingest_job_q.tag    <= ingest_next_q;
      ingest_job_q.desc   <= entry_desc[ingest_next_q];
      ingest_job_q.layout <= entry_layout[ingest_next_q];
    end
  end

  tcn_clock_gate u_merge_gate (
      .clk_i    (clk_i),
      .en_i     (merge_start),
      .test_en_i(1'b0),
      .clk_o    (merge_clk)
  );

  always_ff @(posedge merge_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_job_q <= '0;
    end else begin
      merge_job_q.tag    <= head_q;
      merge_job_q.desc   <= entry_desc[head_q];
      merge_job_q.layout <= entry_layout[head_q];
    end
  end

  assign jc_in_start_o = in_start_q;
  assign jc_in_job_o = ingest_job_q;
  assign jc_mg_start_o = mg_start_q;
  assign jc_mg_job_o = merge_job_q;

  // halt and drain
  assign cause_pending = halt_error_q ? axi_error_pending_i : aborted_pending_i;

  // the merge is left out because it sees no halt and stalls mid-tile once the fetcher
  // drops its windows. it holds no bus transfer, and the flush resets it where it stopped.
  assign units_idle = tf_jc_idle_i && ow_jc_idle_i && in_jc_idle_i && me_jc_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q     <= 1'b0;
      draining_q   <= 1'b0;
      halt_q       <= 1'b0;
      flush_q      <= 1'b0;
      halt_error_q <= 1'b0;
      halt_age_q   <= '0;
    end else if (halt_start) begin
      halted_q     <= 1'b1;
      draining_q   <= 1'b1;
      halt_q       <= 1'b1;
      halt_error_q <= read_error_valid_i || write_error_valid_i;
      halt_age_q   <= '0;
    end else if (halt_q) begin
      if (halt_age_q != HaltSettle) begin
        halt_age_q <= halt_age_q + 1'b1;
      end else if (units_idle) begin
        halt_q  <= 1'b0;
        flush_q <= 1'b1;
      end
    end else if (flush_q) begin
      flush_q    <= 1'b0;
      draining_q <= 1'b0;
    end else if (halted_q && !draining_q && !cause_pending) begin
      halted_q <= 1'b0;
    end
  end

  assign jc_all_halt_o  = halt_q;
  assign jc_all_flush_o = flush_q;

  // outputs toward the registers
  assign queue_count_o  = count_q;
  assign ingest_busy_o  = ingest_busy_q;
  assign merge_busy_o   = merge_busy_q;
  assign halted_o       = halted_q;
  assign draining_o     = draining_q;

  assign halt_done_o    = flush_q;
  assign halt_error_o   = halt_error_q;

  // the registers form the completion from the writer's done and the busy and halted flops, so
  // that no input of the queue drives them. the ingest completion goes a cycle late.
  logic                ingest_done_event_q;
  logic [JOB_ID_W-1:0] ingest_done_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingest_done_event_q <= 1'b0;
    end else begin
      ingest_done_event_q <= ingest_complete;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingest_done_id_q <= '0;
    end else if (ingest_complete) begin
      ingest_done_id_q <= entry_desc[ingest_settle_q].job_id;
    end
  end

  assign job_done_id_o             = merge_job_q.desc.job_id;
  assign job_done_frame_error_o    = frame_error_q[head_q];
  assign job_done_sequence_error_o = sequence_error_q[head_q];
  assign ingest_done_o             = ingest_done_event_q;
  assign ingest_done_id_o          = ingest_done_id_q;

  // banks held by queued or running jobs
  always_comb begin
    curve_busy_o = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (valid_q[i] && entry_desc[i].en.curve) begin
        curve_busy_o[entry_desc[i].en.curve_bank] = 1'b1;
      end
    end
  end

endmodule
