module tcn_ltm_ctrl_formal
  import tcn_pkg::APB_ADDR_W;
  import tcn_pkg::APB_DATA_W;
  import tcn_pkg::JOB_ID_W;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,

    // free inputs chosen by the solver
    input logic                  apb_start_i,
    input logic                  apb_write_i,
    input logic [APB_ADDR_W-1:0] apb_addr_i,
    input logic [APB_DATA_W-1:0] apb_wdata_i,
    input logic [           3:0] apb_strb_i,
    input logic                  rd_done_i,
    input logic                  rd_idle_i,
    input logic                  luma_done_i,
    input logic                  pyramid_done_i,
    input logic                  recon_done_i,
    input logic                  apply_done_i,
    input logic                  wr_idle_i,
    input logic                  rd_err_valid_i,
    input logic                  rd_proto_err_i,
    input logic                  wr_err_valid_i,
    input logic                  wr_proto_err_i
);

  localparam int unsigned Depth = LTM_QUEUE_DEPTH;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam logic [2:0] QueueFull = 3'(Depth);

  // cycles from both masters idle in a halt to its cause in IRQ_STATUS
  localparam int unsigned CauseBound = 5;

  localparam int unsigned WordW = APB_ADDR_W - 2;
  localparam logic [WordW-1:0] RegCtrl = WordW'(12'h008 >> 2);
  localparam logic [WordW-1:0] RegIrqEnable = WordW'(12'h014 >> 2);
  localparam logic [WordW-1:0] RegDescCtrl = WordW'(12'h100 >> 2);
  localparam logic [WordW-1:0] RegDescJobId = WordW'(12'h108 >> 2);

  localparam int unsigned IrqAxiError = 1;
  localparam int unsigned IrqAborted = 2;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // apb host: setup, then access until pready, with every signal held
  logic                  psel_q;
  logic                  penable_q;
  logic                  pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [           3:0] pstrb_q;
  logic                  apb_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
    end else if (!psel_q || apb_done) begin
      psel_q    <= apb_start_i;
      penable_q <= 1'b0;
    end else begin
      penable_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!psel_q || apb_done) begin
      pwrite_q <= apb_write_i;
      paddr_q  <= apb_addr_i;
      pwdata_q <= apb_wdata_i;
      pstrb_q  <= apb_strb_i;
    end
  end

  // design under test
  logic            [APB_DATA_W-1:0] prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;
  tcn_ltm_job_t                     job;
  tcn_ltm_curves_t                  curves;
  logic                             pass_start;
  tcn_ltm_pass_t                    pass;
  logic                             halt;
  logic                             flush;

  tcn_ltm_ctrl u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_apb_psel_i   (psel_q),
      .s_apb_penable_i(penable_q),
      .s_apb_pwrite_i (pwrite_q),
      .s_apb_paddr_i  (paddr_q),
      .s_apb_pwdata_i (pwdata_q),
      .s_apb_pstrb_i  (pstrb_q),
      .s_apb_pprot_i  (3'b000),
      .s_apb_prdata_o (prdata),
      .s_apb_pready_o (pready),
      .s_apb_pslverr_o(pslverr),
      .irq_o          (irq),
      .job_o          (job),
      .curves_o       (curves),
      .pass_start_o   (pass_start),
      .pass_o         (pass),
      .halt_o         (halt),
      .flush_o        (flush),
      .rd_done_i      (rd_done_i),
      .rd_idle_i      (rd_idle_i),
      .luma_done_i    (luma_done_i),
      .pyramid_done_i (pyramid_done_i),
      .recon_done_i   (recon_done_i),
      .apply_done_i   (apply_done_i),
      .wr_idle_i      (wr_idle_i),
      .rd_err_valid_i (rd_err_valid_i),
      .rd_err_i       ('0),
      .rd_proto_err_i (rd_proto_err_i),
      .wr_err_valid_i (wr_err_valid_i),
      .wr_err_i       ('0),
      .wr_proto_err_i (wr_proto_err_i)
  );

  // transfers as the register map defines them
  logic [WordW-1:0] word;
  logic             full_strobe;
  logic             write_taken;
  logic             push_write;
  logic             push_accepted;
  logic             abort_taken;
  logic             curve_write;
  logic             curve_bank;
  logic [      7:0] curve_word;
  logic             curve_word_valid;

  assign apb_done         = psel_q && penable_q && pready;
  assign word             = paddr_q[APB_ADDR_W-1:2];
  assign full_strobe      = pstrb_q == 4'hF;
  assign write_taken      = apb_done && pwrite_q && !pslverr;
  assign push_write       = pwrite_q && word == RegCtrl && pwdata_q[0] && full_strobe;
  assign push_accepted    = apb_done && push_write && !pslverr;
  assign abort_taken      = write_taken && word == RegCtrl && pwdata_q[1];
  assign curve_write      = pwrite_q && paddr_q[11];
  assign curve_bank       = paddr_q[10];
  assign curve_word       = paddr_q[9:2];
  assign curve_word_valid = curve_word <= 8'd32 || (curve_word >= 8'd64 && curve_word < 8'd144);

  // staged job id and bank, and the interrupt enables
  logic [JOB_ID_W-1:0] staged_id_q;
  logic                staged_bank_q;
  logic [         4:0] irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_id_q   <= '0;
      staged_bank_q <= 1'b0;
      irq_enable_q  <= '0;
    end else if (write_taken) begin
      if (word == RegDescJobId) begin
        staged_id_q <= pwdata_q[JOB_ID_W-1:0];
      end
      if (word == RegDescCtrl) begin
        staged_bank_q <= pwdata_q[10];
      end
      if (word == RegIrqEnable) begin
        irq_enable_q <= pwdata_q[4:0];
      end
    end
  end

  // halt as the inputs and STATUS.HALTED define it
  logic halt_begin;

  assign halt_begin = !u_dut.halted_q && (rd_err_valid_i || wr_err_valid_i || abort_taken);

  // reference queue, a push counted from its last wait state
  logic                            job_start;
  logic                            job_done;
  logic [       2:0]               count_q;
  logic [       2:0]               count;
  logic [IndexW-1:0]               tail_q;
  logic [IndexW-1:0]               head_q;
  logic [       2:0]               count_at_check_q;
  logic                            halted_at_check_q;
  logic                            running_q;
  logic [ Depth-1:0][JOB_ID_W-1:0] pushed_id_q;
  logic [ Depth-1:0]               pushed_bank_q;
  logic [ Depth-1:0]               queued;
  logic [       1:0]               banks_named;
  logic [       1:0]               banks_named_q;

  assign job_start = u_dut.job_start;
  assign job_done  = u_dut.job_done;
  assign count     = count_q + 3'(push_accepted);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      tail_q    <= '0;
      head_q    <= '0;
      running_q <= 1'b0;
    end else if (halt_begin) begin
      count_q   <= '0;
      tail_q    <= '0;
      head_q    <= '0;
      running_q <= 1'b0;
    end else begin
      count_q <= count - 3'(job_done);
      if (push_accepted) begin
        tail_q <= tail_q + 1'b1;
      end
      if (job_done) begin
        head_q <= head_q + 1'b1;
      end
      if (job_start) begin
        running_q <= 1'b1;
      end else if (job_done) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_accepted) begin
      pushed_id_q[tail_q]   <= staged_id_q;
      pushed_bank_q[tail_q] <= staged_bank_q;
    end
  end

  always_comb begin
    banks_named = '0;
    for (int i = 0; i < Depth; i++) begin
      queued[i] = 3'(IndexW'(i - 32'(head_q))) < count_q;
      if (queued[i]) begin
        banks_named[pushed_bank_q[i]] = 1'b1;
      end
    end
  end

  // state seen by the check of a push and by the setup of a transfer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_at_check_q  <= '0;
      halted_at_check_q <= 1'b0;
      banks_named_q     <= '0;
    end else begin
      count_at_check_q  <= count;
      halted_at_check_q <= u_dut.halted_q || halt_begin || u_dut.halt_cause_set;
      banks_named_q     <= banks_named;
    end
  end

  // curve banks and shadow set of the previous cycle
  logic                  job_start_q;
  tcn_ltm_job_t          job_q;
  logic                  curve_refused_q;
  logic                  curve_refused_bank_q;
  tcn_ltm_curves_t [1:0] bank_q;

  always_ff @(posedge clk_i) begin
    job_start_q          <= job_start;
    job_q                <= job;
    curve_refused_q      <= apb_done && curve_write && banks_named_q[curve_bank];
    curve_refused_bank_q <= curve_bank;
    bank_q               <= u_dut.u_curves.bank;
  end

  // halt drain, from the halt start to its cause in IRQ_STATUS
  logic       idle;
  logic       cause;
  logic       drain_q;
  logic       error_q;
  logic [3:0] idle_cycles_q;
  logic       idle_q;
  logic       idle_before_q;
  logic       halt_idle_q;
  logic       irq_due_q;
  logic       cause_q;

  assign idle  = rd_idle_i && wr_idle_i;
  assign cause = u_dut.u_regs.irq_status_q[IrqAxiError] || u_dut.u_regs.irq_status_q[IrqAborted];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q       <= 1'b0;
      error_q       <= 1'b0;
      idle_cycles_q <= '0;
      idle_q        <= 1'b0;
      idle_before_q <= 1'b0;
      halt_idle_q   <= 1'b0;
      irq_due_q     <= 1'b0;
      cause_q       <= 1'b0;
    end else begin
      cause_q <= cause;
      if (halt_begin) begin
        drain_q <= 1'b1;
        error_q <= rd_err_valid_i || wr_err_valid_i;
      end else if (cause) begin
        drain_q <= 1'b0;
      end
      if (drain_q && idle && !cause) begin
        idle_cycles_q <= idle_cycles_q + 4'(idle_cycles_q != '1);
      end else begin
        idle_cycles_q <= '0;
      end
      idle_q <= idle;
      idle_before_q <= idle_q;
      halt_idle_q <= halt && idle;
      irq_due_q     <= (u_dut.u_regs.irq_status_q[IrqAxiError] && irq_enable_q[IrqAxiError])
                       || (u_dut.u_regs.irq_status_q[IrqAborted] && irq_enable_q[IrqAborted]);
    end
  end

  // masters that went idle in a halt stay idle until the flush
  always_comb begin
    if (halt && halt_idle_q) begin
      assume (idle);
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      // occupancy matches the reference and stays within the depth
      assert (u_dut.queue_count == count);
      assert (count <= QueueFull);
      if (push_accepted) begin
        assert (count_at_check_q != QueueFull);
      end
      if (apb_done && push_write && count_at_check_q == QueueFull) begin
        assert (pslverr);
        assert (u_dut.u_regs.push_result_q == (halted_at_check_q ? 4'd1 : 4'd2));
      end
      if (job_done) begin
        assert (running_q && count_q != 3'd0);
      end

      // one job at a time, outside a halt, in push order with its own id and bank
      if (job_start) begin
        assert (!running_q && !u_dut.halted_q && !halt_begin);
      end
      if (running_q) begin
        assert (job.desc.job_id == pushed_id_q[head_q]);
        assert (job.desc.ctrl.curve_bank == pushed_bank_q[head_q]);
      end

      // the shadow set moves only in the cycle after a start
      if (!job_start_q) begin
        assert (job == job_q);
      end

      // a bank named by a queued or running job refuses writes and keeps its contents
      if (apb_done && curve_write && banks_named_q[curve_bank]) begin
        assert (pslverr);
      end
      if (apb_done && curve_write && full_strobe && curve_word_valid
          && !banks_named_q[curve_bank]) begin
        assert (!pslverr);
      end
      if (curve_refused_q) begin
        assert (u_dut.u_curves.bank[curve_refused_bank_q] == bank_q[curve_refused_bank_q]);
      end

      // the cause follows the idle masters within the bound, never while one is busy
      assert (idle_cycles_q <= 4'(CauseBound));
      if (cause && !cause_q) begin
        assert (drain_q);
      end
      if (drain_q && cause) begin
        assert (idle_before_q);
        assert (u_dut.u_regs.irq_status_q[IrqAxiError] == error_q);
        assert (u_dut.u_regs.irq_status_q[IrqAborted] == !error_q);
      end
      if (irq_due_q) begin
        assert (irq);
      end
    end
  end

  // lemmas
  logic [Depth-1:0] held;
  logic [      1:0] banks_held;

  always_comb begin
    banks_held = banks_named;
    for (int i = 0; i < Depth; i++) begin
      held[i] = 3'(IndexW'(i - 32'(head_q))) < count;
    end
    if (push_accepted) begin
      banks_held[staged_bank_q] = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // register port against the host
      assert (u_dut.u_regs.taken_q == (psel_q && penable_q));
      assert (u_dut.u_regs.pready_q == (psel_q && penable_q && !u_dut.u_regs.push_wait_q));
      if (u_dut.u_regs.push_wait_q) begin
        assert (psel_q && penable_q && push_write);
      end
      assert (u_dut.u_validate.active_q == u_dut.u_regs.push_wait_q);
      if (u_dut.u_validate.active_q) begin
        assert (u_dut.u_validate.step_q <= 4'd10);
      end
      assert (u_dut.u_regs.irq_enable_q == irq_enable_q);
      assert (u_dut.staging.job_id == staged_id_q);
      assert (u_dut.staging.ctrl.curve_bank == staged_bank_q);

      // queue against the reference
      assert (tail_q == IndexW'(head_q + IndexW'(count_q)));
      assert (u_dut.u_queue.tail_q == IndexW'(tail_q + IndexW'(push_accepted)));
      assert (u_dut.u_queue.head_q == head_q);
      assert (u_dut.u_queue.valid_q == held);
      assert (u_dut.bank_busy == banks_held);
      for (int i = 0; i < Depth; i++) begin
        if (queued[i]) begin
          assert (u_dut.u_queue.entry_desc[i].job_id == pushed_id_q[i]);
          assert (u_dut.u_queue.entry_desc[i].ctrl.curve_bank == pushed_bank_q[i]);
        end
      end
      if (push_accepted) begin
        assert (u_dut.u_queue.entry_desc[tail_q].job_id == staged_id_q);
        assert (u_dut.u_queue.entry_desc[tail_q].ctrl.curve_bank == staged_bank_q);
      end

      // sequencer idle between jobs
      assert (u_dut.busy == running_q);
      if (running_q) begin
        assert (count_q != 3'd0);
      end
      if (!running_q) begin
        assert (!u_dut.u_seq.first_q && !u_dut.u_seq.load_q && !u_dut.u_seq.active_q);
        assert (!u_dut.u_seq.pass_start_q);
      end
      if (u_dut.u_seq.first_q) begin
        assert (u_dut.u_seq.load_q);
      end
      if (u_dut.u_seq.pass_start_q) begin
        assert (u_dut.u_seq.active_q);
      end
      assert (!(u_dut.u_seq.load_q && u_dut.u_seq.active_q));
      if (u_dut.halted_q) begin
        assert (count_q == 3'd0 && !running_q && !push_accepted);
      end

      // halt against the drain
      assert (u_dut.draining_q == (u_dut.halt_q || u_dut.flush_q));
      assert (!(u_dut.halt_q && u_dut.flush_q));
      if (u_dut.draining_q) begin
        assert (u_dut.halted_q && drain_q && !cause);
        assert (u_dut.halt_error_q == error_q);
      end
      if (drain_q) begin
        assert (u_dut.draining_q || cause);
      end
      if (cause) begin
        assert (u_dut.halted_q);
      end
      if (u_dut.halt_q) begin
        assert (idle_cycles_q <= 4'(u_dut.halt_age_q));
        if (idle_cycles_q != '0) begin
          assert (halt_idle_q);
        end
      end
      if (u_dut.flush_q) begin
        assert (idle_q && idle_cycles_q <= 4'(CauseBound - 1));
      end
      if (!drain_q) begin
        assert (idle_cycles_q == '0);
      end
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (count == 3'd2 && running_q);
      cover (job_done && count_q == 3'd2);
      cover (job_start && head_q == 2'd1);
      cover (apb_done && curve_write && banks_named_q[curve_bank]);
      cover (apb_done && curve_write && !pslverr && running_q);
      cover (apb_done && push_write && count_at_check_q == QueueFull);
      cover (drain_q && cause && !error_q && irq);
      cover (drain_q && cause && error_q);
      cover (idle_cycles_q == 4'(CauseBound));
    end
  end

endmodule
