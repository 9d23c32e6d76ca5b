module tcn_motion_est_checker
  import tcn_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       gate_open_i,
    input logic                       jc_mg_start_i,
    input tcn_job_t                   jc_mg_job_i,
    input logic                       jc_all_halt_i,
    input logic                       jc_all_flush_i,
    input logic                       me_jc_idle_o,
    input logic                       me_tf_vec_valid_o,
    input logic                       tf_me_vec_ready_i,
    input tcn_vec_t  [MAX_FRAMES-1:0] me_tf_vec_o,
    input logic                       me_tf_rd_req_valid_o,
    input logic                       tf_me_rd_req_ready_i,
    input tcn_rreq_t                  me_tf_rd_req_o,
    input logic                       tf_me_rd_dat_valid_i,
    input logic                       me_tf_rd_dat_ready_o,
    input logic                       sched_busy_i
);

  localparam int Limit = 64;

  logic [FRAME_W-1:0] ref_index_q;
  logic [AXI_ADDR_W-1:0] last_byte;

  always_ff @(posedge clk_i) begin
    if (jc_mg_start_i && jc_mg_job_i.desc.en.align && !sched_busy_i) begin
      ref_index_q <= jc_mg_job_i.desc.ref_index;
    end
  end

  assign last_byte = me_tf_rd_req_o.addr + AXI_ADDR_W'({me_tf_rd_req_o.len, 4'hf});

  // vector channel
  vec_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
      me_tf_vec_valid_o && !tf_me_vec_ready_i |=> me_tf_vec_valid_o && $stable(
      me_tf_vec_o
  ));

  vec_reference_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      me_tf_vec_valid_o |-> me_tf_vec_o[ref_index_q] == '0);

  for (genvar frame = 0; frame < MAX_FRAMES; frame++) begin : g_range
    vec_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) me_tf_vec_valid_o |-> ($signed(
        me_tf_vec_o[frame].dx
    ) >= -Limit) && ($signed(
        me_tf_vec_o[frame].dx
    ) <= Limit) && ($signed(
        me_tf_vec_o[frame].dy
    ) >= -Limit) && ($signed(
        me_tf_vec_o[frame].dy
    ) <= Limit));
  end

  // read requests
  req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
      me_tf_rd_req_valid_o && !tf_me_rd_req_ready_i && !jc_all_halt_i
      ##1 !jc_all_halt_i |-> me_tf_rd_req_valid_o && $stable(
      me_tf_rd_req_o
  ));

  req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      me_tf_rd_req_valid_o |-> me_tf_rd_req_o.addr[3:0] == '0);

  req_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      me_tf_rd_req_valid_o |-> last_byte[AXI_ADDR_W-1:12] == me_tf_rd_req_o.addr[AXI_ADDR_W-1:12]);

  // the reader registers the halt, so its request drops in the second cycle of a halt
  req_not_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jc_all_halt_i ##1 jc_all_halt_i |-> !me_tf_rd_req_valid_o);

  req_only_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_tf_rd_req_valid_o |-> sched_busy_i);

  dat_always_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_tf_rd_dat_ready_o);

  idle_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jc_all_flush_i |=> me_jc_idle_o && !me_tf_vec_valid_o);

  dat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tf_me_rd_dat_valid_i && !jc_all_halt_i |-> !me_jc_idle_o);

  // clock gate open for every transfer
  assert property (@(posedge clk_i) disable iff (!rst_ni) jc_mg_start_i |-> gate_open_i)
  else $error("job start while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tf_me_rd_dat_valid_i |-> gate_open_i)
  else $error("read data offered while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_tf_rd_req_valid_o && tf_me_rd_req_ready_i |-> gate_open_i)
  else $error("read request taken while the clock gate is closed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_tf_vec_valid_o && tf_me_vec_ready_i |-> gate_open_i)
  else $error("vectors taken while the clock gate is closed");

endmodule

module tcn_me_search_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic compare_pending_i,
    input logic sad_valid_i,
    input logic compare_done_i,
    input logic search_valid_i,
    input logic search_ready_i,
    input logic search_first_i,
    input logic search_last_i,
    input logic write_i,
    input logic write_ref_i,
    input logic write_bank_i,
    input logic search_bank_i,
    input logic search_ref_bank_i
);

  // a candidate is decided before the next one arrives
  compare_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      sad_valid_i |-> !compare_pending_i);

  result_not_with_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      compare_done_i |-> !sad_valid_i);

  // the segments of one block run from a first to a last, with nothing between
  logic block_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_open_q <= 1'b0;
    end else if (flush_i) begin
      block_open_q <= 1'b0;
    end else if (search_valid_i && search_ready_i) begin
      block_open_q <= !search_last_i;
    end
  end

  segment_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      search_valid_i && search_ready_i |-> search_first_i == !block_open_q);

  search_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      search_valid_i && !search_ready_i |=> search_valid_i);

  // window loads overlap a search only in the other bank
  ref_other_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      write_i && write_ref_i && !search_ready_i |-> write_bank_i != search_ref_bank_i);

  alt_other_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      write_i && !write_ref_i && !search_ready_i |-> write_bank_i != search_bank_i);

endmodule

bind tcn_motion_est tcn_motion_est_checker u_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .gate_open_i         (u_gate.en_latched),
    .jc_mg_start_i       (jc_mg_start_i),
    .jc_mg_job_i         (jc_mg_job_i),
    .jc_all_halt_i       (jc_all_halt_i),
    .jc_all_flush_i      (jc_all_flush_i),
    .me_jc_idle_o        (me_jc_idle_o),
    .me_tf_vec_valid_o   (me_tf_vec_valid_o),
    .tf_me_vec_ready_i   (tf_me_vec_ready_i),
    .me_tf_vec_o         (me_tf_vec_o),
    .me_tf_rd_req_valid_o(me_tf_rd_req_valid_o),
    .tf_me_rd_req_ready_i(tf_me_rd_req_ready_i),
    .me_tf_rd_req_o      (me_tf_rd_req_o),
    .tf_me_rd_dat_valid_i(tf_me_rd_dat_valid_i),
    .me_tf_rd_dat_ready_o(me_tf_rd_dat_ready_o),
    .sched_busy_i        (sched_busy)
);

bind tcn_me_search tcn_me_search_checker u_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .flush_i          (flush_i),
    .compare_pending_i(|u_compare.valid_q),
    .sad_valid_i      (sad_valid),
    .compare_done_i   (compare_done),
    .search_valid_i   (search_valid_i),
    .search_ready_i   (search_ready_o),
    .search_first_i   (search_i.first),
    .search_last_i    (search_i.last),
    .write_i          (write_i),
    .write_ref_i      (write_ref_i),
    .write_bank_i     (write_bank_i),
    .search_bank_i    (search_q.bank),
    .search_ref_bank_i(search_q.ref_bank)
);

module tcn_me_reader_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic write_i,
    input logic done_i
);

  // a flush leaves no row write or completion behind
  quiet_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !write_i && !done_i);

endmodule

bind tcn_me_reader tcn_me_reader_checker u_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(flush_i),
    .write_i(write_o),
    .done_i (done_o)
);
