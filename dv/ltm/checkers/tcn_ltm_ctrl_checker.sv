module tcn_ltm_ctrl_checker
  import tcn_pkg::APB_ADDR_W;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  s_apb_psel_i,
    input logic                  s_apb_penable_i,
    input logic                  s_apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input logic [           3:0] s_apb_pstrb_i,
    input logic                  s_apb_pready_o,
    input logic                  s_apb_pslverr_o,
    input logic                  irq_o,

    input tcn_ltm_job_t    job_o,
    input tcn_ltm_curves_t curves_o,
    input logic            pass_start_o,
    input tcn_ltm_pass_t   pass_o,
    input logic            halt_o,
    input logic            flush_o,

    input logic rd_done_i,
    input logic rd_idle_i,
    input logic luma_done_i,
    input logic pyramid_done_i,
    input logic recon_done_i,
    input logic apply_done_i,
    input logic wr_idle_i,
    input logic rd_err_valid_i,
    input logic wr_err_valid_i,

    input logic [2:0] queue_count,
    input logic [1:0] bank_busy,
    input logic       job_start,
    input logic       job_done,
    input logic       busy,
    input logic       halt_start,
    input logic       halted_q,
    input logic       curve_write,
    input logic       curve_bank,
    input logic       push_done,
    input logic [3:0] push_code,

    input tcn_ltm_desc_t   staging,
    input tcn_ltm_layout_t layout,
    input logic            refuse_halted,
    input logic            halt_cause_set
);

  localparam int unsigned MaxWaitStates = 16;
  localparam int unsigned HaltIdleBound = 5;
  localparam int unsigned CauseBound = 5;
  localparam int unsigned IndexW = $clog2(LTM_QUEUE_DEPTH);
  localparam logic [2:0] QueueFull = 3'(LTM_QUEUE_DEPTH);
  localparam int unsigned Units = 5;

  logic [      4:0] wait_states_q;
  logic [      2:0] halt_idle_cycles_q;
  logic [Units-1:0] done;
  logic [Units-1:0] participants;
  logic [Units-1:0] seen_q;
  logic             idle_after_done_q;
  logic             in_job_q;
  logic             fence_open;

  // reset values
  assert property (@(posedge clk_i) !rst_ni |-> !s_apb_pready_o && !irq_o && !pass_start_o
                                                && !halt_o && !flush_o)
  else $error("output active during reset");

  // apb
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_apb_pready_o |-> s_apb_psel_i && s_apb_penable_i)
  else $error("pready outside an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s_apb_pslverr_o |-> s_apb_pready_o)
  else $error("pslverr without pready");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_states_q <= '0;
    end else if (s_apb_psel_i && s_apb_penable_i && !s_apb_pready_o) begin
      wait_states_q <= wait_states_q + 5'(wait_states_q != '1);
    end else begin
      wait_states_q <= '0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_states_q <= 5'(MaxWaitStates))
  else $error("more than %0d wait states", MaxWaitStates);

  // queue
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= 3'(LTM_QUEUE_DEPTH))
  else $error("queue count %0d above depth", queue_count);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_done && (push_code == '0) |-> !halted_q && !halt_start
                                         && (queue_count < 3'(LTM_QUEUE_DEPTH)))
  else $error("push accepted while halted or full");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start |-> !busy && !halt_o && !halted_q)
  else $error("job started while another runs or during a halt");

  // queue model, one whole job per entry
  tcn_ltm_job_t [LTM_QUEUE_DEPTH-1:0] model_job_q;
  tcn_ltm_job_t                       model_started_q;
  logic         [         IndexW-1:0] model_head_q;
  logic         [         IndexW-1:0] model_tail_q;
  logic         [                2:0] model_count_q;
  logic         [                1:0] model_banks;
  logic                               push_accepted;

  assign push_accepted = push_done && (push_code == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_count_q <= '0;
    end else if (halt_start) begin
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + 3'(push_accepted) - 3'(job_done);
      if (push_accepted) begin
        model_tail_q <= model_tail_q + 1'b1;
      end
      if (job_done) begin
        model_head_q <= model_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_accepted) begin
      model_job_q[model_tail_q] <= '{desc: staging, layout: layout};
    end
    if (job_start) begin
      model_started_q <= model_job_q[model_head_q];
    end
  end

  always_comb begin
    model_banks = '0;
    for (int i = 0; i < LTM_QUEUE_DEPTH; i++) begin
      if (3'(IndexW'(i - 32'(model_head_q))) < model_count_q) begin
        model_banks[model_job_q[i].desc.ctrl.curve_bank] = 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count == model_count_q)
  else $error("queue count %0d differs from pushes minus completions", queue_count);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done |-> busy && (model_count_q != '0))
  else $error("job completed with an empty queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_done && (model_count_q == QueueFull) |-> push_code == (refuse_halted ? 4'd1 : 4'd2))
  else $error("push to a full queue answered with code %0d", push_code);

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start |=> job_o == model_started_q)
  else $error("job started out of push order or with another descriptor");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_busy == model_banks)
  else $error("curve bank lock %b differs from the queued jobs", bank_busy);

  // shadow set and curves
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(job_start) |-> $stable(job_o))
  else $error("shadow set changed outside a job start");

  assert property (@(posedge clk_i) disable iff (!rst_ni) busy && $past(busy) |-> $stable(curves_o))
  else $error("curves changed during a job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) curve_write |-> !bank_busy[curve_bank])
  else $error("curve bank %0d written while a job names it", curve_bank);

  // the lock is read in the setup cycle
  logic       curve_setup;
  logic [7:0] curve_word;
  logic       curve_word_valid;

  assign curve_setup = s_apb_psel_i && !s_apb_penable_i && s_apb_pwrite_i && s_apb_paddr_i[11];
  assign curve_word = s_apb_paddr_i[9:2];
  assign curve_word_valid = (curve_word <= 8'd32)
                            || ((curve_word >= 8'd64) && (curve_word < 8'd144));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      curve_setup && model_banks[s_apb_paddr_i[10]] |=> s_apb_pready_o && s_apb_pslverr_o)
  else $error("write to a locked curve bank not refused");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      curve_setup && !model_banks[s_apb_paddr_i[10]] && curve_word_valid && (s_apb_pstrb_i == 4'hF)
      |=> s_apb_pready_o && !s_apb_pslverr_o)
  else $error("write to a free curve bank refused");

  // passes
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_start_o |=> !pass_start_o)
  else $error("pass start longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_start_o |-> !halt_o)
  else $error("pass started during a halt");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !pass_start_o |-> $stable(pass_o))
  else $error("pass settings changed outside a pass start");

  assign done = {apply_done_i, recon_done_i, pyramid_done_i, luma_done_i, rd_done_i};

  always_comb begin
    participants = 5'b00001;
    case (pass_o.kind)
      PASS_PYRAMID: participants = 5'b00111;
      PASS_RECON:   participants = 5'b01001;
      PASS_APPLY:   participants = 5'b10011;
      default:      participants = 5'b10111;
    endcase
  end

  // fence model, every participant done and then the write master idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q            <= '0;
      idle_after_done_q <= 1'b0;
      in_job_q          <= 1'b0;
    end else if (halt_o || halt_start) begin
      seen_q            <= '0;
      idle_after_done_q <= 1'b0;
      in_job_q          <= 1'b0;
    end else if (pass_start_o) begin
      seen_q            <= '0;
      idle_after_done_q <= 1'b0;
      in_job_q          <= !pass_o.last;
    end else begin
      seen_q            <= seen_q | (done & participants);
      idle_after_done_q <= idle_after_done_q || (fence_open && wr_idle_i);
    end
  end

  assign fence_open = ((seen_q | ~participants) == '1);

  for (genvar u = 0; u < Units; u++) begin : g_unit
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy && !halt_o && !pass_start_o && participants[u] && done[u] |-> !seen_q[u])
    else $error("unit %0d pulsed done twice in one pass", u);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start_o && in_job_q |-> idle_after_done_q)
  else $error("pass started before its fence");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done |-> pass_o.last && fence_open && wr_idle_i)
  else $error("job completed before its fence");

  // halt and flush
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(halt_o) |-> flush_o)
  else $error("halt ended without a flush");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o |-> $past(
      halt_o
  ) && !halt_o && $past(
      rd_idle_i
  ) && $past(
      wr_idle_i
  ))
  else $error("flush outside the end of a halt or while a master was busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o |=> !flush_o)
  else $error("flush longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_o |-> !busy && (queue_count == '0))
  else $error("job or queue entry kept during a halt");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_idle_cycles_q <= '0;
    end else if (halt_o && rd_idle_i && wr_idle_i) begin
      halt_idle_cycles_q <= halt_idle_cycles_q + 3'(halt_idle_cycles_q != '1);
    end else begin
      halt_idle_cycles_q <= '0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_idle_cycles_q <= 3'(HaltIdleBound))
  else $error("halt still active %0d cycles after both masters went idle", halt_idle_cycles_q);

  // drain from the halt start to its cause in IRQ_STATUS
  logic       drain_q;
  logic       drain_error_q;
  logic [2:0] cause_idle_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q             <= 1'b0;
      drain_error_q       <= 1'b0;
      cause_idle_cycles_q <= '0;
    end else begin
      if (halt_start) begin
        drain_q       <= 1'b1;
        drain_error_q <= rd_err_valid_i || wr_err_valid_i;
      end else if (halt_cause_set) begin
        drain_q <= 1'b0;
      end
      if (drain_q && rd_idle_i && wr_idle_i && !halt_cause_set) begin
        cause_idle_cycles_q <= cause_idle_cycles_q + 3'(cause_idle_cycles_q != '1);
      end else begin
        cause_idle_cycles_q <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) cause_idle_cycles_q <= 3'(CauseBound))
  else $error("halt cause not raised %0d cycles after both masters went idle", cause_idle_cycles_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      halt_cause_set
  ) |-> drain_q && $past(
      rd_idle_i && wr_idle_i, 2
  ))
  else $error("halt cause raised outside a drain or while a master was busy");

  // the cause bits sit in the register block
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_q && halt_cause_set |-> u_regs.irq_status_q[2:1] == {!drain_error_q, drain_error_q})
  else $error("halt raised the wrong cause");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_regs.irq_status_q[2:1] & u_regs.irq_enable_q[2:1]) != '0 |=> irq_o)
  else $error("irq low after an enabled halt cause");

endmodule

bind tcn_ltm_ctrl tcn_ltm_ctrl_checker u_checker (.*);
