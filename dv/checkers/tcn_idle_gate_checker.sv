module tcn_idle_gate_checker
  import tcn_pkg::*;
#(
    // cycles of quiet before every gate must be closed, above the gates' 16-cycle hold
    parameter int unsigned IDLE_CYCLES = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  s_apb_psel_i,
    input logic                  s_apb_penable_i,
    input logic                  s_apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input logic [APB_DATA_W-1:0] s_apb_pwdata_i,
    input logic                  s_apb_pready_i,
    input logic                  s_apb_pslverr_i,

    input logic jc_all_halt_i,
    input logic ow_jc_done_i,

    input logic                 m_axi_arvalid_i,
    input logic                 m_axi_arready_i,
    input logic                 m_axi_rvalid_i,
    input logic                 m_axi_rready_i,
    input logic                 m_axi_rlast_i,
    input logic                 m_axi_awvalid_i,
    input logic                 m_axi_awready_i,
    input logic [AXI_LEN_W-1:0] m_axi_awlen_i,
    input logic                 m_axi_wvalid_i,
    input logic                 m_axi_wready_i,
    input logic                 m_axi_bvalid_i,
    input logic                 m_axi_bready_i,
    input logic                 r_stray_i,
    input logic                 b_stray_i,

    input logic        ingress_gate_en_i,
    input logic        pyramid_gate_en_i,
    input logic        fetch_gate_en_i,
    input logic        estimator_gate_en_i,
    input logic        merge_gate_en_i,
    input logic        denoise_gate_en_i,
    input logic        writer_gate_en_i,
    input logic [31:0] job_ctrl_gate_en_i
);

  import "DPI-C" pure function int unsigned tcn_reg_const(input string name);

  localparam int unsigned CountW = 16;

  logic [APB_ADDR_W-1:0] ctrl_address;
  logic [APB_DATA_W-1:0] push_bit;

  assign ctrl_address = APB_ADDR_W'(tcn_reg_const("CTRL"));
  assign push_bit = tcn_reg_const("CTRL_PUSH");

  logic apb_access;
  logic push_accepted;
  logic read_ends;
  logic write_ends;

  always_comb begin
    apb_access = s_apb_psel_i;
    push_accepted = s_apb_psel_i && s_apb_penable_i && s_apb_pready_i && s_apb_pwrite_i &&
        !s_apb_pslverr_i && {s_apb_paddr_i[APB_ADDR_W-1:2], 2'b00} == ctrl_address &&
        (s_apb_pwdata_i & push_bit) != '0;
    read_ends = m_axi_rvalid_i && m_axi_rready_i && m_axi_rlast_i && !r_stray_i;
    write_ends = m_axi_bvalid_i && m_axi_bready_i && !b_stray_i;
  end

  // jobs in the block, and bursts and W beats outstanding
  logic [CountW-1:0] jobs_q;
  logic [CountW-1:0] reads_q;
  logic [CountW-1:0] writes_q;
  logic [CountW-1:0] owed_beats_q;
  logic [CountW-1:0] quiet_q;
  logic              quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q <= '0;
      reads_q <= '0;
      writes_q <= '0;
      owed_beats_q <= '0;
    end else begin
      if (jc_all_halt_i) jobs_q <= '0;
      else jobs_q <= jobs_q + CountW'(push_accepted) - CountW'(ow_jc_done_i && jobs_q != '0);
      reads_q <= reads_q + CountW'(m_axi_arvalid_i && m_axi_arready_i) -
          CountW'(read_ends && reads_q != '0);
      writes_q <= writes_q + CountW'(m_axi_awvalid_i && m_axi_awready_i) -
          CountW'(write_ends && writes_q != '0);
      owed_beats_q <= owed_beats_q +
          (m_axi_awvalid_i && m_axi_awready_i ? CountW'(m_axi_awlen_i) + 1'b1 : '0) -
          CountW'(m_axi_wvalid_i && m_axi_wready_i && owed_beats_q != '0);
    end
  end

  assign quiet = jobs_q == '0 && reads_q == '0 && writes_q == '0 && owed_beats_q == '0 &&
      !jc_all_halt_i && !apb_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= '0;
    else if (!quiet) quiet_q <= '0;
    else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
  end

  // unit gates
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiet && quiet_q >= IDLE_CYCLES |-> !ingress_gate_en_i && !pyramid_gate_en_i && !fetch_gate_en_i &&
      !estimator_gate_en_i && !merge_gate_en_i && !denoise_gate_en_i && !writer_gate_en_i)
  else
    $error(
        "gates open after %0d idle cycles: ingress %0b pyramid %0b fetch %0b estimator %0b merge %0b denoise %0b writer %0b",
        quiet_q,
        ingress_gate_en_i,
        pyramid_gate_en_i,
        fetch_gate_en_i,
        estimator_gate_en_i,
        merge_gate_en_i,
        denoise_gate_en_i,
        writer_gate_en_i
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiet && quiet_q >= IDLE_CYCLES |-> job_ctrl_gate_en_i == '0)
  else $error("bank gates open after %0d idle cycles: %08h", quiet_q, job_ctrl_gate_en_i);

endmodule
