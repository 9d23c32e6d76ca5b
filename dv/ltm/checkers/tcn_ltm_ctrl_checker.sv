module tcn_ltm_ctrl_checker
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic s_apb_psel_i,
    input logic s_apb_penable_i,
    input logic s_apb_pready_o,
    input logic s_apb_pslverr_o,
    input logic irq_o,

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
    input logic [3:0] push_code
);

  localparam int unsigned MaxWaitStates = 16;
  localparam int unsigned HaltIdleBound = 5;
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

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start |-> !busy && !halt_o)
  else $error("job started while another runs or during a halt");

  // shadow set and curves
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(job_start) |-> $stable(job_o))
  else $error("shadow set changed outside a job start");

  assert property (@(posedge clk_i) disable iff (!rst_ni) busy && $past(busy) |-> $stable(curves_o))
  else $error("curves changed during a job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) curve_write |-> !bank_busy[curve_bank])
  else $error("curve bank %0d written while a job names it", curve_bank);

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

endmodule

bind tcn_ltm_ctrl tcn_ltm_ctrl_checker u_checker (.*);
