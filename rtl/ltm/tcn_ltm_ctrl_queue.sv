module tcn_ltm_ctrl_queue
  import tcn_ltm_pkg::*;
#(
    localparam int unsigned CountW = 3,
    localparam int unsigned IndexW = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // push
    input  logic                  check_done_i,
    input  logic            [3:0] check_code_i,
    input  tcn_ltm_desc_t         staging_i,
    input  tcn_ltm_layout_t       layout_i,
    input  logic                  refuse_halted_i,
    output logic                  push_done_o,
    output logic            [3:0] push_code_o,

    // jobs
    input  logic                      halt_start_i,
    input  logic                      halted_i,
    input  logic                      busy_i,
    input  logic                      job_done_i,
    output logic                      job_start_o,
    output tcn_ltm_job_t              job_o,
    output logic         [CountW-1:0] count_o,
    output logic         [       1:0] bank_busy_o
);

  localparam logic [3:0] CodeOk = 4'd0;
  localparam logic [3:0] CodeHalted = 4'd1;
  localparam logic [3:0] CodeQueueFull = 4'd2;
  localparam logic [CountW-1:0] QueueFull = CountW'(LTM_QUEUE_DEPTH);

  tcn_ltm_desc_t   [LTM_QUEUE_DEPTH-1:0] entry_desc;
  tcn_ltm_layout_t [LTM_QUEUE_DEPTH-1:0] entry_layout;
  logic            [LTM_QUEUE_DEPTH-1:0] valid_q;
  logic            [         CountW-1:0] count_q;
  logic            [         IndexW-1:0] head_q;
  logic            [         IndexW-1:0] tail_q;
  logic                                  push_accept;
  logic                                  job_start;
  logic                                  shadow_clk;
  tcn_ltm_job_t                          job_q;

  // push decision, the freed entry of a job completing now is not yet counted
  always_comb begin
    push_code_o = check_code_i;
    if (refuse_halted_i) begin
      push_code_o = CodeHalted;
    end else if (count_q == QueueFull) begin
      push_code_o = CodeQueueFull;
    end
  end

  assign push_done_o = check_done_i;
  assign push_accept = check_done_i && (push_code_o == CodeOk);

  // entry contents, each entry clocked only for its own push
  for (genvar i = 0; i < LTM_QUEUE_DEPTH; i++) begin : g_entry
    logic            entry_write;
    logic            entry_clk;
    tcn_ltm_desc_t   entry_desc_q;
    tcn_ltm_layout_t entry_layout_q;

    assign entry_write = push_accept && (tail_q == IndexW'(i));

    tcn_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (entry_write),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    // the gate carries the write enable, so the flops need no hold path
    always_ff @(posedge entry_clk) begin
      entry_desc_q   <= staging_i;
      entry_layout_q <= layout_i;
    end

    assign entry_desc[i]   = entry_desc_q;
    assign entry_layout[i] = entry_layout_q;
  end

  // occupancy
  assign job_start = !busy_i && (count_q != '0) && !halted_i && !halt_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else if (halt_start_i) begin
      valid_q <= '0;
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      for (int i = 0; i < LTM_QUEUE_DEPTH; i++) begin
        if (push_accept && (tail_q == IndexW'(i))) begin
          valid_q[i] <= 1'b1;
        end else if (job_done_i && (head_q == IndexW'(i))) begin
          valid_q[i] <= 1'b0;
        end
      end
      if (push_accept != job_done_i) begin
        count_q <= push_accept ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (push_accept) begin
        tail_q <= tail_q + 1'b1;
      end
      if (job_done_i) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // shadow set, loaded at job start only
  tcn_clock_gate u_shadow_gate (
      .clk_i    (clk_i),
      .en_i     (job_start),
      .test_en_i(1'b0),
      .clk_o    (shadow_clk)
  );

  always_ff @(posedge shadow_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else begin
      job_q.desc   <= entry_desc[head_q];
      job_q.layout <= entry_layout[head_q];
    end
  end

  assign job_start_o = job_start;
  assign job_o       = job_q;
  assign count_o     = count_q;

  // banks named by queued or running jobs
  always_comb begin
    bank_busy_o = '0;
    for (int i = 0; i < LTM_QUEUE_DEPTH; i++) begin
      if (valid_q[i]) begin
        bank_busy_o[entry_desc[i].ctrl.curve_bank] = 1'b1;
      end
    end
  end

endmodule
