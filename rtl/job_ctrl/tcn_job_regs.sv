module tcn_job_regs
  import tcn_pkg::*;
#(
    localparam int unsigned IrqW = 9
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
    output logic                  s_apb_curve_read_o,
    output logic                  s_apb_pready_o,
    output logic                  s_apb_pslverr_o,
    output logic                  irq_o,

    // push and abort
    output tcn_desc_t       staging_o,
    output logic            push_request_o,
    input  logic            check_done_i,
    input  logic      [3:0] check_code_i,
    output logic            abort_request_o,

    // queue state and events
    input  logic           [         2:0] queue_count_i,
    input  logic                          ingest_busy_i,
    input  logic                          merge_busy_i,
    input  logic                          halted_i,
    input  logic                          draining_i,
    input  logic                          ow_jc_done_i,
    input  logic                          in_jc_last_i,
    input  logic           [JOB_ID_W-1:0] job_done_id_i,
    input  logic                          job_done_frame_error_i,
    input  logic                          job_done_sequence_error_i,
    input  logic                          ingest_done_i,
    input  logic           [JOB_ID_W-1:0] ingest_done_id_i,
    input  logic                          halt_done_i,
    input  logic                          halt_error_i,
    output logic           [    IrqW-1:0] irq_pending_o,
    input  tcn_in_events_t                in_events_i,

    // bus errors
    input logic                        read_error_valid_i,
    input tcn_axi_err_t                read_error_i,
    input logic         [JOB_ID_W-1:0] read_error_job_id_i,
    input logic                        write_error_valid_i,
    input tcn_axi_err_t                write_error_i,
    input logic         [JOB_ID_W-1:0] write_error_job_id_i,
    input logic                        read_proto_error_i,
    input logic                        write_proto_error_i,

    // curve banks
    input logic [1:0] curve_busy_i
);

  localparam int unsigned WordW = APB_ADDR_W - 2;

  localparam logic [31:0] IdValue = 32'h5443_4E48;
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
  localparam logic [WordW-1:0] RegFramesDropped = WordW'(12'h024 >> 2);
  localparam logic [WordW-1:0] RegSeqErrors = WordW'(12'h028 >> 2);
  localparam logic [WordW-1:0] RegAxiErrors = WordW'(12'h02C >> 2);
  localparam logic [WordW-1:0] RegErrInfo = WordW'(12'h030 >> 2);
  localparam logic [WordW-1:0] RegErrAddrLo = WordW'(12'h034 >> 2);
  localparam logic [WordW-1:0] RegErrAddrHi = WordW'(12'h038 >> 2);
  localparam logic [WordW-1:0] RegProtoErrors = WordW'(12'h03C >> 2);
  localparam logic [WordW-1:0] RegLastIngested = WordW'(12'h040 >> 2);
  localparam logic [WordW-1:0] RegFrameErrors = WordW'(12'h044 >> 2);
  localparam logic [WordW-1:0] RegDescCtrl = WordW'(12'h100 >> 2);
  localparam logic [WordW-1:0] RegDescSize = WordW'(12'h104 >> 2);
  localparam logic [WordW-1:0] RegDescJobId = WordW'(12'h108 >> 2);
  localparam logic [WordW-1:0] RegDescMerge = WordW'(12'h10C >> 2);
  localparam logic [WordW-1:0] RegDescLevels = WordW'(12'h110 >> 2);
  localparam logic [WordW-1:0] RegDescDefect = WordW'(12'h114 >> 2);
  localparam logic [WordW-1:0] RegDescTimeout = WordW'(12'h118 >> 2);
  localparam logic [WordW-1:0] RegDescDenoise = WordW'(12'h11C >> 2);
  localparam logic [WordW-1:0] RegDescStrength0 = WordW'(12'h120 >> 2);
  localparam logic [WordW-1:0] RegDescStrength1 = WordW'(12'h124 >> 2);
  localparam logic [WordW-1:0] RegDescStrength2 = WordW'(12'h128 >> 2);
  localparam logic [WordW-1:0] RegDescStrength3 = WordW'(12'h12C >> 2);
  localparam logic [WordW-1:0] RegDescInBaseLo = WordW'(12'h130 >> 2);
  localparam logic [WordW-1:0] RegDescInBaseHi = WordW'(12'h134 >> 2);
  localparam logic [WordW-1:0] RegDescFramePitch = WordW'(12'h138 >> 2);
  localparam logic [WordW-1:0] RegDescOutBaseLo = WordW'(12'h140 >> 2);
  localparam logic [WordW-1:0] RegDescOutBaseHi = WordW'(12'h144 >> 2);
  localparam logic [WordW-1:0] RegDescOutStride = WordW'(12'h148 >> 2);
  localparam logic [WordW-1:0] RegDescStatsBaseLo = WordW'(12'h150 >> 2);
  localparam logic [WordW-1:0] RegDescStatsBaseHi = WordW'(12'h154 >> 2);
  localparam logic [WordW-1:0] RegDescAlign = WordW'(12'h158 >> 2);

  // frame blocks at 0x200 + 0x20 * f
  localparam logic [3:0] FrameBlockPage = 4'h2;
  localparam logic [2:0] FrameGain = 3'd0;
  localparam logic [2:0] FrameBlack01 = 3'd1;
  localparam logic [2:0] FrameBlack23 = 3'd2;
  localparam logic [2:0] FrameReserved = 3'd3;

  // curve bank b at 0x800 + 0x400 * b, 129 words each
  localparam int unsigned CurveRegionBit = 9;
  localparam int unsigned CurveBankBit = 8;
  localparam int unsigned CurveWordW = 8;
  localparam logic [CurveWordW-1:0] CurveWords = CurveWordW'(129);

  localparam int unsigned CtrlPush = 0;
  localparam int unsigned CtrlAbort = 1;

  localparam logic [3:0] CodeQueueFull = 4'd1;
  localparam logic [3:0] CodeHalted = 4'd2;
  localparam logic [2:0] QueueFull = 3'(QUEUE_DEPTH);

  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqIngestDone = 1;
  localparam int unsigned IrqFrameError = 2;
  localparam int unsigned IrqSequenceError = 3;
  localparam int unsigned IrqAxiError = 4;
  localparam int unsigned IrqAborted = 5;
  localparam int unsigned IrqPushRefused = 6;
  localparam int unsigned IrqProtocolError = 7;
  localparam int unsigned IrqFrameDropped = 8;

  // apb
  logic                          setup;
  logic                          access;
  logic         [     WordW-1:0] word;
  logic                          address_valid;
  logic                          strobe_error;
  logic                          push_write;
  logic                          push_wait_q;
  logic                          pready_q;
  logic                          pslverr_q;
  logic         [APB_DATA_W-1:0] prdata_q;
  logic         [APB_DATA_W-1:0] read_data;
  logic                          write_apply;
  logic         [APB_DATA_W-1:0] wdata;
  logic                          curve_region;
  logic                          curve_word_valid;
  logic                          curve_refused;
  logic                          curve_read;
  logic                          curve_read_q;
  logic                          write_accept;
  logic                          abort_write_q;
  logic         [      IrqW-1:0] irq_clear_write_q;

  // registers
  logic                          staging_write;
  logic                          staging_clk;
  tcn_desc_t                     staging_q;
  logic         [      IrqW-1:0] irq_status_q;
  logic         [      IrqW-1:0] irq_status_next;
  logic         [      IrqW-1:0] irq_enable_q;
  logic         [      IrqW-1:0] irq_set;
  logic         [      IrqW-1:0] irq_clear;
  logic                          irq_q;
  logic                          halt_start;
  logic                          job_done;
  logic                          push_result_valid;
  logic         [           3:0] push_result_code;
  logic         [           3:0] push_result_q;
  logic         [          31:0] jobs_done_q;
  logic         [          31:0] frames_dropped_q;
  logic         [          31:0] seq_errors_q;
  logic         [          31:0] axi_errors_q;
  logic         [          31:0] proto_errors_q;
  logic         [          31:0] frame_errors_q;
  logic         [  JOB_ID_W-1:0] last_done_id_q;
  logic                          last_done_frame_error_q;
  logic                          last_done_sequence_error_q;
  logic         [  JOB_ID_W-1:0] last_ingested_q;

  logic                          record_event;
  logic                          record_clk;

  // error capture
  logic                          error_valid_q;
  tcn_axi_err_t                  error_q;
  logic         [  JOB_ID_W-1:0] error_job_id_q;
  logic                          error_clear;
  logic                          error_capture;

  // byte lanes of the address are ignored
  logic                          unused_byte_address;
  assign unused_byte_address = ^s_apb_paddr_i[1:0];

  assign setup = s_apb_psel_i && !s_apb_penable_i;
  assign access = s_apb_psel_i && s_apb_penable_i;
  assign word = s_apb_paddr_i[APB_ADDR_W-1:2];
  assign wdata = s_apb_pwdata_i;
  assign strobe_error = s_apb_pwrite_i && (s_apb_pstrb_i != 4'hF);
  assign push_write = s_apb_pwrite_i && (word == RegCtrl) && wdata[CtrlPush] && !strobe_error;
  assign write_apply = access && pready_q && s_apb_pwrite_i && !pslverr_q;

  // curve banks
  assign curve_region = word[CurveRegionBit];
  assign curve_word_valid = word[CurveWordW-1:0] < CurveWords;
  assign curve_refused = s_apb_pwrite_i && curve_region && curve_busy_i[word[CurveBankBit]];

  assign curve_read = setup && !s_apb_pwrite_i && curve_region && curve_word_valid;

  // apb handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_wait_q <= 1'b0;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
    end else if (access && pready_q) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else if (push_wait_q && push_result_valid) begin
      push_wait_q <= 1'b0;
      pready_q    <= 1'b1;
      pslverr_q   <= (push_result_code != '0);
    end else if (setup && push_write) begin
      push_wait_q <= 1'b1;
    end else if (setup) begin
      pready_q  <= 1'b1;
      pslverr_q <= !address_valid || strobe_error || curve_refused;
    end
  end

  assign push_request_o = setup && push_write;

  // Writes that reach the queue are decoded in the setup phase and applied from flops in the
  // access phase that completes them, so that the queue sees no APB input. Address and data
  // are held for the whole transfer, so this matches the write of the access phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_write_q     <= 1'b0;
      irq_clear_write_q <= '0;
    end else if (setup) begin
      abort_write_q     <= s_apb_pwrite_i && (word == RegCtrl) && wdata[CtrlAbort];
      irq_clear_write_q <= (s_apb_pwrite_i && (word == RegIrqStatus)) ? wdata[IrqW-1:0] : '0;
    end
  end

  assign write_accept    = pready_q && !pslverr_q;
  assign abort_request_o = write_accept && abort_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q <= '0;
    end else if (setup && !s_apb_pwrite_i) begin
      prdata_q <= address_valid ? read_data : '0;
    end
  end

  // bank words are read in the output writer, and the block top selects them for the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      curve_read_q <= 1'b0;
    end else if (setup && !s_apb_pwrite_i) begin
      curve_read_q <= curve_read;
    end
  end

  assign s_apb_prdata_o     = prdata_q;
  assign s_apb_curve_read_o = curve_read_q;
  assign s_apb_pready_o     = pready_q;
  assign s_apb_pslverr_o    = pslverr_q;

  // read mux and decode
  always_comb begin
    logic [2:0] frame;
    logic [2:0] field;

    frame = word[5:3];
    field = word[2:0];
    address_valid = 1'b1;
    read_data = '0;

    if (curve_region) begin
      address_valid = curve_word_valid;
    end else if (word[WordW-1:6] == FrameBlockPage) begin
      case (field)
        FrameGain: begin
          read_data[11:0]  = staging_q.frame[frame].gain;
          read_data[18:16] = staging_q.frame[frame].exp_index;
        end
        FrameBlack01: begin
          read_data[11:0]  = staging_q.frame[frame].black[0];
          read_data[27:16] = staging_q.frame[frame].black[1];
        end
        FrameBlack23: begin
          read_data[11:0]  = staging_q.frame[frame].black[2];
          read_data[27:16] = staging_q.frame[frame].black[3];
        end
        FrameReserved: begin
          read_data = '0;
        end
        default: begin
          read_data[15:0]  = staging_q.frame[frame].noise_a[field[1:0]];
          read_data[31:16] = staging_q.frame[frame].noise_b[field[1:0]];
        end
      endcase
    end else begin
      case (word)
        RegId:              read_data = IdValue;
        RegVersion:         read_data = VersionValue;
        RegCtrl:            read_data = '0;
        RegStatus: begin
          read_data[2:0] = queue_count_i;
          read_data[4]   = ingest_busy_i && !in_jc_last_i;
          read_data[5]   = merge_busy_i;
          read_data[6]   = halted_i;
          read_data[7]   = draining_i;
        end
        RegIrqStatus:       read_data[IrqW-1:0] = irq_status_q;
        RegIrqEnable:       read_data[IrqW-1:0] = irq_enable_q;
        RegPushResult:      read_data[3:0] = push_result_q;
        RegJobsDone:        read_data = jobs_done_q;
        RegLastDone: begin
          read_data[15:0] = last_done_id_q;
          read_data[16]   = last_done_frame_error_q;
          read_data[17]   = last_done_sequence_error_q;
        end
        RegFramesDropped:   read_data = frames_dropped_q;
        RegSeqErrors:       read_data = seq_errors_q;
        RegAxiErrors:       read_data = axi_errors_q;
        RegErrInfo: begin
          read_data[0]     = error_valid_q;
          read_data[1]     = error_q.write;
          read_data[3:2]   = error_q.resp;
          read_data[5:4]   = error_q.tag;
          read_data[10:8]  = error_q.client;
          read_data[31:16] = error_job_id_q;
        end
        RegErrAddrLo:       read_data = error_q.addr[31:0];
        RegErrAddrHi:       read_data[7:0] = error_q.addr[39:32];
        RegProtoErrors:     read_data = proto_errors_q;
        RegLastIngested:    read_data[15:0] = last_ingested_q;
        RegFrameErrors:     read_data = frame_errors_q;
        RegDescCtrl: begin
          read_data[1:0]   = staging_q.mode;
          read_data[7:4]   = staging_q.frames;
          read_data[10:8]  = staging_q.ref_index;
          read_data[13:12] = staging_q.bayer;
          read_data[16]    = staging_q.en.align;
          read_data[17]    = staging_q.en.pyramid;
          read_data[18]    = staging_q.en.defect;
          read_data[19]    = staging_q.en.denoise;
          read_data[20]    = staging_q.en.curve;
          read_data[21]    = staging_q.en.stats;
          read_data[22]    = staging_q.en.exp_match;
          read_data[23]    = staging_q.en.curve_bank;
        end
        RegDescSize: begin
          read_data[13:0]  = staging_q.width;
          read_data[28:16] = staging_q.height;
        end
        RegDescJobId:       read_data[15:0] = staging_q.job_id;
        RegDescMerge: begin
          read_data[7:0]   = staging_q.k;
          read_data[27:16] = staging_q.pedestal;
        end
        RegDescLevels: begin
          read_data[11:0]  = staging_q.clip;
          read_data[31:16] = staging_q.ceiling;
        end
        RegDescDefect:      read_data[11:0] = staging_q.defect_threshold;
        RegDescTimeout:     read_data[23:0] = staging_q.line_timeout;
        RegDescDenoise:     read_data[7:0] = staging_q.denoise_h;
        RegDescStrength0:   read_data = staging_q.denoise_strength[3:0];
        RegDescStrength1:   read_data = staging_q.denoise_strength[7:4];
        RegDescStrength2:   read_data = staging_q.denoise_strength[11:8];
        RegDescStrength3:   read_data = staging_q.denoise_strength[15:12];
        RegDescInBaseLo:    read_data = staging_q.in_base[31:0];
        RegDescInBaseHi:    read_data[7:0] = staging_q.in_base[39:32];
        RegDescFramePitch:  read_data = staging_q.frame_pitch;
        RegDescOutBaseLo:   read_data = staging_q.out_base[31:0];
        RegDescOutBaseHi:   read_data[7:0] = staging_q.out_base[39:32];
        RegDescOutStride:   read_data[23:0] = staging_q.out_stride;
        RegDescStatsBaseLo: read_data = staging_q.stats_base[31:0];
        RegDescStatsBaseHi: read_data[7:0] = staging_q.stats_base[39:32];
        RegDescAlign:       read_data[15:0] = staging_q.align_margin;
        default:            address_valid = 1'b0;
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
      if (word[WordW-1:6] == FrameBlockPage) begin
        case (word[2:0])
          FrameGain: begin
            staging_q.frame[word[5:3]].gain      <= wdata[11:0];
            staging_q.frame[word[5:3]].exp_index <= wdata[18:16];
          end
          FrameBlack01: begin
            staging_q.frame[word[5:3]].black[0] <= wdata[11:0];
            staging_q.frame[word[5:3]].black[1] <= wdata[27:16];
          end
          FrameBlack23: begin
            staging_q.frame[word[5:3]].black[2] <= wdata[11:0];
            staging_q.frame[word[5:3]].black[3] <= wdata[27:16];
          end
          FrameReserved: begin
          end
          default: begin
            staging_q.frame[word[5:3]].noise_a[word[1:0]] <= wdata[15:0];
            staging_q.frame[word[5:3]].noise_b[word[1:0]] <= wdata[31:16];
          end
        endcase
      end else begin
        case (word)
          RegDescCtrl: begin
            staging_q.mode          <= tcn_mode_e'(wdata[1:0]);
            staging_q.frames        <= wdata[7:4];
            staging_q.ref_index     <= wdata[10:8];
            staging_q.bayer         <= wdata[13:12];
            staging_q.en.align      <= wdata[16];
            staging_q.en.pyramid    <= wdata[17];
            staging_q.en.defect     <= wdata[18];
            staging_q.en.denoise    <= wdata[19];
            staging_q.en.curve      <= wdata[20];
            staging_q.en.stats      <= wdata[21];
            staging_q.en.exp_match  <= wdata[22];
            staging_q.en.curve_bank <= wdata[23];
          end
          RegDescSize: begin
            staging_q.width  <= wdata[13:0];
            staging_q.height <= wdata[28:16];
          end
          RegDescJobId:       staging_q.job_id <= wdata[15:0];
          RegDescMerge: begin
            staging_q.k        <= wdata[7:0];
            staging_q.pedestal <= wdata[27:16];
          end
          RegDescLevels: begin
            staging_q.clip    <= wdata[11:0];
            staging_q.ceiling <= wdata[31:16];
          end
          RegDescDefect:      staging_q.defect_threshold <= wdata[11:0];
          RegDescTimeout:     staging_q.line_timeout <= wdata[23:0];
          RegDescDenoise:     staging_q.denoise_h <= wdata[7:0];
          RegDescStrength0:   staging_q.denoise_strength[3:0] <= wdata;
          RegDescStrength1:   staging_q.denoise_strength[7:4] <= wdata;
          RegDescStrength2:   staging_q.denoise_strength[11:8] <= wdata;
          RegDescStrength3:   staging_q.denoise_strength[15:12] <= wdata;
          RegDescInBaseLo:    staging_q.in_base[31:0] <= wdata;
          RegDescInBaseHi:    staging_q.in_base[39:32] <= wdata[7:0];
          RegDescFramePitch:  staging_q.frame_pitch <= wdata;
          RegDescOutBaseLo:   staging_q.out_base[31:0] <= wdata;
          RegDescOutBaseHi:   staging_q.out_base[39:32] <= wdata[7:0];
          RegDescOutStride:   staging_q.out_stride <= wdata[23:0];
          RegDescStatsBaseLo: staging_q.stats_base[31:0] <= wdata;
          RegDescStatsBaseHi: staging_q.stats_base[39:32] <= wdata[7:0];
          RegDescAlign:       staging_q.align_margin <= wdata[15:0];
          default: begin
          end
        endcase
      end
    end
  end

  assign staging_o = staging_q;

  // interrupt causes
  always_comb begin
    irq_set                   = '0;
    irq_set[IrqJobDone]       = job_done;
    irq_set[IrqIngestDone]    = ingest_done_i;
    irq_set[IrqFrameError]    = in_events_i.frame_error;
    irq_set[IrqSequenceError] = in_events_i.sequence_error;
    irq_set[IrqAxiError]      = halt_done_i && halt_error_i;
    irq_set[IrqAborted]       = halt_done_i && !halt_error_i;
    irq_set[IrqPushRefused]   = push_result_valid && (push_result_code != '0);
    irq_set[IrqProtocolError] = read_proto_error_i || write_proto_error_i;
    irq_set[IrqFrameDropped]  = in_events_i.frame_dropped;
  end

  assign irq_clear = write_accept ? irq_clear_write_q : '0;

  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if ((irq_set != '0) || (irq_clear != '0)) begin
      irq_status_q <= irq_status_next;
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

  // Causes raised in this cycle are left out, because the queue reads them only outside the
  // flush cycle that raises them.
  assign irq_pending_o = irq_status_q & ~irq_clear;

  // The queue takes the same push decision for its entry. It is repeated here from the same
  // flops and inputs, so that the access completes without a path through the queue.
  assign halt_start = !halted_i && (read_error_valid_i || write_error_valid_i || abort_request_o);

  // the queue completes its merging job in the same cycle
  assign job_done = ow_jc_done_i && merge_busy_i && !halted_i;

  always_comb begin
    push_result_code = check_code_i;
    if (queue_count_i == QueueFull) begin
      push_result_code = CodeQueueFull;
    end else if (halted_i || halt_start) begin
      push_result_code = CodeHalted;
    end
  end

  assign push_result_valid = check_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_result_q <= '0;
    end else if (push_result_valid) begin
      push_result_q <= push_result_code;
    end
  end

  // counters, completion records and the captured error, clocked only on their events
  assign record_event = job_done || ingest_done_i || in_events_i.frame_dropped
                        || in_events_i.sequence_error || in_events_i.frame_error
                        || read_error_valid_i || write_error_valid_i
                        || read_proto_error_i || write_proto_error_i || error_clear;

  tcn_clock_gate u_record_gate (
      .clk_i    (clk_i),
      .en_i     (record_event),
      .test_en_i(1'b0),
      .clk_o    (record_clk)
  );

  always_ff @(posedge record_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_done_q      <= '0;
      frames_dropped_q <= '0;
      seq_errors_q     <= '0;
      frame_errors_q   <= '0;
    end else begin
      if (job_done) begin
        jobs_done_q <= jobs_done_q + 1'b1;
      end
      if (in_events_i.frame_dropped) begin
        frames_dropped_q <= frames_dropped_q + 1'b1;
      end
      if (in_events_i.sequence_error) begin
        seq_errors_q <= seq_errors_q + 1'b1;
      end
      if (in_events_i.frame_error) begin
        frame_errors_q <= frame_errors_q + 1'b1;
      end
    end
  end

  always_ff @(posedge record_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_errors_q   <= '0;
      proto_errors_q <= '0;
    end else begin
      if (read_error_valid_i || write_error_valid_i) begin
        axi_errors_q <= axi_errors_q + 32'(read_error_valid_i) + 32'(write_error_valid_i);
      end
      if (read_proto_error_i || write_proto_error_i) begin
        proto_errors_q <= proto_errors_q + 32'(read_proto_error_i) + 32'(write_proto_error_i);
      end
    end
  end

  // completion records
  always_ff @(posedge record_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_done_id_q             <= '0;
      last_done_frame_error_q    <= 1'b0;
      last_done_sequence_error_q <= 1'b0;
    end else if (job_done) begin
      last_done_id_q             <= job_done_id_i;
      last_done_frame_error_q    <= job_done_frame_error_i;
      last_done_sequence_error_q <= job_done_sequence_error_i;
    end
  end

  always_ff @(posedge record_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ingested_q <= '0;
    end else if (ingest_done_i) begin
      last_ingested_q <= ingest_done_id_i;
    end
  end

  // first bus error, read side wins a tie
  assign error_clear = irq_clear[IrqAxiError] && !irq_set[IrqAxiError];
  assign error_capture = (!error_valid_q || error_clear)
                         && (read_error_valid_i || write_error_valid_i);

  always_ff @(posedge record_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q  <= 1'b0;
      error_q        <= '0;
      error_job_id_q <= '0;
    end else if (error_capture) begin
      error_valid_q  <= 1'b1;
      error_q        <= read_error_valid_i ? read_error_i : write_error_i;
      error_job_id_q <= read_error_valid_i ? read_error_job_id_i : write_error_job_id_i;
    end else if (error_clear) begin
      error_valid_q  <= 1'b0;
      error_q        <= '0;
      error_job_id_q <= '0;
    end
  end

endmodule
