module tcn_motion_est
  import tcn_pkg::*;
  import tcn_me_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       jc_mg_start_i,
    input  tcn_job_t                   jc_mg_job_i,
    input  logic                       jc_all_halt_i,
    input  logic                       jc_all_flush_i,
    output logic                       me_jc_idle_o,
    output logic                       me_tf_vec_valid_o,
    input  logic                       tf_me_vec_ready_i,
    output tcn_vec_t  [MAX_FRAMES-1:0] me_tf_vec_o,
    output logic                       me_tf_rd_req_valid_o,
    input  logic                       tf_me_rd_req_ready_i,
    output tcn_rreq_t                  me_tf_rd_req_o,
    input  logic                       tf_me_rd_dat_valid_i,
    output logic                       me_tf_rd_dat_ready_o,
    input  tcn_rdat_t                  tf_me_rd_dat_i
);

  localparam int unsigned VecDepth = 2;

  // clock gate
  localparam int unsigned HoldCycles = 16;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  logic             unit_busy;
  logic             gate_enable;
  logic             clk_gated;
  logic [HoldW-1:0] hold_count_q;

  assign gate_enable = unit_busy || (hold_count_q != '0);

  // keep the clock running for a few cycles after the last activity, so that registered pulses
  // and short pipelines settle before it stops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q <= '0;
    end else if (unit_busy) begin
      hold_count_q <= HoldW'(HoldCycles);
    end else if (hold_count_q != '0) begin
      hold_count_q <= hold_count_q - 1'b1;
    end
  end

  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  logic start_q;
  logic idle_q;
  logic sched_busy;
  logic search_ready;
  logic reader_idle;

  logic load_valid;
  logic load_ready;
  tcn_me_load_t load;
  logic load_done;
  logic write;
  logic write_ref;
  logic write_wide;
  logic write_bank;
  logic [ROW_W-1:0] write_row;
  tcn_me_row_t write_data;

  logic search_valid;
  tcn_me_search_t search;
  logic result_valid;
  tcn_me_result_t result;

  logic vec_valid;
  logic vec_ready;
  tcn_vec_t [MAX_FRAMES-1:0] vec;
  logic [$clog2(VecDepth+1)-1:0] vec_count;

  // a job without ALIGN leaves the estimator untouched. the job stays on jc_mg_job_i until
  // the next start, so the registered start still finds it there.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= jc_mg_start_i && jc_mg_job_i.desc.en.align && !sched_busy && !jc_all_flush_i;
    end
  end

  tcn_me_sched u_sched (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (jc_all_flush_i),
      .start_i       (start_q),
      .jc_mg_job_i   (jc_mg_job_i),
      .load_valid_o  (load_valid),
      .load_ready_i  (load_ready),
      .load_o        (load),
      .load_done_i   (load_done),
      .search_valid_o(search_valid),
      .search_ready_i(search_ready),
      .search_o      (search),
      .result_valid_i(result_valid),
      .result_i      (result),
      .vec_valid_o   (vec_valid),
      .vec_ready_i   (vec_ready),
      .vec_o         (vec),
      .busy_o        (sched_busy)
  );

  tcn_me_reader u_reader (
      .clk_i               (clk_gated),
      .rst_ni              (rst_ni),
      .flush_i             (jc_all_flush_i),
      .halt_i              (jc_all_halt_i),
      .start_i             (start_q),
      .load_valid_i        (load_valid),
      .load_ready_o        (load_ready),
      .load_i              (load),
      .me_tf_rd_req_valid_o(me_tf_rd_req_valid_o),
      .tf_me_rd_req_ready_i(tf_me_rd_req_ready_i),
      .me_tf_rd_req_o      (me_tf_rd_req_o),
      .tf_me_rd_dat_valid_i(tf_me_rd_dat_valid_i),
      .me_tf_rd_dat_ready_o(me_tf_rd_dat_ready_o),
      .tf_me_rd_dat_i      (tf_me_rd_dat_i),
      .write_o             (write),
      .write_ref_o         (write_ref),
      .write_wide_o        (write_wide),
      .write_bank_o        (write_bank),
      .write_row_o         (write_row),
      .write_data_o        (write_data),
      .done_o              (load_done),
      .idle_o              (reader_idle)
  );

  tcn_me_search u_search (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .flush_i       (jc_all_flush_i),
      .write_i       (write),
      .write_ref_i   (write_ref),
      .write_wide_i  (write_wide),
      .write_bank_i  (write_bank),
      .write_row_i   (write_row),
      .write_data_i  (write_data),
      .search_valid_i(search_valid),
      .search_ready_o(search_ready),
      .search_i      (search),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  tcn_fifo #(
      .T    (tcn_vec_t[MAX_FRAMES-1:0]),
      .DEPTH(VecDepth)
  ) u_vec_fifo (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .flush_i    (jc_all_flush_i),
      .in_valid_i (vec_valid),
      .in_ready_o (vec_ready),
      .in_data_i  (vec),
      .out_valid_o(me_tf_vec_valid_o),
      .out_ready_i(tf_me_vec_ready_i),
      .out_data_o (me_tf_vec_o),
      .count_o    (vec_count)
  );

  // during a halt the job is abandoned, so only the bus counts. the flag is registered, and
  // the unit is idle after a flush.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= jc_all_flush_i
                || (reader_idle
                    && (jc_all_halt_i || (!sched_busy && search_ready && (vec_count == '0))));
    end
  end

  assign me_jc_idle_o = idle_q;

  // work in the unit, or a transfer that can arrive on its ports
  assign unit_busy = jc_mg_start_i || start_q || jc_all_flush_i || jc_all_halt_i || tf_me_rd_dat_valid_i ||
                     me_tf_rd_req_valid_o || me_tf_vec_valid_o || !reader_idle || sched_busy ||
                     !search_ready || (vec_count != '0);

endmodule
