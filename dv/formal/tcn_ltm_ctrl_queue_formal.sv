module tcn_ltm_ctrl_queue_formal
  import tcn_ltm_pkg::*;
(
    input logic clk_i,

    // free inputs chosen by the solver
    input logic                  check_done_i,
    input logic            [3:0] check_code_i,
    input tcn_ltm_desc_t         staging_i,
    input tcn_ltm_layout_t       layout_i,
    input logic                  cause_set_i,
    input logic                  halt_start_i,
    input logic                  halt_release_i,
    input logic                  job_done_i
);

  localparam int unsigned Depth = LTM_QUEUE_DEPTH;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam logic [2:0] QueueFull = 3'(Depth);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // halt and sequencer as the controller drives them
  logic halted_q;
  logic running_q;
  logic refuse_halted;

  assign refuse_halted = halted_q || halt_start_i || cause_set_i;

  // design under test
  logic               push_done;
  logic         [3:0] push_code;
  logic               job_start;
  tcn_ltm_job_t       job;
  logic         [2:0] queue_count;
  logic         [1:0] bank_busy;

  tcn_ltm_ctrl_queue u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_done_i   (check_done_i),
      .check_code_i   (check_code_i),
      .staging_i      (staging_i),
      .layout_i       (layout_i),
      .refuse_halted_i(refuse_halted),
      .push_done_o    (push_done),
      .push_code_o    (push_code),
      .halt_start_i   (halt_start_i),
      .halted_i       (halted_q),
      .busy_i         (running_q),
      .job_done_i     (job_done_i),
      .job_start_o    (job_start),
      .job_o          (job),
      .count_o        (queue_count),
      .bank_busy_o    (bank_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q  <= 1'b0;
      running_q <= 1'b0;
    end else if (halt_start_i) begin
      halted_q  <= 1'b1;
      running_q <= 1'b0;
    end else begin
      if (halt_release_i) begin
        halted_q <= 1'b0;
      end
      if (job_start) begin
        running_q <= 1'b1;
      end else if (job_done_i) begin
        running_q <= 1'b0;
      end
    end
  end

  always_comb begin
    // a halt starts only outside a halt, and a job completes only while it runs
    if (halt_start_i) begin
      assume (!halted_q);
    end
    if (job_done_i) begin
      assume (running_q && !halt_start_i);
    end
  end

  // reference queue of whole jobs
  logic                      push_accepted;
  logic         [       2:0] count_q;
  logic         [IndexW-1:0] tail_q;
  logic         [IndexW-1:0] head_q;
  tcn_ltm_job_t [ Depth-1:0] pushed_q;
  logic         [ Depth-1:0] queued;
  logic         [       1:0] banks_named;
  logic         [       2:0] pushes_q;

  assign push_accepted = push_done && (push_code == 4'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tail_q  <= '0;
      head_q  <= '0;
    end else if (halt_start_i) begin
      count_q <= '0;
      tail_q  <= '0;
      head_q  <= '0;
    end else begin
      count_q <= count_q + 3'(push_accepted) - 3'(job_done_i);
      if (push_accepted) begin
        tail_q <= tail_q + 1'b1;
      end
      if (job_done_i) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // pushes since reset, held at seven
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushes_q <= '0;
    end else if (push_accepted && pushes_q != '1) begin
      pushes_q <= pushes_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_accepted) begin
      pushed_q[tail_q] <= '{desc: staging_i, layout: layout_i};
    end
  end

  always_comb begin
    banks_named = '0;
    for (int i = 0; i < Depth; i++) begin
      queued[i] = 3'(IndexW'(i - 32'(head_q))) < count_q;
      if (queued[i]) begin
        banks_named[pushed_q[i].desc.ctrl.curve_bank] = 1'b1;
      end
    end
  end

  // shadow set of the previous cycle
  logic         job_start_q;
  tcn_ltm_job_t job_q;

  always_ff @(posedge clk_i) begin
    job_start_q <= job_start;
    job_q       <= job;
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      // occupancy matches the reference and stays within the depth
      assert (queue_count == count_q);
      assert (count_q <= QueueFull);
      if (push_accepted) begin
        assert (count_q != QueueFull);
      end
      if (job_done_i) begin
        assert (count_q != 3'd0);
      end

      // refusal codes, the halt before a full queue
      if (push_done) begin
        assert (push_code == (refuse_halted ? 4'd1 : (count_q == QueueFull) ? 4'd2 : check_code_i));
      end

      // the shadow set moves only in the cycle after a start
      if (!job_start_q) begin
        assert (job == job_q);
      end

      // a job starts outside a halt and carries the oldest pushed job
      if (job_start) begin
        assert (!halted_q && !halt_start_i && !running_q);
      end
      if (running_q) begin
        assert (count_q != 3'd0);
        assert (job == pushed_q[head_q]);
      end

      // the lock covers exactly the banks of the queued jobs
      assert (bank_busy == banks_named);
    end
  end

  // lemmas
  always_comb begin
    if (rst_ni) begin
      assert (tail_q == IndexW'(head_q + IndexW'(count_q)));
      assert (u_dut.tail_q == tail_q);
      assert (u_dut.head_q == head_q);
      assert (u_dut.valid_q == queued);
      for (int i = 0; i < Depth; i++) begin
        if (queued[i]) begin
          assert (u_dut.entry_desc[i] == pushed_q[i].desc);
          assert (u_dut.entry_layout[i] == pushed_q[i].layout);
        end
      end
      if (halted_q) begin
        assert (count_q == 3'd0 && !running_q);
      end
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (queue_count == QueueFull);
      cover (push_done && push_code == 4'd2);
      cover (job_start && head_q == IndexW'(Depth - 1));
      cover (job_start && head_q == '0 && pushes_q > 3'(Depth));
      cover (bank_busy == 2'b11);
      cover (halt_start_i && count_q == QueueFull && running_q);
    end
  end

endmodule
