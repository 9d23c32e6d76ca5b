module tcn_job_ctrl_checker
  import tcn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic s_apb_psel_i,
    input logic s_apb_penable_i,
    input logic s_apb_pready_o,
    input logic s_apb_pslverr_o,
    input logic irq_o,

    input logic     jc_in_start_o,
    input tcn_job_t jc_in_job_o,
    input logic     in_jc_ready_i,
    input logic     jc_mg_start_o,
    input tcn_job_t jc_mg_job_o,
    input logic     ow_jc_done_i,
    input logic     jc_all_halt_o,
    input logic     jc_all_flush_o,
    input logic     in_jc_idle_i,
    input logic     ow_jc_idle_i,
    input logic     tf_jc_idle_i,
    input logic     me_jc_idle_i,

    input logic [            2:0] queue_count,
    input logic [QUEUE_DEPTH-1:0] entry_ingest_done,
    input logic [            8:0] irq_status,
    input logic [            8:0] irq_enable,
    input logic                   push_result_valid,
    input logic [            3:0] push_result_code,
    input logic                   push_accept,

    input logic                        curve_write,
    input logic                        curve_bank,
    input logic      [QUEUE_DEPTH-1:0] entry_valid,
    input tcn_desc_t [QUEUE_DEPTH-1:0] entry_desc
);

  localparam int unsigned MaxWaitStates = 16;
  localparam int unsigned IrqAxiError = 4;
  localparam int unsigned IrqAborted = 5;

  logic       merge_running_q;
  logic [4:0] wait_states_q;

  // reset values
  assert property (@(posedge clk_i)
      !rst_ni |-> !s_apb_pready_o && !irq_o && !jc_in_start_o && !jc_mg_start_o
                  && !jc_all_halt_o && !jc_all_flush_o)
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
      wait_states_q <= wait_states_q + 1'b1;
    end else begin
      wait_states_q <= '0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_states_q <= 5'(MaxWaitStates))
  else $error("more than %0d wait states", MaxWaitStates);

  // queue occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= 3'(QUEUE_DEPTH))
  else $error("queue count %0d above depth", queue_count);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (queue_count == $past(
      queue_count
  )) || (queue_count == $past(
      queue_count
  ) + 3'd1) || (queue_count == $past(
      queue_count
  ) - 3'd1) || (queue_count == 3'd0))
  else $error("queue count jumped from %0d to %0d", $past(queue_count), queue_count);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ($past(
      queue_count
  ) == 3'd0) |-> (queue_count != 3'd7))
  else $error("queue count underflow");

  // the registers answer a push as the queue decides it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_accept == (push_result_valid && (push_result_code == '0)))
  else $error("push answered with code %0d against the queue's decision", push_result_code);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_result_valid && (queue_count == 3'(QUEUE_DEPTH)) |-> push_result_code == 4'd1)
  else $error("push into a full queue answered with code %0d", push_result_code);

  // shadow sets
  assert property (@(posedge clk_i) disable iff (!rst_ni) !jc_in_start_o |-> $stable(jc_in_job_o))
  else $error("ingest shadow changed outside a start");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !jc_mg_start_o |-> $stable(jc_mg_job_o))
  else $error("merge shadow changed outside a start");

  // stage starts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jc_in_start_o |-> in_jc_ready_i && !jc_all_halt_o)
  else $error("ingest start while ingress not ready or halted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jc_mg_start_o |-> entry_ingest_done[jc_mg_job_o.tag] && !jc_all_halt_o)
  else $error("merge start before its ingest completed");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_running_q <= 1'b0;
    end else if (jc_mg_start_o) begin
      merge_running_q <= 1'b1;
    end else if (ow_jc_done_i || jc_all_halt_o) begin
      merge_running_q <= 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) jc_mg_start_o |-> !merge_running_q)
  else $error("second merge started while one runs");

  // halt
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(jc_all_halt_o) |-> jc_all_flush_o)
  else $error("halt ended without a flush");

  assert property (@(posedge clk_i) disable iff (!rst_ni) jc_all_flush_o |-> $past(
      jc_all_halt_o
  ) && !jc_all_halt_o)
  else $error("flush outside the end of a halt");

  assert property (@(posedge clk_i) disable iff (!rst_ni) jc_all_flush_o |-> $past(
      in_jc_idle_i && ow_jc_idle_i && tf_jc_idle_i && me_jc_idle_i
  ))
  else $error("flush while a unit was busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) jc_all_flush_o |=> !jc_all_flush_o)
  else $error("flush longer than one cycle");

  // the halt ends at most this many cycles after every unit went idle
  localparam int unsigned AbortBound = 4;

  logic [2:0] halt_idle_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_idle_cycles_q <= '0;
    end else if (jc_all_halt_o && in_jc_idle_i && ow_jc_idle_i && tf_jc_idle_i && me_jc_idle_i) begin
      halt_idle_cycles_q <= halt_idle_cycles_q + 3'(halt_idle_cycles_q != '1);
    end else begin
      halt_idle_cycles_q <= '0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_idle_cycles_q <= 3'(AbortBound))
  else $error("halt still active %0d cycles after every unit went idle", halt_idle_cycles_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jc_all_flush_o |=> irq_status[IrqAxiError] || irq_status[IrqAborted])
  else $error("halt finished without raising its cause");

  // interrupt
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_o == $past(
      |(irq_status & irq_enable)
  ))
  else $error("irq_o differs from the registered cause function");

  // curve banks
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_curve_entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        curve_write && entry_valid[i] && entry_desc[i].en.curve
        |-> curve_bank != entry_desc[i].en.curve_bank)
    else $error("curve bank %0d written while queue entry %0d uses it", curve_bank, i);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      curve_write && merge_running_q && jc_mg_job_o.desc.en.curve
      |-> curve_bank != jc_mg_job_o.desc.en.curve_bank)
  else $error("curve bank %0d written during the merge that reads it", curve_bank);

