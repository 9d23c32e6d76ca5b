module tcn_ltm_ctrl_regs
  import tcn_pkg::APB_ADDR_W;
  import tcn_pkg::APB_DATA_W;
  import tcn_pkg::JOB_ID_W;
  import tcn_ltm_pkg::*;
#(
    localparam int unsigned IrqW = 5,
    localparam int unsigned CurveWordW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  s_apb_psel_i,
    input  logic                  s_apb_penable_i,
    input  logic                  s_apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input  logic [APB_DATA_W-1:0] s_apb_pwdata_i,
    input  logic [           3:0] s_apb_pstrb_i,
    output logic [APB_DATA_W-1:0] s_apb_prdata_o,
    output logic                  s_apb_pready_o,
    output logic                  s_apb_pslverr_o,
    output logic                  irq_o,

    // push and abort
    output tcn_ltm_desc_t       staging_o,
    output logic                taken_o,
    input  logic                push_done_i,
    input  logic          [3:0] push_code_i,
    output logic                abort_o,

    // state and events
    input  logic          [         2:0] queue_count_i,
    input  logic                         busy_i,
    input  tcn_ltm_pass_e                pass_i,
    input  logic          [ LEVEL_W-1:0] level_i,
    input  logic                         halted_i,
    input  logic                         draining_i,
    input  logic                         job_done_i,
    input  logic          [JOB_ID_W-1:0] job_id_i,
    input  logic                         halt_done_i,
    input  logic                         halt_error_i,
    output logic                         halt_cause_set_o,

    // bus errors
    input tcn_ltm_pass_e    err_pass_i,
    input logic             rd_err_valid_i,
    input tcn_ltm_axi_err_t rd_err_i,
    input logic             rd_proto_err_i,
    input logic             wr_err_valid_i,
    input tcn_ltm_axi_err_t wr_err_i,
    input logic             wr_proto_err_i,

    // curve banks
    input  logic [           1:0] bank_busy_i,
    output logic                  curve_write_o,
    output logic                  curve_bank_o,
    output logic [CurveWordW-1:0] curve_word_o,
    output logic [   POINT_W-1:0] curve_data_o,
    input  logic                  curve_word_valid_i,
    input  logic [   POINT_W-1:0] curve_read_data_i
);

  localparam int unsigned WordW = APB_ADDR_W - 2;

  localparam logic [31:0] IdValue = 32'h5443_4E4C;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // word addresses
  localparam logic [WordW-1:0] RegId = WordW'(12'h000 >> 2);
  localparam logic [WordW-1:0] RegVersion = WordW'(12'h004 >> 2);
  localparam logic [WordW-1:0] RegCtrl = WordW'(12'h008 >> 2);
  localparam logic [WordW-1:0] RegStatus = WordW'(12'h00C >> 2);
  localparam logic [WordW-1:0] RegIrqStatus = WordW'(12'h010 >> 2);
  localparam logic [WordW-1:0] RegIrqEnable = WordW'(12'h014 >> 2);
  localparam logic [WordW-1:0] RegPushResult = WordW'(12'h018 >> 2);
  localparam logic [WordW-1:0] RegJobsDone = WordW'(12'h01C >> 2);
  localparam logic [WordW-1:0] RegLastDone = WordW'(12'h020 >> 2);
  localparam logic [WordW-1:0] RegAxiErrors = WordW'(12'h02C >> 2);
  localparam logic [WordW-1:0] RegErrInfo = WordW'(12'h030 >> 2);
  localparam logic [WordW-1:0] RegErrAddrLo = WordW'(12'h034 >> 2);
  localparam logic [WordW-1:0] RegErrAddrHi = WordW'(12'h038 >> 2);
  localparam logic [WordW-1:0] RegProtoErrors = WordW'(12'h03C >> 2);
  localparam logic [WordW-1:0] RegDescCtrl = WordW'(12'h100 >> 2);
  localparam logic [WordW-1:0] RegDescSize = WordW'(12'h104 >> 2);
  localparam logic [WordW-1:0] RegDescJobId = WordW'(12'h108 >> 2);
  localparam logic [WordW-1:0] RegDescInPedestal = WordW'(12'h10C >> 2);
  localparam logic [WordW-1:0] RegDescInClip = WordW'(12'h110 >> 2);
  localparam logic [WordW-1:0] RegDescOut = WordW'(12'h114 >> 2);
  localparam logic [WordW-1:0] RegDescWeight0 = WordW'(12'h118 >> 2);
  localparam logic [WordW-1:0] RegDescWeight1 = WordW'(12'h11C >> 2);
  localparam logic [WordW-1:0] RegDescGainLimits = WordW'(12'h120 >> 2);
  localparam logic [WordW-1:0] RegDescHist = WordW'(12'h124 >> 2);
  localparam logic [WordW-1:0] RegDescInBaseLo = WordW'(12'h130 >> 2);
  localparam logic [WordW-1:0] RegDescInBaseHi = WordW'(12'h134 >> 2);
  localparam logic [WordW-1:0] RegDescInStride = WordW'(12'h138 >> 2);
  localparam logic [WordW-1:0] RegDescOutBaseLo = WordW'(12'h140 >> 2);
  localparam logic [WordW-1:0] RegDescOutBaseHi = WordW'(12'h144 >> 2);
  localparam logic [WordW-1:0] RegDescOutStride = WordW'(12'h148 >> 2);
  localparam logic [WordW-1:0] RegDescLevelBaseLo = WordW'(12'h150 >> 2);
  localparam logic [WordW-1:0] RegDescLevelBaseHi = WordW'(12'h154 >> 2);
  localparam logic [WordW-1:0] RegDescEBaseLo = WordW'(12'h158 >> 2);
  localparam logic [WordW-1:0] RegDescEBaseHi = WordW'(12'h15C >> 2);
  localparam logic [WordW-1:0] RegDescGainInBaseLo = WordW'(12'h160 >> 2);
  localparam logic [WordW-1:0] RegDescGainInBaseHi = WordW'(12'h164 >> 2);
  localparam logic [WordW-1:0] RegDescGainOutBaseLo = WordW'(12'h168 >> 2);
  localparam logic [WordW-1:0] RegDescGainOutBaseHi = WordW'(12'h16C >> 2);
  localparam logic [WordW-1:0] RegDescHistBaseLo = WordW'(12'h170 >> 2);
  localparam logic [WordW-1:0] RegDescHistBaseHi = WordW'(12'h174 >> 2);

  // curve bank b at 0x800 + 0x400 b
  localparam int unsigned CurveRegionBit = 9;
  localparam int unsigned CurveBankBit = 8;

  localparam int unsigned CtrlPush = 0;
  localparam int unsigned CtrlAbort = 1;

  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqAxiError = 1;
  localparam int unsigned IrqAborted = 2;
  localparam int unsigned IrqPushRefused = 3;
  localparam int unsigned IrqProtocolError = 4;

  // apb
  logic                              take;
  logic                              access;
  logic             [     WordW-1:0] word;
  logic             [APB_DATA_W-1:0] wdata;
  logic                              address_valid;
  logic                              read_only;
  logic                              strobe_error;
  logic                              push_write;
  logic                              write_apply;
  logic                              curve_region;
  logic                              curve_refused;
  logic                              taken_q;
  logic                              push_wait_q;
  logic                              pready_q;
  logic                              pslverr_q;
  logic             [APB_DATA_W-1:0] prdata_q;
  logic             [APB_DATA_W-1:0] read_data;

  // registers
  logic                              staging_write;
  logic                              staging_clk;
  tcn_ltm_desc_t                     staging_q;
  logic             [      IrqW-1:0] irq_status_q;
  logic             [      IrqW-1:0] irq_enable_q;
  logic             [      IrqW-1:0] irq_set;
  logic             [      IrqW-1:0] irq_clear;
  logic                              irq_q;
  logic             [           3:0] push_result_q;

  // event records
  logic                              record_event;
  logic                              record_clk;
  logic             [          31:0] jobs_done_q;
  logic             [  JOB_ID_W-1:0] last_done_q;
  logic             [          31:0] axi_errors_q;
  logic             [          31:0] proto_errors_q;
  logic                              error_clear;
  logic                              error_capture;
  logic                              error_valid_q;
  tcn_ltm_axi_err_t                  error_q;
  tcn_ltm_pass_e                     error_pass_q;
  logic             [  JOB_ID_W-1:0] error_job_id_q;

  // byte lanes of the address are ignored
  logic                              unused_byte_address;
  assign unused_byte_address = ^s_apb_paddr_i[1:0];

  // decode
  assign take = s_apb_psel_i && !taken_q;
  assign access = s_apb_psel_i && s_apb_penable_i;
  assign word = s_apb_paddr_i[APB_ADDR_W-1:2];
  assign wdata = s_apb_pwdata_i;
  assign strobe_error = s_apb_pwrite_i && (s_apb_pstrb_i != 4'hF);
  assign push_write = s_apb_pwrite_i && (word == RegCtrl) && wdata[CtrlPush] && !strobe_error;
  assign write_apply = access && pready_q && s_apb_pwrite_i && !pslverr_q;

  assign curve_region = word[CurveRegionBit];
  assign curve_refused = s_apb_pwrite_i && curve_region && bank_busy_i[word[CurveBankBit]];
  assign curve_bank_o = word[CurveBankBit];
  assign curve_word_o = word[CurveWordW-1:0];
  assign curve_data_o = wdata[POINT_W-1:0];
  assign curve_write_o = write_apply && curve_region;

  // a transfer is taken in its setup cycle and answered in its first access cycle, and a push
  // waits for the checker. a transfer whose setup fell in reset is taken in its access phase
  // and answered one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= 1'b0;
      push_wait_q <= 1'b0;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
    end else if (access && pready_q) begin
      taken_q   <= 1'b0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else if (push_wait_q) begin
      if (push_done_i) begin
        push_wait_q <= 1'b0;
        pready_q    <= 1'b1;
        pslverr_q   <= (push_code_i != '0);
      end
    end else if (take) begin
      taken_q <= 1'b1;
      if (push_write) begin
        push_wait_q <= 1'b1;
      end else begin
        pready_q <= 1'b1;
        pslverr_q <= !address_valid || strobe_error || (s_apb_pwrite_i && read_only)
                     || curve_refused;
      end
    end
  end

  assign taken_o = taken_q;
  assign abort_o = write_apply && (word == RegCtrl) && wdata[CtrlAbort];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q <= '0;
    end else if (take && !s_apb_pwrite_i) begin
      prdata_q <= address_valid ? read_data : '0;
    end
  end

  assign s_apb_prdata_o  = prdata_q;
  assign s_apb_pready_o  = pready_q;
  assign s_apb_pslverr_o = pslverr_q;

  // read mux
  always_comb begin
    address_valid = 1'b1;
    read_only = 1'b0;
    read_data = '0;

    if (curve_region) begin
      address_valid = curve_word_valid_i;
      read_data[POINT_W-1:0] = curve_read_data_i;
    end else begin
      case (word)
        RegId: begin
          read_only = 1'b1;
          read_data = IdValue;
        end
        RegVersion: begin
          read_only = 1'b1;
          read_data = VersionValue;
        end
        RegCtrl:              read_data = '0;
        RegStatus: begin
          read_only       = 1'b1;
          read_data[2:0]  = queue_count_i;
          read_data[4]    = busy_i;
          read_data[6:5]  = pass_i;
          read_data[10:8] = level_i;
          read_data[12]   = halted_i;
          read_data[13]   = draining_i;
        end
        RegIrqStatus:         read_data[IrqW-1:0] = irq_status_q;
        RegIrqEnable:         read_data[IrqW-1:0] = irq_enable_q;
        RegPushResult: begin
          read_only      = 1'b1;
          read_data[3:0] = push_result_q;
        end
        RegJobsDone: begin
          read_only = 1'b1;
          read_data = jobs_done_q;
        end
        RegLastDone: begin
          read_only       = 1'b1;
          read_data[15:0] = last_done_q;
        end
        RegAxiErrors: begin
          read_only = 1'b1;
          read_data = axi_errors_q;
        end
        RegErrInfo: begin
          read_only        = 1'b1;
          read_data[0]     = error_valid_q;
          read_data[1]     = error_q.write;
          read_data[3:2]   = error_q.resp;
          read_data[5:4]   = error_pass_q;
          read_data[9:8]   = error_q.source;
          read_data[31:16] = error_job_id_q;
        end
        RegErrAddrLo: begin
          read_only = 1'b1;
          read_data = error_q.addr[31:0];
        end
        RegErrAddrHi: begin
          read_only      = 1'b1;
          read_data[7:0] = error_q.addr[39:32];
        end
        RegProtoErrors: begin
          read_only = 1'b1;
          read_data = proto_errors_q;
        end
        RegDescCtrl: begin
          read_data[0]   = staging_q.ctrl.seq;
          read_data[3:1] = staging_q.ctrl.levels;
          read_data[5:4] = staging_q.ctrl.bayer;
          read_data[6]   = staging_q.ctrl.in_16;
          read_data[7]   = staging_q.ctrl.out_14;
          read_data[8]   = staging_q.ctrl.gain_in;
          read_data[9]   = staging_q.ctrl.hist;
          read_data[10]  = staging_q.ctrl.curve_bank;
        end
        RegDescSize: begin
          read_data[13:0]  = staging_q.width;
          read_data[28:16] = staging_q.height;
        end
        RegDescJobId:         read_data[15:0] = staging_q.job_id;
        RegDescInPedestal:    read_data[19:0] = staging_q.in_pedestal;
        RegDescInClip:        read_data[19:0] = staging_q.in_clip;
        RegDescOut: begin
          read_data[13:0]  = staging_q.out_pedestal;
          read_data[20:16] = staging_q.out_shift;
        end
        RegDescWeight0: begin
          read_data[8:0]   = staging_q.weight[COLOR_R];
          read_data[24:16] = staging_q.weight[COLOR_GR];
        end
        RegDescWeight1: begin
          read_data[8:0]   = staging_q.weight[COLOR_GB];
          read_data[24:16] = staging_q.weight[COLOR_B];
        end
        RegDescGainLimits: begin
          read_data[15:0]  = staging_q.gain_min;
          read_data[31:16] = staging_q.gain_max;
        end
        RegDescHist: begin
          read_data[15:0]  = staging_q.hist_low;
          read_data[19:16] = staging_q.hist_shift;
        end
        RegDescInBaseLo:      read_data = staging_q.in_base[31:0];
        RegDescInBaseHi:      read_data[7:0] = staging_q.in_base[39:32];
        RegDescInStride:      read_data[23:0] = staging_q.in_stride;
        RegDescOutBaseLo:     read_data = staging_q.out_base[31:0];
        RegDescOutBaseHi:     read_data[7:0] = staging_q.out_base[39:32];
        RegDescOutStride:     read_data[23:0] = staging_q.out_stride;
        RegDescLevelBaseLo:   read_data = staging_q.level_base[31:0];
        RegDescLevelBaseHi:   read_data[7:0] = staging_q.level_base[39:32];
        RegDescEBaseLo:       read_data = staging_q.e_base[31:0];
        RegDescEBaseHi:       read_data[7:0] = staging_q.e_base[39:32];
        RegDescGainInBaseLo:  read_data = staging_q.gain_in_base[31:0];
        RegDescGainInBaseHi:  read_data[7:0] = staging_q.gain_in_base[39:32];
        RegDescGainOutBaseLo: read_data = staging_q.gain_out_base[31:0];
        RegDescGainOutBaseHi: read_data[7:0] = staging_q.gain_out_base[39:32];
        RegDescHistBaseLo:    read_data = staging_q.hist_base[31:0];
        RegDescHistBaseHi:    read_data[7:0] = staging_q.hist_base[39:32];
        default:              address_valid = 1'b0;
      endcase
    end
  end

  // descriptor staging, clocked only for its own writes
  assign staging_write = write_apply && !curve_region && (word >= RegDescCtrl);

  tcn_clock_gate u_staging_gate (
      .clk_i    (clk_i),
      .en_i     (staging_write),
      .test_en_i(1'b0),
      .clk_o    (staging_clk)
  );

  always_ff @(posedge staging_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= '0;
    end else if (staging_write) begin
      case (word)
        RegDescCtrl: begin
          staging_q.ctrl.seq        <= tcn_ltm_seq_e'(wdata[0]);
          staging_q.ctrl.levels     <= wdata[3:1];
          staging_q.ctrl.bayer      <= wdata[5:4];
          staging_q.ctrl.in_16      <= wdata[6];
          staging_q.ctrl.out_14     <= wdata[7];
          staging_q.ctrl.gain_in    <= wdata[8];
          staging_q.ctrl.hist       <= wdata[9];
          staging_q.ctrl.curve_bank <= wdata[10];
        end
        RegDescSize: begin
          staging_q.width  <= wdata[13:0];
          staging_q.height <= wdata[28:16];
        end
        RegDescJobId: staging_q.job_id <= wdata[15:0];
        RegDescInPedestal: staging_q.in_pedestal <= wdata[19:0];
        RegDescInClip: staging_q.in_clip <= wdata[19:0];
        RegDescOut: begin
          staging_q.out_pedestal <= wdata[13:0];
          staging_q.out_shift    <= wdata[20:16];
        end
        RegDescWeight0: begin
          staging_q.weight[COLOR_R]  <= wdata[8:0];
          staging_q.weight[COLOR_GR] <= wdata[24:16];
        end
        RegDescWeight1: begin
          staging_q.weight[COLOR_GB] <= wdata[8:0];
          staging_q.weight[COLOR_B]  <= wdata[24:16];
        end
        RegDescGainLimits: begin
          staging_q.gain_min <= wdata[15:0];
          staging_q.gain_max <= wdata[31:16];
        end
        RegDescHist: begin
          staging_q.hist_low   <= wdata[15:0];
          staging_q.hist_shift <= wdata[19:16];
        end
        RegDescInBaseLo: staging_q.in_base[31:0] <= wdata;
        RegDescInBaseHi: staging_q.in_base[39:32] <= wdata[7:0];
        RegDescInStride: staging_q.in_stride <= wdata[23:0];
        RegDescOutBaseLo: staging_q.out_base[31:0] <= wdata;
        RegDescOutBaseHi: staging_q.out_base[39:32] <= wdata[7:0];
        RegDescOutStride: staging_q.out_stride <= wdata[23:0];
        RegDescLevelBaseLo: staging_q.level_base[31:0] <= wdata;
        RegDescLevelBaseHi: staging_q.level_base[39:32] <= wdata[7:0];
        RegDescEBaseLo: staging_q.e_base[31:0] <= wdata;
        RegDescEBaseHi: staging_q.e_base[39:32] <= wdata[7:0];
        RegDescGainInBaseLo: staging_q.gain_in_base[31:0] <= wdata;
        RegDescGainInBaseHi: staging_q.gain_in_base[39:32] <= wdata[7:0];
        RegDescGainOutBaseLo: staging_q.gain_out_base[31:0] <= wdata;
        RegDescGainOutBaseHi: staging_q.gain_out_base[39:32] <= wdata[7:0];
        RegDescHistBaseLo: staging_q.hist_base[31:0] <= wdata;
        RegDescHistBaseHi: staging_q.hist_base[39:32] <= wdata[7:0];
        default: begin
        end
      endcase
    end
  end

  assign staging_o = staging_q;

  // interrupt causes
  always_comb begin
    irq_set                   = '0;
    irq_set[IrqJobDone]       = job_done_i;
    irq_set[IrqAxiError]      = halt_done_i && halt_error_i;
    irq_set[IrqAborted]       = halt_done_i && !halt_error_i;
    irq_set[IrqPushRefused]   = push_done_i && (push_code_i != '0);
    irq_set[IrqProtocolError] = rd_proto_err_i || wr_proto_err_i;
  end

  assign irq_clear = (write_apply && (word == RegIrqStatus)) ? wdata[IrqW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if ((irq_set != '0) || (irq_clear != '0)) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (write_apply && (word == RegIrqEnable)) begin
      irq_enable_q <= wdata[IrqW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;
  assign halt_cause_set_o = irq_status_q[IrqAxiError] || irq_status_q[IrqAborted];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_result_q <= '0;
    end else if (push_done_i) begin
      push_result_q <= push_code_i;
    end
  end

  // counters and the captured error, clocked only on their events
  assign error_clear = irq_clear[IrqAxiError] && !irq_set[IrqAxiError];
  assign error_capture = (!error_valid_q || error_clear) && (rd_err_valid_i || wr_err_valid_i);
  assign record_event = job_done_i || rd_err_valid_i || wr_err_valid_i || rd_proto_err_i
                        || wr_proto_err_i || error_clear;

  tcn_clock_gate u_record_gate (
      .clk_i    (clk_i),
      .en_i     (record_event),
      .test_en_i(1'b0),
      .clk_o    (record_clk)
  );

  always_ff @(posedge record_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_done_q <= '0;
      last_done_q <= '0;
    end else if (job_done_i) begin
      jobs_done_q <= jobs_done_q + 1'b1;
      last_done_q <= job_id_i;
    end
  end

  always_ff @(posedge record_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_errors_q   <= '0;
      proto_errors_q <= '0;
    end else begin
      if (rd_err_valid_i || wr_err_valid_i) begin
        axi_errors_q <= axi_errors_q + 32'(rd_err_valid_i) + 32'(wr_err_valid_i);
      end
      if (rd_proto_err_i || wr_proto_err_i) begin
        proto_errors_q <= proto_errors_q + 32'(rd_proto_err_i) + 32'(wr_proto_err_i);
      end
    end
  end

  // first bus error, the read side wins a tie
  always_ff @(posedge record_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q  <= 1'b0;
      error_q        <= '0;
      error_pass_q   <= PASS_PYRAMID;
      error_job_id_q <= '0;
    end else if (error_capture) begin
      error_valid_q  <= 1'b1;
      error_q        <= rd_err_valid_i ? rd_err_i : wr_err_i;
      error_q.write  <= !rd_err_valid_i;
      error_pass_q   <= err_pass_i;
      error_job_id_q <= job_id_i;
    end else if (error_clear) begin
      error_valid_q  <= 1'b0;
      error_q        <= '0;
      error_pass_q   <= PASS_PYRAMID;
      error_job_id_q <= '0;
    end
  end

endmodule
