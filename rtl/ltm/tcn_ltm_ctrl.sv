module tcn_ltm_ctrl
  import tcn_pkg::APB_ADDR_W;
  import tcn_pkg::APB_DATA_W;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register port
    input  logic                  s_apb_psel_i,
    input  logic                  s_apb_penable_i,
    input  logic                  s_apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input  logic [APB_DATA_W-1:0] s_apb_pwdata_i,
    input  logic [           3:0] s_apb_pstrb_i,
    input  logic [           2:0] s_apb_pprot_i,
    output logic [APB_DATA_W-1:0] s_apb_prdata_o,
    output logic                  s_apb_pready_o,
    output logic                  s_apb_pslverr_o,
    output logic                  irq_o,

    // job and pass broadcast
    output tcn_ltm_job_t    job_o,
    output tcn_ltm_curves_t curves_o,
    output logic            pass_start_o,
    output tcn_ltm_pass_t   pass_o,
    output logic            halt_o,
    output logic            flush_o,

    // completion
    input logic rd_done_i,
    input logic rd_idle_i,
    input logic luma_done_i,
    input logic pyramid_done_i,
    input logic recon_done_i,
    input logic apply_done_i,
    input logic wr_idle_i,

    // bus errors
    input logic             rd_err_valid_i,
    input tcn_ltm_axi_err_t rd_err_i,
    input logic             rd_proto_err_i,
    input logic             wr_err_valid_i,
    input tcn_ltm_axi_err_t wr_err_i,
    input logic             wr_proto_err_i
);

  // the masters see the halt for this many cycles before their idle flags are trusted
  localparam logic [1:0] HaltSettle = 2'd3;
  localparam int unsigned CurveWordW = 8;

  // push
  tcn_ltm_desc_t                    staging;
  tcn_ltm_layout_t                  layout;
  logic                             apb_taken;
  logic                             check_done;
  logic            [           3:0] check_code;
  logic                             push_done;
  logic            [           3:0] push_code;
  logic                             refuse_halted;
  logic                             abort;

  // jobs and passes
  logic            [           2:0] queue_count;
  logic            [           1:0] bank_busy;
  logic                             job_start;
  logic                             job_done;
  logic                             busy;
  tcn_ltm_pass_e                    status_pass;
  logic            [   LEVEL_W-1:0] status_level;

  // curve banks
  logic                             curve_write;
  logic                             curve_bank;
  logic            [CurveWordW-1:0] curve_word;
  logic            [   POINT_W-1:0] curve_write_data;
  logic                             curve_word_valid;
  logic            [   POINT_W-1:0] curve_read_data;

  // halt
  logic                             halt_start;
  logic                             halt_cause_set;
  logic                             halted_q;
  logic                             draining_q;
  logic                             halt_q;
  logic                             flush_q;
  logic                             halt_error_q;
  logic            [           1:0] halt_age_q;

  // protection bits carry no meaning here
  logic                             unused_pprot;
  assign unused_pprot = ^s_apb_pprot_i;

  tcn_ltm_ctrl_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_apb_psel_i      (s_apb_psel_i),
      .s_apb_penable_i   (s_apb_penable_i),
      .s_apb_pwrite_i    (s_apb_pwrite_i),
      .s_apb_paddr_i     (s_apb_paddr_i),
      .s_apb_pwdata_i    (s_apb_pwdata_i),
      .s_apb_pstrb_i     (s_apb_pstrb_i),
      .s_apb_prdata_o    (s_apb_prdata_o),
      .s_apb_pready_o    (s_apb_pready_o),
      .s_apb_pslverr_o   (s_apb_pslverr_o),
      .irq_o             (irq_o),
      .staging_o         (staging),
      .taken_o           (apb_taken),
      .push_done_i       (push_done),
      .push_code_i       (push_code),
      .abort_o           (abort),
      .queue_count_i     (queue_count),
      .busy_i            (busy),
      .pass_i            (status_pass),
      .level_i           (status_level),
      .halted_i          (halted_q),
      .draining_i        (draining_q),
      .job_done_i        (job_done),
      .job_id_i          (job_o.desc.job_id),
      .halt_done_i       (flush_q),
      .halt_error_i      (halt_error_q),
      .halt_cause_set_o  (halt_cause_set),
      .err_pass_i        (pass_o.kind),
      .rd_err_valid_i    (rd_err_valid_i),
      .rd_err_i          (rd_err_i),
      .rd_proto_err_i    (rd_proto_err_i),
      .wr_err_valid_i    (wr_err_valid_i),
      .wr_err_i          (wr_err_i),
      .wr_proto_err_i    (wr_proto_err_i),
      .bank_busy_i       (bank_busy),
      .curve_write_o     (curve_write),
      .curve_bank_o      (curve_bank),
      .curve_word_o      (curve_word),
      .curve_data_o      (curve_write_data),
      .curve_word_valid_i(curve_word_valid),
      .curve_read_data_i (curve_read_data)
  );

  tcn_ltm_ctrl_curves u_curves (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (curve_write),
      .bank_i      (curve_bank),
      .word_i      (curve_word),
      .data_i      (curve_write_data),
      .word_valid_o(curve_word_valid),
      .read_data_o (curve_read_data),
      .select_i    (job_o.desc.ctrl.curve_bank),
      .curves_o    (curves_o)
  );

  tcn_ltm_ctrl_validate u_validate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_apb_psel_i  (s_apb_psel_i),
      .s_apb_pwrite_i(s_apb_pwrite_i),
      .s_apb_paddr_i (s_apb_paddr_i),
      .s_apb_pwdata_i(s_apb_pwdata_i),
      .s_apb_pstrb_i (s_apb_pstrb_i),
      .taken_i       (apb_taken),
      .desc_i        (staging),
      .done_o        (check_done),
      .code_o        (check_code),
      .layout_o      (layout)
  );

  tcn_ltm_ctrl_queue u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_done_i   (check_done),
      .check_code_i   (check_code),
      .staging_i      (staging),
      .layout_i       (layout),
      .refuse_halted_i(refuse_halted),
      .push_done_o    (push_done),
      .push_code_o    (push_code),
      .halt_start_i   (halt_start),
      .halted_i       (halted_q),
      .busy_i         (busy),
      .job_done_i     (job_done),
      .job_start_o    (job_start),
      .job_o          (job_o),
      .count_o        (queue_count),
      .bank_busy_o    (bank_busy)
  );

  tcn_ltm_ctrl_seq u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_start_i   (job_start),
      .job_i         (job_o),
      .halt_start_i  (halt_start),
      .rd_done_i     (rd_done_i),
      .luma_done_i   (luma_done_i),
      .pyramid_done_i(pyramid_done_i),
      .recon_done_i  (recon_done_i),
      .apply_done_i  (apply_done_i),
      .wr_idle_i     (wr_idle_i),
      .pass_start_o  (pass_start_o),
      .pass_o        (pass_o),
      .busy_o        (busy),
      .job_done_o    (job_done),
      .status_pass_o (status_pass),
      .status_level_o(status_level)
  );

  // halt and drain
  assign halt_start = !halted_q && (rd_err_valid_i || wr_err_valid_i || abort);
  assign refuse_halted = halted_q || halt_start || halt_cause_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q     <= 1'b0;
      draining_q   <= 1'b0;
      halt_q       <= 1'b0;
      flush_q      <= 1'b0;
      halt_error_q <= 1'b0;
      halt_age_q   <= '0;
    end else if (halt_start) begin
      halted_q     <= 1'b1;
      draining_q   <= 1'b1;
      halt_q       <= 1'b1;
      halt_error_q <= rd_err_valid_i || wr_err_valid_i;
      halt_age_q   <= '0;
    end else if (halt_q) begin
      if (halt_age_q != HaltSettle) begin
        halt_age_q <= halt_age_q + 1'b1;
      end else if (rd_idle_i && wr_idle_i) begin
        halt_q  <= 1'b0;
        flush_q <= 1'b1;
      end
    end else if (flush_q) begin
      flush_q    <= 1'b0;
      draining_q <= 1'b0;
    end else if (halted_q && !draining_q && !halt_cause_set) begin
      halted_q <= 1'b0;
    end
  end

  assign halt_o  = halt_q;
  assign flush_o = flush_q;

endmodule