endmodule

// bound in the block top, which decodes the curve bank writes
bind tcn_hdr_top tcn_job_ctrl_checker u_job_ctrl_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_apb_psel_i     (s_apb_psel_i),
    .s_apb_penable_i  (s_apb_penable_i),
    .s_apb_pready_o   (s_apb_pready_o),
    .s_apb_pslverr_o  (s_apb_pslverr_o),
    .irq_o            (irq_o),
    .jc_in_start_o    (jc_in_start),
    .jc_in_job_o      (jc_in_job),
    .in_jc_ready_i    (in_jc_ready),
    .jc_mg_start_o    (jc_mg_start),
    .jc_mg_job_o      (jc_mg_job),
    .ow_jc_done_i     (ow_jc_done),
    .jc_all_halt_o    (jc_all_halt),
    .jc_all_flush_o   (jc_all_flush),
    .in_jc_idle_i     (in_jc_idle),
    .ow_jc_idle_i     (ow_jc_idle),
    .tf_jc_idle_i     (tf_jc_idle),
    .me_jc_idle_i     (me_jc_idle),
    .queue_count      (u_job_ctrl.queue_count),
    .entry_ingest_done(u_job_ctrl.u_queue.ingest_done_q),
    .irq_status       (u_job_ctrl.u_regs.irq_status_q),
    .irq_enable       (u_job_ctrl.u_regs.irq_enable_q),
    .push_result_valid(u_job_ctrl.u_regs.push_result_valid),
    .push_result_code (u_job_ctrl.u_regs.push_result_code),
    .push_accept      (u_job_ctrl.u_queue.push_accept),
    .curve_write      (jc_ow_curve_write && jc_ow_curve_accept),
    .curve_bank       (jc_ow_curve_bank),
    .entry_valid      (u_job_ctrl.u_queue.valid_q),
    .entry_desc       (u_job_ctrl.u_queue.entry_desc)
);
