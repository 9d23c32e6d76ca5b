module tcn_gated_bank_checker #(
    parameter int unsigned BANKS = 1,
    parameter int unsigned WIDTH = 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [BANKS-1:0]            en_i,
    input logic [BANKS-1:0][WIDTH-1:0] bank_i
);

  // a gated clock may not tick during reset, so the first edge after it has no valid past
  logic sampled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q <= 1'b0;
    end else begin
      sampled_q <= 1'b1;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sampled_q && !$past(en_i[b]) |-> $stable(bank_i[b]))
    else $error("bank %0d of %m changed while its clock gate was closed", b);

    cover property (@(posedge clk_i) disable iff (!rst_ni) $past(en_i[b]) && $changed(bank_i[b]));
  end

endmodule

bind tcn_job_regs tcn_gated_bank_checker #(
    .WIDTH($bits(staging_q))
) u_staging_bank_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (staging_write),
    .bank_i(staging_q)
);

// the bank is listed once, for both its width and its value
`define TCN_RECORD_BANK { \
    jobs_done_q, \
    frames_dropped_q, \
    seq_errors_q, \
    frame_errors_q, \
    axi_errors_q, \
    proto_errors_q, \
    last_done_id_q, \
    last_done_frame_error_q, \
    last_done_sequence_error_q, \
    last_ingested_q, \
    error_valid_q, \
    error_q, \
    error_job_id_q \
  }

bind tcn_job_regs tcn_gated_bank_checker #(
    .WIDTH($bits(`TCN_RECORD_BANK))
) u_record_bank_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (record_event),
    .bank_i(`TCN_RECORD_BANK)
);

`undef TCN_RECORD_BANK

bind tcn_job_validate tcn_gated_bank_checker #(
    .WIDTH($bits({active_q, step_q, failures_q, layout_q, operand_a_q, operand_b_q, product_q}))
) u_check_bank_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (start_i || active_q),
    .bank_i({active_q, step_q, failures_q, layout_q, operand_a_q, operand_b_q, product_q})
);

bind tcn_job_queue tcn_gated_bank_checker #(
    .BANKS(tcn_pkg::QUEUE_DEPTH),
    .WIDTH($bits(tcn_pkg::tcn_desc_t))
) u_entry_desc_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (entry_write),
    .bank_i(entry_desc)
);

bind tcn_job_queue tcn_gated_bank_checker #(
    .BANKS(tcn_pkg::QUEUE_DEPTH),
    .WIDTH($bits(tcn_pkg::tcn_layout_t))
) u_entry_layout_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (entry_write),
    .bank_i(entry_layout)
);

bind tcn_job_queue tcn_gated_bank_checker #(
    .BANKS(2),
    .WIDTH($bits(tcn_pkg::tcn_job_t))
) u_shadow_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  ({merge_start, ingest_start}),
    .bank_i({merge_job_q, ingest_job_q})
);

bind tcn_out_curve tcn_gated_bank_checker #(
    .BANKS(2),
    .WIDTH($bits(top_points[0]) + $bits(loaded[0]))
) u_bank_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  ({g_bank[1].bank_write, g_bank[0].bank_write}),
    .bank_i({top_points[1], loaded[1], top_points[0], loaded[0]})
);

`define TCN_PYRAMID_BANK { \
    in_frame_q, \
    alloc_slot_q, \
    frame_slot_q, \
    slot_busy_q, \
    col_q, \
    row_q, \
    last_col_q, \
    last_row_q, \
    context_q[0], \
    context_q[1], \
    valid_s1, \
    valid_s2, \
    valid_s3, \
    valid_s4, \
    valid_s5, \
    px_s1, \
    pair_s2, \
    line_word_q, \
    g1_s5, \
    filter_busy, \
    level_valid, \
    level_pixel, \
    writer_busy, \
    writer_space, \
    state_q, \
    grant_q, \
    req_q, \
    level_done_q, \
    written_q, \
    written_tag_q \
  }

bind tcn_ingress_pyramid tcn_gated_bank_checker #(
    .WIDTH($bits(`TCN_PYRAMID_BANK))
) u_gate_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (gate_enable),
    .bank_i(`TCN_PYRAMID_BANK)
);

`undef TCN_PYRAMID_BANK
