module tcn_job_ctrl
  import tcn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  s_apb_psel_i,
    input  logic                  s_apb_penable_i,
    input  logic                  s_apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input  logic [APB_DATA_W-1:0] s_apb_pwdata_i,
    input  logic [           3:0] s_apb_pstrb_i,
    input  logic [           2:0] s_apb_pprot_i,
    output logic [APB_DATA_W-1:0] jc_apb_prdata_o,
    output logic                  jc_apb_curve_read_o,
    output logic                  s_apb_pready_o,
    output logic                  s_apb_pslverr_o,
    output logic                  jc_ow_curve_accept_o,
    output logic                  irq_o,

    output logic                       jc_in_start_o,
    output tcn_job_t                   jc_in_job_o,
    input  logic                       in_jc_ready_i,
    input  logic                       in_jc_last_i,
    input  logic                       in_jc_written_i,
    input  logic           [TAG_W-1:0] in_jc_written_tag_i,
    input  tcn_in_events_t             in_jc_events_i,
    input  logic                       in_jc_idle_i,

    output logic     jc_mg_start_o,
    output tcn_job_t jc_mg_job_o,
    output logic     jc_all_halt_o,
    output logic     jc_all_flush_o,

    input logic [QUEUE_DEPTH-1:0] ow_jc_pending_i,
    input logic                   ow_jc_done_i,
    input logic                   ow_jc_idle_i,
    input logic                   tf_jc_idle_i,
    input logic                   mg_jc_idle_i,
    input logic                   dn_jc_idle_i,
    input logic                   me_jc_idle_i,

    input logic         tf_jc_err_valid_i,
    input tcn_axi_err_t tf_jc_err_i,
    input logic         tf_jc_proto_err_i,
    input logic         ow_jc_err_valid_i,
    input tcn_axi_err_t ow_jc_err_i,
    input logic         ow_jc_proto_err_i
);

  localparam int unsigned IrqW = 9;
  localparam int unsigned IrqAxiError = 4;
  localparam int unsigned IrqAborted = 5;

  tcn_desc_t                                   staging;
  tcn_layout_t                                 layout;
  logic                                        push_request;
  logic                                        check_done;
  logic        [            3:0]               check_code;
  logic                                        abort_request;

  logic        [            2:0]               queue_count;
  logic                                        ingest_busy;
  logic                                        merge_busy;
  logic                                        halted;
  logic                                        draining;
  logic        [   JOB_ID_W-1:0]               job_done_id;
  logic                                        job_done_frame_error;
  logic                                        job_done_sequence_error;
  logic                                        ingest_done;
  logic        [   JOB_ID_W-1:0]               ingest_done_id;
  logic                                        halt_done;
  logic                                        halt_error;
  logic        [       IrqW-1:0]               irq_pending;
  logic        [QUEUE_DEPTH-1:0][JOB_ID_W-1:0] entry_job_id;
  logic        [            1:0]               curve_busy;

  // protection bits carry no meaning here
  logic                                        unused_pprot;
  assign unused_pprot = ^s_apb_pprot_i;

  // a halt does not wait for the merge, which the flush resets where it stalled
  logic unused_merge_idle;
  assign unused_merge_idle = mg_jc_idle_i && dn_jc_idle_i;

  // an access cycle answered without an error, which applies a curve bank write
  assign jc_ow_curve_accept_o = s_apb_pready_o && !s_apb_pslverr_o;

  tcn_job_regs u_regs (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .s_apb_psel_i             (s_apb_psel_i),
      .s_apb_penable_i          (s_apb_penable_i),
      .s_apb_pwrite_i           (s_apb_pwrite_i),
      .s_apb_paddr_i            (s_apb_paddr_i),
      .s_apb_pwdata_i           (s_apb_pwdata_i),
      .s_apb_pstrb_i            (s_apb_pstrb_i),
      .s_apb_prdata_o           (jc_apb_prdata_o),
      .s_apb_curve_read_o       (jc_apb_curve_read_o),
      .s_apb_pready_o           (s_apb_pready_o),
      .s_apb_pslverr_o          (s_apb_pslverr_o),
      .irq_o                    (irq_o),
      .staging_o                (staging),
      .push_request_o           (push_request),
      .check_done_i             (check_done),
      .check_code_i             (check_code),
      .abort_request_o          (abort_request),
      .queue_count_i            (queue_count),
      .ingest_busy_i            (ingest_busy),
      .merge_busy_i             (merge_busy),
      .halted_i                 (halted),
      .draining_i               (draining),
      .ow_jc_done_i             (ow_jc_done_i),
      .in_jc_last_i             (in_jc_last_i),
      .job_done_id_i            (job_done_id),
      .job_done_frame_error_i   (job_done_frame_error),
      .job_done_sequence_error_i(job_done_sequence_error),
      .ingest_done_i            (ingest_done),
      .ingest_done_id_i         (ingest_done_id),
      .halt_done_i              (halt_done),
      .halt_error_i             (halt_error),
      .irq_pending_o            (irq_pending),
      .in_events_i              (in_jc_events_i),
      .read_error_valid_i       (tf_jc_err_valid_i),
      .read_error_i             (tf_jc_err_i),
      .read_error_job_id_i      (entry_job_id[tf_jc_err_i.tag]),
      .write_error_valid_i      (ow_jc_err_valid_i),
      .write_error_i            (ow_jc_err_i),
      .write_error_job_id_i     (entry_job_id[ow_jc_err_i.tag]),
      .read_proto_error_i       (tf_jc_proto_err_i),
      .write_proto_error_i      (ow_jc_proto_err_i),
      .curve_busy_i             (curve_busy)
  );

  tcn_job_validate u_validate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (push_request),
      .desc_i  (staging),
      .done_o  (check_done),
      .code_o  (check_code),
      .layout_o(layout)
  );

  tcn_job_queue u_queue (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .check_done_i             (check_done),
      .check_code_i             (check_code),
      .staging_i                (staging),
      .layout_i                 (layout),
      .abort_request_i          (abort_request),
      .read_error_valid_i       (tf_jc_err_valid_i),
      .write_error_valid_i      (ow_jc_err_valid_i),
      .axi_error_pending_i      (irq_pending[IrqAxiError]),
      .aborted_pending_i        (irq_pending[IrqAborted]),
      .jc_in_start_o            (jc_in_start_o),
      .jc_in_job_o              (jc_in_job_o),
      .in_jc_ready_i            (in_jc_ready_i),
      .in_jc_last_i             (in_jc_last_i),
      .in_jc_written_i          (in_jc_written_i),
      .in_jc_written_tag_i      (in_jc_written_tag_i),
      .frame_error_i            (in_jc_events_i.frame_error),
      .sequence_error_i         (in_jc_events_i.sequence_error),
      .in_jc_idle_i             (in_jc_idle_i),
      .me_jc_idle_i             (me_jc_idle_i),
      .jc_mg_start_o            (jc_mg_start_o),
      .jc_mg_job_o              (jc_mg_job_o),
      .ow_jc_pending_i          (ow_jc_pending_i),
      .ow_jc_done_i             (ow_jc_done_i),
      .ow_jc_idle_i             (ow_jc_idle_i),
      .tf_jc_idle_i             (tf_jc_idle_i),
      .jc_all_halt_o            (jc_all_halt_o),
      .jc_all_flush_o           (jc_all_flush_o),
      .queue_count_o            (queue_count),
      .ingest_busy_o            (ingest_busy),
      .merge_busy_o             (merge_busy),
      .halted_o                 (halted),
      .draining_o               (draining),
      .job_done_id_o            (job_done_id),
      .job_done_frame_error_o   (job_done_frame_error),
      .job_done_sequence_error_o(job_done_sequence_error),
      .ingest_done_o            (ingest_done),
      .ingest_done_id_o         (ingest_done_id),
      .halt_done_o              (halt_done),
      .halt_error_o             (halt_error),
      .entry_job_id_o           (entry_job_id),
      .curve_busy_o             (curve_busy)
  );

endmodule
