module tb_ltm_ctrl;

  import tcn_pkg::*;
  import tcn_ltm_pkg::*;

  localparam int unsigned Watchdog = 2000000;
  localparam int unsigned FenceBound = 8;
  localparam int unsigned FlushBound = 8;
  localparam int unsigned CauseBound = 64;
  localparam int unsigned MaxPushWait = 16;
  localparam int unsigned Units = 5;

  // register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrPushResult = 12'h018;
  localparam logic [11:0] AddrJobsDone = 12'h01C;
  localparam logic [11:0] AddrLastDone = 12'h020;
  localparam logic [11:0] AddrAxiErrors = 12'h02C;
  localparam logic [11:0] AddrErrInfo = 12'h030;
  localparam logic [11:0] AddrErrAddrLo = 12'h034;
  localparam logic [11:0] AddrErrAddrHi = 12'h038;
  localparam logic [11:0] AddrProtoErrors = 12'h03C;
  localparam logic [11:0] AddrDescCtrl = 12'h100;
  localparam logic [11:0] AddrDescSize = 12'h104;
  localparam logic [11:0] AddrDescJobId = 12'h108;
  localparam logic [11:0] AddrDescInPedestal = 12'h10C;
  localparam logic [11:0] AddrDescInClip = 12'h110;
  localparam logic [11:0] AddrDescOut = 12'h114;
  localparam logic [11:0] AddrDescWeight0 = 12'h118;
  localparam logic [11:0] AddrDescWeight1 = 12'h11C;
  localparam logic [11:0] AddrDescGainLimits = 12'h120;
  localparam logic [11:0] AddrDescHist = 12'h124;
  localparam logic [11:0] AddrDescInBase = 12'h130;
  localparam logic [11:0] AddrDescInStride = 12'h138;
  localparam logic [11:0] AddrDescOutBase = 12'h140;
  localparam logic [11:0] AddrDescOutStride = 12'h148;
  localparam logic [11:0] AddrDescLevelBase = 12'h150;
  localparam logic [11:0] AddrDescEBase = 12'h158;
  localparam logic [11:0] AddrDescGainInBase = 12'h160;
  localparam logic [11:0] AddrDescGainOutBase = 12'h168;
  localparam logic [11:0] AddrDescHistBase = 12'h170;

  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqAxiError = 1;
  localparam int unsigned IrqAborted = 2;
  localparam int unsigned IrqPushRefused = 3;
  localparam int unsigned IrqProtocolError = 4;

  // units in done order
  localparam int unsigned UnitRd = 0;
  localparam int unsigned UnitLuma = 1;
  localparam int unsigned UnitPyramid = 2;
  localparam int unsigned UnitRecon = 3;
  localparam int unsigned UnitApply = 4;

  typedef struct {
    bit fused;
    int levels;
    int bayer;
    bit in_16;
    bit out_14;
    bit gain_in;
    bit hist;
    bit bank;
    int width;
    int height;
    int job_id;
    int in_pedestal;
    int in_clip;
    int out_pedestal;
    int out_shift;
    int weight_r;
    int weight_gr;
    int weight_gb;
    int weight_b;
    int gain_min;
    int gain_max;
    int hist_low;
    int hist_shift;
    longint unsigned in_base;
    longint unsigned in_stride;
    longint unsigned out_base;
    longint unsigned out_stride;
    longint unsigned level_base;
    longint unsigned e_base;
    longint unsigned gain_in_base;
    longint unsigned gain_out_base;
    longint unsigned hist_base;
  } desc_m_t;

  // plane geometry of the model, level 0 the quad grid
  typedef struct {
    longint unsigned width[6];
    longint unsigned height[6];
    longint unsigned g_stride[6];
    longint unsigned e_stride[6];
    longint unsigned g_offset[7];
    longint unsigned e_offset[7];
  } geom_t;

  typedef struct {
    logic [11:0] address;
    logic [31:0] mask;
  } field_t;

  typedef struct {
    bit write;
    logic [11:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
  } apb_request_t;

  typedef struct {
    tcn_ltm_pass_e kind;
    int level;
    bit gain_in;
    bit hist;
    bit last;
    tcn_ltm_rd_stream_t rd[3];
  } pass_m_t;

  logic                              clk;
  logic                              rst_n;
  longint unsigned                   cycle;
  int unsigned                       seed;
  int                                errors;

  // dut ports
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic             [APB_ADDR_W-1:0] paddr;
  logic             [APB_DATA_W-1:0] pwdata;
  logic             [           3:0] pstrb;
  logic             [           2:0] pprot;
  logic             [APB_DATA_W-1:0] prdata;
  logic                              pready;
  logic                              pslverr;
  logic                              irq;
  tcn_ltm_job_t                      job;
  tcn_ltm_curves_t                   curves;
  logic                              pass_start;
  tcn_ltm_pass_t                     pass;
  logic                              halt;
  logic                              flush;
  logic             [     Units-1:0] done;
  logic                              rd_idle;
  logic                              wr_idle;
  logic                              rd_err_valid;
  tcn_ltm_axi_err_t                  rd_err;
  logic                              rd_proto_err;
  logic                              proto_race;
  bit                                proto_on_clear;
  logic                              wr_err_valid;
  tcn_ltm_axi_err_t                  wr_err;
  logic                              wr_proto_err;

  tcn_ltm_ctrl u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_apb_psel_i   (psel),
      .s_apb_penable_i(penable),
      .s_apb_pwrite_i (pwrite),
      .s_apb_paddr_i  (paddr),
      .s_apb_pwdata_i (pwdata),
      .s_apb_pstrb_i  (pstrb),
      .s_apb_pprot_i  (pprot),
      .s_apb_prdata_o (prdata),
      .s_apb_pready_o (pready),
      .s_apb_pslverr_o(pslverr),
      .irq_o          (irq),
      .job_o          (job),
      .curves_o       (curves),
      .pass_start_o   (pass_start),
      .pass_o         (pass),
      .halt_o         (halt),
      .flush_o        (flush),
      .rd_done_i      (done[UnitRd]),
      .rd_idle_i      (rd_idle),
      .luma_done_i    (done[UnitLuma]),
      .pyramid_done_i (done[UnitPyramid]),
      .recon_done_i   (done[UnitRecon]),
      .apply_done_i   (done[UnitApply]),
      .wr_idle_i      (wr_idle),
      .rd_err_valid_i (rd_err_valid),
      .rd_err_i       (rd_err),
      .rd_proto_err_i (rd_proto_err || proto_race),
      .wr_err_valid_i (wr_err_valid),
      .wr_err_i       (wr_err),
      .wr_proto_err_i (wr_proto_err)
  );

  tcn_tb_apb_host u_apb (
      .clk_i          (clk),
      .s_apb_psel_o   (psel),
      .s_apb_penable_o(penable),
      .s_apb_pwrite_o (pwrite),
      .s_apb_paddr_o  (paddr),
      .s_apb_pwdata_o (pwdata),
      .s_apb_pstrb_o  (pstrb),
      .s_apb_pprot_o  (pprot),
      .s_apb_prdata_i (prdata),
      .s_apb_pready_i (pready),
      .s_apb_pslverr_i(pslverr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) begin
      $display("[%0d] ERROR: %s", cycle, message);
    end
  endfunction

  // model of the spec

  function automatic longint unsigned roundup16(longint unsigned bytes);
    return ((bytes + 15) / 16) * 16;
  endfunction

  function automatic geom_t geometry(desc_m_t d);
    geom_t g;
    g.width[0]  = d.width / 2;
    g.height[0] = d.height / 2;
    for (int k = 1; k <= 5; k++) begin
      g.width[k]  = (g.width[k-1] + 1) / 2;
      g.height[k] = (g.height[k-1] + 1) / 2;
    end
    for (int k = 0; k <= 5; k++) begin
      g.g_stride[k] = roundup16(2 * g.width[k]);
      g.e_stride[k] = roundup16(4 * g.width[k]);
    end
    g.g_offset[1] = 0;
    for (int k = 1; k <= 5; k++) g.g_offset[k+1] = g.g_offset[k] + g.g_stride[k] * g.height[k];
    g.e_offset[2] = 0;
    for (int k = 2; k <= 5; k++) g.e_offset[k+1] = g.e_offset[k] + g.e_stride[k] * g.height[k];
    return g;
  endfunction

  function automatic tcn_ltm_rd_stream_t stream(longint unsigned base, longint unsigned stride,
                                                longint unsigned row_bytes, longint unsigned rows,
                                                bit chunked);
    tcn_ltm_rd_stream_t s;
    s           = '0;
    s.enable    = 1'b1;
    s.chunked   = chunked;
    s.base      = AXI_ADDR_W'(base);
    s.stride    = STRIDE_W'(stride);
    s.row_bytes = 16'(row_bytes);
    s.rows      = LTM_HEIGHT_W'(rows);
    return s;
  endfunction

  function automatic void expected_passes(desc_m_t d, ref pass_m_t passes[$]);
    geom_t g;
    pass_m_t p;
    tcn_ltm_rd_stream_t raw;
    tcn_ltm_rd_stream_t none;

    g = geometry(d);
    none = '0;
    raw = stream(d.in_base, d.in_stride, d.width * (d.in_16 ? 2 : 4), d.height, 1'b1);
    passes.delete();

    p.level = 0;
    p.last = 0;
    p.kind = d.fused ? PASS_FUSED : PASS_PYRAMID;
    p.gain_in = d.fused && d.gain_in;
    p.hist = d.hist;
    p.rd[0] = raw;
    p.rd[1] = none;
    p.rd[2] = none;
    if (d.fused && d.gain_in) begin
      p.rd[1] =
          stream(d.gain_in_base, roundup16(4 * g.width[1]), 4 * g.width[1], g.height[1], 1'b0);
    end
    passes.push_back(p);

    for (int k = d.levels - 1; k >= 1; k--) begin
      p.kind = PASS_RECON;
      p.level = k;
      p.gain_in = 0;
      p.hist = 0;
      p.last = d.fused && (k == 1);
      p.rd[0] =
          stream(d.level_base + g.g_offset[k], g.g_stride[k], 2 * g.width[k], g.height[k], 1'b0);
      p.rd[1] = stream(d.level_base + g.g_offset[k+1], g.g_stride[k+1], 2 * g.width[k+1],
                       g.height[k+1], 1'b0);
      p.rd[2] = none;
      if (k + 1 < d.levels) begin
        p.rd[2] = stream(d.e_base + g.e_offset[k+1], g.e_stride[k+1], 4 * g.width[k+1],
                         g.height[k+1], 1'b0);
      end
      passes.push_back(p);
    end

    if (!d.fused) begin
      p.kind = PASS_APPLY;
      p.level = 0;
      p.gain_in = 1;
      p.hist = 0;
      p.last = 1;
      p.rd[0] = raw;
      p.rd[1] =
          stream(d.gain_out_base, roundup16(4 * g.width[1]), 4 * g.width[1], g.height[1], 1'b0);
      p.rd[2] = none;
      passes.push_back(p);
    end
  endfunction

  function automatic logic [Units-1:0] participants(tcn_ltm_pass_e kind);
    logic [Units-1:0] members;
    members = '0;
    members[UnitRd] = 1'b1;
    case (kind)
      PASS_PYRAMID: begin
        members[UnitLuma] = 1'b1;
        members[UnitPyramid] = 1'b1;
      end
      PASS_RECON: members[UnitRecon] = 1'b1;
      PASS_APPLY: begin
        members[UnitLuma]  = 1'b1;
        members[UnitApply] = 1'b1;
      end
      default: begin
        members[UnitLuma] = 1'b1;
        members[UnitPyramid] = 1'b1;
        members[UnitApply] = 1'b1;
      end
    endcase
    return members;
  endfunction

  function automatic tcn_ltm_desc_t packed_desc(desc_m_t d);
    tcn_ltm_desc_t r;
    r                 = '0;
    r.ctrl.seq        = d.fused ? SEQ_FUSED : SEQ_THREE_PASS;
    r.ctrl.levels     = LEVEL_W'(d.levels);
    r.ctrl.bayer      = 2'(d.bayer);
    r.ctrl.in_16      = d.in_16;
    r.ctrl.out_14     = d.out_14;
    r.ctrl.gain_in    = d.gain_in;
    r.ctrl.hist       = d.hist;
    r.ctrl.curve_bank = d.bank;
    r.job_id          = 16'(d.job_id);
    r.width           = 14'(d.width);
    r.height          = 13'(d.height);
    r.in_pedestal     = 20'(d.in_pedestal);
    r.in_clip         = 20'(d.in_clip);
    r.out_pedestal    = 14'(d.out_pedestal);
    r.out_shift       = 5'(d.out_shift);
    r.weight[0]       = 9'(d.weight_r);
    r.weight[1]       = 9'(d.weight_gr);
    r.weight[2]       = 9'(d.weight_gb);
    r.weight[3]       = 9'(d.weight_b);
    r.gain_min        = 16'(d.gain_min);
    r.gain_max        = 16'(d.gain_max);
    r.hist_low        = 16'(d.hist_low);
    r.hist_shift      = 4'(d.hist_shift);
    r.in_base         = 40'(d.in_base);
    r.in_stride       = 24'(d.in_stride);
    r.out_base        = 40'(d.out_base);
    r.out_stride      = 24'(d.out_stride);
    r.level_base      = 40'(d.level_base);
    r.e_base          = 40'(d.e_base);
    r.gain_in_base    = 40'(d.gain_in_base);
    r.gain_out_base   = 40'(d.gain_out_base);
    r.hist_base       = 40'(d.hist_base);
    return r;
  endfunction

  function automatic longint unsigned random_base();
    longint unsigned value;
    value = {$urandom, $urandom};
    return value & 64'hFF_FFFF_FFF0;
  endfunction

  function automatic desc_m_t random_desc(int width, int height, int levels, bit fused);
    desc_m_t d;
    int gain_a;
    int gain_b;
    d.fused         = fused;
    d.levels        = levels;
    d.bayer         = $urandom_range(3);
    d.in_16         = $urandom_range(1);
    d.out_14        = $urandom_range(1);
    d.gain_in       = $urandom_range(1);
    d.hist          = $urandom_range(1);
    d.bank          = $urandom_range(1);
    d.width         = width;
    d.height        = height;
    d.job_id        = $urandom_range(16'hFFFF);
    d.in_pedestal   = $urandom_range(20'hFFFFF);
    d.in_clip       = $urandom_range(20'hFFFFF);
    d.out_pedestal  = d.out_14 ? $urandom_range(16383) : $urandom_range(4095);
    d.out_shift     = $urandom_range(31);
    d.weight_r      = $urandom_range(256);
    d.weight_gr     = $urandom_range(256);
    d.weight_gb     = $urandom_range(256);
    d.weight_b      = $urandom_range(256);
    gain_a          = int'($urandom_range(65535)) - 32768;
    gain_b          = int'($urandom_range(65535)) - 32768;
    d.gain_min      = (gain_a < gain_b ? gain_a : gain_b) & 16'hFFFF;
    d.gain_max      = (gain_a < gain_b ? gain_b : gain_a) & 16'hFFFF;
    d.hist_low      = $urandom_range(16'hFFFF);
    d.hist_shift    = $urandom_range(15);
    d.in_base       = random_base();
    d.in_stride     = roundup16(width * (d.in_16 ? 2 : 4)) + 16 * $urandom_range(3);
    d.out_base      = random_base();
    d.out_stride    = roundup16(width * 2) + 16 * $urandom_range(3);
    d.level_base    = random_base();
    d.e_base        = random_base();
    d.gain_in_base  = random_base();
    d.gain_out_base = random_base();
    d.hist_base     = random_base();
    return d;
  endfunction

  // register access

  // one process runs every access, so the host's task is expanded once
  apb_request_t           apb_request;
  longint unsigned        apb_requested;
  longint unsigned        apb_served;
  logic            [31:0] apb_read_data;
  logic                   apb_error;
  int unsigned            apb_wait_states;

  initial begin : apb_server
    bit timed_out;
    apb_requested = 0;
    apb_served = 0;
    forever begin
      wait (apb_requested != apb_served);
      u_apb.transfer(apb_request.write, apb_request.address, apb_request.data, apb_request.strobe,
                     MaxPushWait + 4, apb_read_data, apb_error, timed_out);
      apb_wait_states = apb_wait_states;
      if (timed_out) fail($sformatf("apb access to 0x%03h timed out", apb_request.address));
      if (!(apb_request.write && (apb_request.address == AddrCtrl) && apb_request.data[0])
          && (apb_wait_states != 0)) begin
        fail($sformatf(
             "apb access to 0x%03h took %0d wait states", apb_request.address, apb_wait_states));
      end
      apb_served++;
    end
  end

  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output logic error);
    apb_request.write = write;
    apb_request.address = address;
    apb_request.data = data;
    apb_request.strobe = strobe;
    apb_requested++;
    wait (apb_served == apb_requested);
    read_data = apb_read_data;
    error = apb_error;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    logic [31:0] unused;
    logic error;
    apb(1'b1, address, data, 4'hF, unused, error);
    if (error != expect_error) begin
      fail($sformatf(
           "write 0x%08h to 0x%03h: pslverr %0b, expected %0b", data, address, error, expect_error
           ));
    end
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb(1'b0, address, '0, 4'h0, data, error);
    if (error) fail($sformatf("read of 0x%03h answered pslverr", address));
  endtask

  task automatic check_reg(input logic [11:0] address, input logic [31:0] expected,
                           input string what);
    logic [31:0] value;
    read_reg(address, value);
    if (value !== expected) begin
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, address, value, expected));
    end
  endtask

  task automatic write_desc(desc_m_t d);
    logic [31:0] words[27];
    words[0] = 32'(d.fused) | (32'(d.levels) << 1) | (32'(d.bayer) << 4) | (32'(d.in_16) << 6)
        | (32'(d.out_14) << 7) | (32'(d.gain_in) << 8) | (32'(d.hist) << 9) | (32'(d.bank) << 10);
    words[1] = 32'(d.width) | (32'(d.height) << 16);
    words[2] = 32'(d.job_id);
    words[3] = 32'(d.in_pedestal);
    words[4] = 32'(d.in_clip);
    words[5] = 32'(d.out_pedestal) | (32'(d.out_shift) << 16);
    words[6] = 32'(d.weight_r) | (32'(d.weight_gr) << 16);
    words[7] = 32'(d.weight_gb) | (32'(d.weight_b) << 16);
    words[8] = 32'(d.gain_min) | (32'(d.gain_max) << 16);
    words[9] = 32'(d.hist_low) | (32'(d.hist_shift) << 16);
    words[10] = '0;
    words[11] = '0;
    words[12] = d.in_base[31:0];
    words[13] = 32'(d.in_base[39:32]);
    words[14] = 32'(d.in_stride);
    words[15] = '0;
    words[16] = d.out_base[31:0];
    words[17] = 32'(d.out_base[39:32]);
    words[18] = 32'(d.out_stride);
    words[19] = '0;
    words[20] = d.level_base[31:0];
    words[21] = 32'(d.level_base[39:32]);
    words[22] = d.e_base[31:0];
    words[23] = 32'(d.e_base[39:32]);
    words[24] = d.gain_in_base[31:0];
    words[25] = 32'(d.gain_in_base[39:32]);
    words[26] = d.gain_out_base[31:0];
    for (int w = 0; w < 27; w++) begin
      // 0x128, 0x12C, 0x13C and 0x14C are not in the map
      if (!(w inside {10, 11, 15, 19})) write_reg(AddrDescCtrl + 12'(4 * w), words[w]);
    end
    write_reg(AddrDescGainOutBase + 4, 32'(d.gain_out_base[39:32]));
    write_reg(AddrDescHistBase, d.hist_base[31:0]);
    write_reg(AddrDescHistBase + 4, 32'(d.hist_base[39:32]));
  endtask

  // curve banks of the model
  logic [15:0] bank_base  [2][  BASE_POINTS];
  logic [15:0] bank_detail[2][DETAIL_CURVES] [DETAIL_POINTS];
  logic [ 7:0] bank_range [2][ RANGE_POINTS];

  function automatic tcn_ltm_curves_t expected_curves(bit bank);
    tcn_ltm_curves_t c;
    for (int i = 0; i < BASE_POINTS; i++) c.base[i] = bank_base[bank][i];
    for (int k = 0; k < DETAIL_CURVES; k++) begin
      for (int j = 0; j < DETAIL_POINTS; j++) c.detail[k][j] = bank_detail[bank][k][j];
    end
    for (int i = 0; i < RANGE_POINTS; i++) c.range[i] = bank_range[bank][i];
    return c;
  endfunction

  function automatic logic [11:0] base_addr(bit bank, int i);
    return 12'h800 + 12'h400 * bank + 12'(4 * i);
  endfunction

  function automatic logic [11:0] detail_addr(bit bank, int k, int j);
    return 12'h800 + 12'h400 * bank + 12'h100 + 12'(64 * (k - 1)) + 12'(4 * (j - 1));
  endfunction

  function automatic logic [11:0] range_addr(bit bank, int i);
    return 12'h800 + 12'h400 * bank + 12'h200 + 12'(4 * i);
  endfunction

  // jobs the model expects, in queue order
  desc_m_t                     expected_jobs    [    $];
  desc_m_t                     current_job;
  pass_m_t                     current_passes   [    $];
  int                          pass_index;
  longint unsigned             passes_seen;
  longint unsigned             jobs_started;
  bit                          fence_pending;
  bit                          fence_in_job;
  bit                          fence_open;
  logic                        halt_before;
  longint unsigned             fence_open_cycle;
  tcn_ltm_pass_t               last_pass;
  bit                          last_pass_valid;

  // unit stub: done pulses after a random delay, the write master busy until a random tail
  bit                          stub_hold;
  bit                          hold_armed;
  tcn_ltm_pass_e               hold_kind;
  int                          hold_level;
  bit                          stub_holding;
  int                          max_done_delay;
  int                          max_idle_tail;
  bit                          stray_dones;
  bit                          manual_idle;
  logic                        manual_rd_idle;
  logic                        manual_wr_idle;
  logic                        stub_wr_idle;
  logic            [Units-1:0] stub_done;
  logic            [Units-1:0] done_pulse;
  logic            [Units-1:0] forced_done;
  int unsigned                 done_countdown   [Units];
  logic            [Units-1:0] pending_units;
  logic            [Units-1:0] stray_units;
  int                          idle_countdown;
  bit                          idle_counting;
  longint unsigned             flush_count;
  longint unsigned             last_flush_cycle;
  longint unsigned             halt_rise_cycle;

  assign done = stub_done | forced_done;
  assign rd_idle = manual_idle ? manual_rd_idle : 1'b1;
  assign wr_idle = manual_idle ? manual_wr_idle : stub_wr_idle;

  function automatic void check_pass(pass_m_t expected, tcn_ltm_pass_t actual, string where);
    if (actual.kind != expected.kind) begin
      fail($sformatf("%s: kind %0d, expected %0d", where, actual.kind, expected.kind));
      return;
    end
    if ((expected.kind == PASS_RECON) && (actual.level != LEVEL_W'(expected.level))) begin
      fail($sformatf("%s: level %0d, expected %0d", where, actual.level, expected.level));
    end
    if (actual.gain_in != expected.gain_in)
      fail($sformatf("%s: gain_in %0b", where, actual.gain_in));
    if (actual.hist != expected.hist) fail($sformatf("%s: hist %0b", where, actual.hist));
    if (actual.last != expected.last) fail($sformatf("%s: last %0b", where, actual.last));
    for (int s = 0; s < 3; s++) begin
      if (!expected.rd[s].enable) begin
        if (actual.rd[s].enable) fail($sformatf("%s: stream %0d enabled", where, s));
      end else if (actual.rd[s] != expected.rd[s]) begin
        fail($sformatf(
             "%s: stream %0d base %h stride %0d bytes %0d rows %0d chunked %0b en %0b, expected base %h stride %0d bytes %0d rows %0d chunked %0b",
             where,
             s,
             actual.rd[s].base,
             actual.rd[s].stride,
             actual.rd[s].row_bytes,
             actual.rd[s].rows,
             actual.rd[s].chunked,
             actual.rd[s].enable,
             expected.rd[s].base,
             expected.rd[s].stride,
             expected.rd[s].row_bytes,
             expected.rd[s].rows,
             expected.rd[s].chunked
             ));
      end
    end
  endfunction

  function automatic void check_job(desc_m_t d);
    geom_t g;
    tcn_ltm_desc_t expected;
    g = geometry(d);
    expected = packed_desc(d);
    if (job.desc != expected) fail($sformatf("job %0d: shadow descriptor differs", d.job_id));
    for (int k = 0; k <= 5; k++) begin
      if (job.layout.width[k] != LTM_WIDTH_W'(g.width[k])) begin
        fail($sformatf(
             "job %0d: W(%0d) %0d, expected %0d", d.job_id, k, job.layout.width[k], g.width[k]));
      end
      if (job.layout.height[k] != LTM_HEIGHT_W'(g.height[k])) begin
        fail($sformatf(
             "job %0d: H(%0d) %0d, expected %0d", d.job_id, k, job.layout.height[k], g.height[k]));
      end
    end
    for (int k = 1; k <= 5; k++) begin
      if (job.layout.g_base[k] != AXI_ADDR_W'(d.level_base + g.g_offset[k])) begin
        fail($sformatf(
             "job %0d: G(%0d) base %h, expected %h",
             d.job_id,
             k,
             job.layout.g_base[k],
             AXI_ADDR_W'(d.level_base + g.g_offset[k])
             ));
      end
      if (job.layout.g_stride[k] != PLANE_STRIDE_W'(g.g_stride[k])) begin
        fail($sformatf(
             "job %0d: G(%0d) stride %0d, expected %0d",
             d.job_id,
             k,
             job.layout.g_stride[k],
             g.g_stride[k]
             ));
      end
      if (job.layout.e_stride[k] != PLANE_STRIDE_W'(g.e_stride[k])) begin
        fail($sformatf(
             "job %0d: E(%0d) stride %0d, expected %0d",
             d.job_id,
             k,
             job.layout.e_stride[k],
             g.e_stride[k]
             ));
      end
      if ((k >= 2) && (job.layout.e_base[k] != AXI_ADDR_W'(d.e_base + g.e_offset[k]))) begin
        fail($sformatf(
             "job %0d: E(%0d) base %h, expected %h",
             d.job_id,
             k,
             job.layout.e_base[k],
             AXI_ADDR_W'(d.e_base + g.e_offset[k])
             ));
      end
    end
    if (curves != expected_curves(d.bank)) begin
      fail($sformatf("job %0d: curves differ from bank %0d", d.job_id, d.bank));
    end
  endfunction

  // stub and monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      stub_done <= '0;
      stub_wr_idle <= 1'b1;
      pending_units = '0;
      idle_counting = 0;
      stub_holding = 0;
      pass_index = 0;
      fence_pending = 0;
      fence_open = 0;
      halt_before = 0;
      last_pass_valid = 0;
      for (int u = 0; u < Units; u++) done_countdown[u] = 0;
    end else begin
      done_pulse = '0;

      // pass settings hold between starts
      if (last_pass_valid && !pass_start && (pass != last_pass)) begin
        fail("pass settings changed outside a pass start");
      end
      last_pass = pass;
      last_pass_valid = 1;

      if (pass_start) begin
        passes_seen++;
        if (halt) fail("pass started during a halt");

        // fence of the previous pass
        if (fence_pending) begin
          if ((pending_units != '0) || !fence_open) begin
            fail($sformatf("pass started before its fence (units %b)", pending_units));
          end else if (fence_in_job && (cycle - fence_open_cycle > FenceBound)) begin
            fail($sformatf("pass started %0d cycles after its fence", cycle - fence_open_cycle));
          end
        end

        if (pass_index == 0) begin
          if (expected_jobs.size() == 0) begin
            fail("pass started with no job queued");
          end else begin
            current_job = expected_jobs.pop_front();
            expected_passes(current_job, current_passes);
            jobs_started++;
          end
        end
        if (pass_index < current_passes.size()) begin
          check_pass(current_passes[pass_index], pass, $sformatf(
                     "job %0d pass %0d", current_job.job_id, pass_index));
          check_job(current_job);
          fence_in_job = !current_passes[pass_index].last;
          pass_index   = current_passes[pass_index].last ? 0 : pass_index + 1;
        end else begin
          fail("more passes than the sequence has");
        end

        // answer in random order and delay
        pending_units = participants(pass.kind);
        for (int u = 0; u < Units; u++) begin
          done_countdown[u] = pending_units[u] ? 1 + $urandom_range(max_done_delay - 1) : 0;
        end
        stray_units = stray_dones ? ~pending_units & 5'($urandom) : '0;
        stub_wr_idle <= 1'b0;
        idle_counting = 0;
        fence_open = 0;
        fence_pending = 1;
        if (hold_armed && (pass.kind == hold_kind)
            && ((hold_kind != PASS_RECON) || (int'(pass.level) == hold_level))) begin
          hold_armed   = 0;
          stub_holding = 1;
        end
      end

      if (!stub_hold && !stub_holding) begin
        for (int u = 0; u < Units; u++) begin
          if (done_countdown[u] == 1) begin
            done_pulse[u] = 1'b1;
            pending_units[u] = 1'b0;
            done_countdown[u] = 0;
          end else if (done_countdown[u] > 1) begin
            done_countdown[u]--;
          end
        end
        if (stray_units != '0 && ($urandom_range(3) == 0)) begin
          done_pulse |= stray_units;
          stray_units = '0;
        end

        // the write master goes idle a random tail after the last done
        if (fence_pending && (pending_units == '0) && !fence_open) begin
          if (!idle_counting) begin
            idle_counting  = 1;
            idle_countdown = $urandom_range(max_idle_tail);
          end
          if (idle_countdown == 0) begin
            stub_wr_idle <= 1'b1;
            idle_counting = 0;
            fence_open = 1;
            fence_open_cycle = cycle + 1;
          end else begin
            stub_wr_idle <= 1'b0;
            idle_countdown--;
          end
        end else if (pending_units != '0) begin
          // the write master can look idle before the units are done
          stub_wr_idle <= 1'($urandom_range(1));
        end
      end

      stub_done <= done_pulse;

      if (flush) begin
        flush_count++;
        last_flush_cycle = cycle;
      end
      if (halt && !halt_before) halt_rise_cycle = cycle;
      halt_before = halt;
    end
  end

  // the model forgets the queue and the running pass at a halt
  task automatic model_halt();
    expected_jobs.delete();
    pass_index = 0;
    fence_pending = 0;
    pending_units = '0;
    idle_counting = 0;
    stub_holding = 0;
    hold_armed = 0;
    for (int u = 0; u < Units; u++) done_countdown[u] = 0;
  endtask

  task automatic push(desc_m_t d, input int expected_code);
    logic [31:0] status;
    logic [31:0] result;
    logic [31:0] unused;
    logic error;
    int count_before;

    write_desc(d);
    read_reg(AddrStatus, status);
    count_before = status[2:0];
    write_reg(AddrIrqStatus, 32'(1 << IrqPushRefused));

    // the job can start before the access ends, so the model hears of it first
    expected_jobs.push_back(d);
    apb(1'b1, AddrCtrl, 32'h1, 4'hF, unused, error);
    if (error) void'(expected_jobs.pop_back());
    if (apb_wait_states > MaxPushWait) begin
      fail($sformatf("push took %0d wait states", apb_wait_states));
    end
    if (error != (expected_code != 0)) begin
      fail($sformatf(
           "push of job %0d: pslverr %0b, expected code %0d", d.job_id, error, expected_code));
    end
    read_reg(AddrPushResult, result);
    if (result != 32'(expected_code)) begin
      fail($sformatf("push of job %0d: code %0d, expected %0d", d.job_id, result, expected_code));
    end
    read_reg(AddrIrqStatus, result);
    if (result[IrqPushRefused] != (expected_code != 0)) begin
      fail($sformatf("push of job %0d: PUSH_REFUSED %0b", d.job_id, result[IrqPushRefused]));
    end
    write_reg(AddrIrqStatus, 32'(1 << IrqPushRefused));
    if (expected_code != 0) begin
      read_reg(AddrStatus, status);
      if (32'(status[2:0]) > 32'(count_before)) fail("refused push changed the queue count");
    end
  endtask

  // keeps an accepted push from meeting a full queue
  task automatic wait_room();
    logic [31:0] status;
    read_reg(AddrStatus, status);
    while (status[2:0] >= 3) begin
      repeat (50) @(posedge clk);
      read_reg(AddrStatus, status);
    end
  endtask

  task automatic wait_idle(input int limit = 200000);
    logic [31:0] status;
    int waited;
    waited = 0;
    forever begin
      read_reg(AddrStatus, status);
      if ((status[2:0] == 0) && !status[4]) break;
      repeat (20) @(posedge clk);
      waited += 20;
      if (waited > limit) begin
        fail($sformatf("engine still busy, status 0x%08h", status));
        break;
      end
    end
    if (expected_jobs.size() != 0) fail($sformatf("%0d jobs never started", expected_jobs.size()));
    if (pass_index != 0) fail("job completed before its last pass");
  endtask

  task automatic wait_holding(input int limit = 100000);
    int waited;
    waited = 0;
    while (!stub_holding) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("stub never reached the pass it holds");
        break;
      end
    end
  endtask

  // tests

  task automatic check_reset_values();
    logic [31:0] value;
    logic error;
    check_reg(AddrId, 32'h5443_4E4C, "ID");
    check_reg(AddrVersion, 32'h0001_0000, "VERSION");
    check_reg(AddrCtrl, '0, "CTRL");
    check_reg(AddrStatus, '0, "STATUS");
    check_reg(AddrIrqStatus, '0, "IRQ_STATUS");
    check_reg(AddrIrqEnable, '0, "IRQ_ENABLE");
    check_reg(AddrPushResult, '0, "PUSH_RESULT");
    check_reg(AddrJobsDone, '0, "JOBS_DONE");
    check_reg(AddrLastDone, '0, "LAST_DONE");
    check_reg(AddrAxiErrors, '0, "AXI_ERRORS");
    check_reg(AddrErrInfo, '0, "ERR_INFO");
    check_reg(AddrErrAddrLo, '0, "ERR_ADDR_LO");
    check_reg(AddrErrAddrHi, '0, "ERR_ADDR_HI");
    check_reg(AddrProtoErrors, '0, "PROTO_ERRORS");
    for (logic [11:0] a = AddrDescCtrl; a <= AddrDescHistBase + 4; a += 4) begin
      apb(1'b0, a, '0, 4'h0, value, error);
      if (!error && (value != 0))
        fail($sformatf("staging 0x%03h reads 0x%08h after reset", a, value));
    end
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < BASE_POINTS; i++) check_reg(base_addr(b, i), '0, "BASE after reset");
      for (int k = 1; k <= DETAIL_CURVES; k++) begin
        for (int j = 1; j <= DETAIL_POINTS; j++) begin
          check_reg(detail_addr(b, k, j), '0, "DETAIL after reset");
        end
      end
      for (int i = 0; i < RANGE_POINTS; i++) check_reg(range_addr(b, i), '0, "RANGE after reset");
    end
    if (irq || halt || flush) fail("irq, halt or flush high after reset");
  endtask

  task automatic test_register_access();
    logic [31:0] value;
    logic error;
    logic [11:0] holes[$];
    logic [11:0] read_only[$];
    field_t fields[$];

    $display("[%0d] register access", cycle);
    fields = '{
        '{AddrDescCtrl, 32'h0000_07FF},
        '{AddrDescSize, 32'h1FFF_3FFF},
        '{AddrDescJobId, 32'h0000_FFFF},
        '{AddrDescInPedestal, 32'h000F_FFFF},
        '{AddrDescInClip, 32'h000F_FFFF},
        '{AddrDescOut, 32'h001F_3FFF},
        '{AddrDescWeight0, 32'h01FF_01FF},
        '{AddrDescWeight1, 32'h01FF_01FF},
        '{AddrDescGainLimits, 32'hFFFF_FFFF},
        '{AddrDescHist, 32'h000F_FFFF},
        '{AddrDescInBase, 32'hFFFF_FFFF},
        '{AddrDescInBase + 4, 32'h0000_00FF},
        '{AddrDescInStride, 32'h00FF_FFFF},
        '{AddrDescOutBase, 32'hFFFF_FFFF},
        '{AddrDescOutBase + 4, 32'h0000_00FF},
        '{AddrDescOutStride, 32'h00FF_FFFF},
        '{AddrDescLevelBase, 32'hFFFF_FFFF},
        '{AddrDescLevelBase + 4, 32'h0000_00FF},
        '{AddrDescEBase, 32'hFFFF_FFFF},
        '{AddrDescEBase + 4, 32'h0000_00FF},
        '{AddrDescGainInBase, 32'hFFFF_FFFF},
        '{AddrDescGainInBase + 4, 32'h0000_00FF},
        '{AddrDescGainOutBase, 32'hFFFF_FFFF},
        '{AddrDescGainOutBase + 4, 32'h0000_00FF},
        '{AddrDescHistBase, 32'hFFFF_FFFF},
        '{AddrDescHistBase + 4, 32'h0000_00FF},
        '{AddrIrqEnable, 32'h0000_001F}
    };
    foreach (fields[f]) begin
      write_reg(fields[f].address, 32'hFFFF_FFFF);
      check_reg(fields[f].address, fields[f].mask, "field mask");
      value = $urandom;
      write_reg(fields[f].address, value);
      check_reg(fields[f].address, value & fields[f].mask, "staging write");
      write_reg(fields[f].address, '0);
    end

    // a write with a strobe low changes nothing
    write_reg(AddrDescJobId, 32'h1234);
    apb(1'b1, AddrDescJobId, 32'h5678, 4'b0111, value, error);
    if (!error) fail("write with a strobe low not refused");
    check_reg(AddrDescJobId, 32'h1234, "strobe refusal");
    apb(1'b1, base_addr(0, 3), 32'h5678, 4'b1110, value, error);
    if (!error) fail("curve write with a strobe low not refused");
    check_reg(base_addr(0, 3), '0, "curve strobe refusal");

    holes = '{
        12'h024,
        12'h028,
        12'h040,
        12'h044,
        12'h0FC,
        12'h128,
        12'h12C,
        12'h13C,
        12'h14C,
        12'h178,
        12'h17C,
        12'h200,
        12'h7FC,
        12'h884,
        12'h8FC,
        12'h888,
        12'hA40,
        12'hBFC,
        12'hC84,
        12'hE40,
        12'hFFC
    };
    foreach (holes[h]) begin
      apb(1'b0, holes[h], '0, 4'h0, value, error);
      if (!error) fail($sformatf("read of unmapped 0x%03h not refused", holes[h]));
      apb(1'b1, holes[h], $urandom, 4'hF, value, error);
      if (!error) fail($sformatf("write to unmapped 0x%03h not refused", holes[h]));
    end

    read_only = '{
        AddrId,
        AddrVersion,
        AddrStatus,
        AddrPushResult,
        AddrJobsDone,
        AddrLastDone,
        AddrAxiErrors,
        AddrErrInfo,
        AddrErrAddrLo,
        AddrErrAddrHi,
        AddrProtoErrors
    };
    foreach (read_only[r]) begin
      write_reg(read_only[r], 32'hFFFF_FFFF, 1'b1);
    end
    check_reg(AddrId, 32'h5443_4E4C, "ID after a write");
    check_reg(AddrJobsDone, '0, "JOBS_DONE after a write");
    check_reg(AddrStatus, '0, "STATUS after a write");

    // a write of zero to CTRL does nothing
    write_reg(AddrCtrl, '0);
    check_reg(AddrStatus, '0, "STATUS after an empty CTRL write");
  endtask

  task automatic test_curve_banks();
    logic [31:0] value;
    $display("[%0d] curve banks", cycle);
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < BASE_POINTS; i++) begin
        value = $urandom;
        write_reg(base_addr(b, i), value);
        bank_base[b][i] = value[15:0];
      end
      for (int k = 1; k <= DETAIL_CURVES; k++) begin
        for (int j = 1; j <= DETAIL_POINTS; j++) begin
          value = $urandom;
          write_reg(detail_addr(b, k, j), value);
          bank_detail[b][k-1][j-1] = value[15:0];
        end
      end
      for (int i = 0; i < RANGE_POINTS; i++) begin
        value = $urandom;
        write_reg(range_addr(b, i), value);
        bank_range[b][i] = value[7:0];
      end
    end
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < BASE_POINTS; i++)
      check_reg(base_addr(b, i), 32'(bank_base[b][i]), "BASE");
      for (int k = 1; k <= DETAIL_CURVES; k++) begin
        for (int j = 1; j <= DETAIL_POINTS; j++) begin
          check_reg(detail_addr(b, k, j), 32'(bank_detail[b][k-1][j-1]), "DETAIL");
        end
      end
      for (int i = 0; i < RANGE_POINTS; i++)
      check_reg(range_addr(b, i), 32'(bank_range[b][i]), "RANGE");
    end
  endtask

  function automatic desc_m_t good_desc();
    return random_desc(
        2 * $urandom_range(
            32, 600
        ),
        2 * $urandom_range(
            32, 300
        ),
        $urandom_range(
            2, 5
        ),
        $urandom_range(
            1)
    );
  endfunction

  desc_m_t refusal_cases[$];
  int      refusal_codes[$];

  function automatic void add_case(desc_m_t d, int code);
    refusal_cases.push_back(d);
    refusal_codes.push_back(code);
  endfunction

  task automatic test_refusals();
    desc_m_t d;
    desc_m_t base;
    logic [31:0] jobs_before;
    logic [31:0] jobs_after;
    int accepted;

    $display("[%0d] refusal codes", cycle);
    read_reg(AddrJobsDone, jobs_before);
    refusal_cases.delete();
    refusal_codes.delete();
    base = good_desc();
    max_done_delay = 3;
    max_idle_tail = 3;

    // size
    d = base;
    d.width = base.width + 1;
    add_case(d, 3);

    d = base;
    d.height = base.height + 1;
    add_case(d, 3);

    d = base;
    d.width = 62;
    add_case(d, 3);

    d = base;
    d.height = 62;
    add_case(d, 3);

    d = base;
    d.width = 8194;
    d.in_stride = 65536;
    d.out_stride = 32768;
    add_case(d, 3);

    d = base;
    d.height = 6146;
    add_case(d, 3);

    d = base;
    d.width = 0;
    add_case(d, 3);

    d = base;
    d.width = 64;
    d.height = 64;
    add_case(d, 0);

    d = base;
    d.width = 8192;
    d.height = 6144;
    d.in_stride = 32768;
    d.out_stride = 16384;
    add_case(d, 0);

    // levels
    for (int n = 0; n < 8; n++) begin
      d = base;
      d.levels = n;
      d.e_base = base.e_base;
      add_case(d, ((n < 2) || (n > 5)) ? 4 : 0);
    end

    // alignment of what the job uses
    d = base;
    d.in_base += 8;
    add_case(d, 5);

    d = base;
    d.in_stride += 4;
    add_case(d, 5);

    d = base;
    d.out_base += 2;
    add_case(d, 5);

    d = base;
    d.out_stride += 1;
    add_case(d, 5);

    d = base;
    d.level_base += 12;
    add_case(d, 5);

    d = base;
    d.gain_out_base += 4;
    add_case(d, 5);

    d = base;
    d.levels = 3;
    d.e_base += 8;
    add_case(d, 5);

    d = base;
    d.levels = 2;
    d.e_base += 8;
    add_case(d, 0);

    d = base;
    d.hist = 1;
    d.hist_base += 8;
    add_case(d, 5);

    d = base;
    d.hist = 0;
    d.hist_base += 8;
    add_case(d, 0);

    d = base;
    d.fused = 1;
    d.gain_in = 1;
    d.gain_in_base += 8;
    add_case(d, 5);

    d = base;
    d.fused = 1;
    d.gain_in = 0;
    d.gain_in_base += 8;
    add_case(d, 0);

    d = base;
    d.fused = 0;
    d.gain_in = 1;
    d.gain_in_base += 8;
    add_case(d, 0);

    // strides against the row bytes
    d = base;
    d.in_16 = 0;
    d.in_stride = roundup16(4 * d.width) - 16;
    add_case(d, 6);

    d = base;
    d.in_16 = 1;
    d.in_stride = roundup16(2 * d.width) - 16;
    add_case(d, 6);

    d = base;
    d.in_16 = 1;
    d.in_stride = 2 * d.width;
    d.in_stride = roundup16(d.in_stride);
    add_case(d, 0);

    d = base;
    d.out_stride = roundup16(2 * d.width) - 16;
    add_case(d, 6);

    d = base;
    d.width = 64;
    d.in_16 = 0;
    d.in_stride = 256;
    d.out_stride = 128;
    add_case(d, 0);

    // gain limits compare signed
    d = base;
    d.gain_min = 16'h0001;
    d.gain_max = 16'hFFFF;
    add_case(d, 7);

    d = base;
    d.gain_min = 16'hFFFF;
    d.gain_max = 16'h0001;
    add_case(d, 0);

    d = base;
    d.gain_min = 16'h7FFF;
    d.gain_max = 16'h8000;
    add_case(d, 7);

    d = base;
    d.gain_min = 16'h1234;
    d.gain_max = 16'h1234;
    add_case(d, 0);

    // weights
    d = base;
    d.weight_r = 257;
    add_case(d, 8);

    d = base;
    d.weight_gr = 511;
    add_case(d, 8);

    d = base;
    d.weight_gb = 300;
    add_case(d, 8);

    d = base;
    d.weight_b = 257;
    add_case(d, 8);

    d = base;
    d.weight_r = 256;
    d.weight_gr = 256;
    d.weight_gb = 256;
    d.weight_b = 256;
    add_case(d, 0);

    // output pedestal
    d = base;
    d.out_14 = 0;
    d.out_pedestal = 4096;
    add_case(d, 9);

    d = base;
    d.out_14 = 0;
    d.out_pedestal = 4095;
    add_case(d, 0);

    d = base;
    d.out_14 = 1;
    d.out_pedestal = 16383;
    add_case(d, 0);

    // priority, the lowest code wins
    d = base;
    d.width += 1;
    d.levels = 7;
    d.in_base += 4;
    d.out_pedestal = 16383;
    d.out_14 = 0;
    add_case(d, 3);

    d = base;
    d.levels = 1;
    d.in_base += 4;
    d.in_stride = 16;
    add_case(d, 4);

    d = base;
    d.out_base += 4;
    d.in_stride = 32;
    d.gain_min  = 5;
    d.gain_max  = 4;
    add_case(d, 5);

    d = base;
    d.in_stride = 16;
    d.gain_min = 5;
    d.gain_max = 4;
    d.weight_b = 400;
    add_case(d, 6);

    d = base;
    d.gain_min = 5;
    d.gain_max = 4;
    d.weight_b = 400;
    d.out_14 = 0;
    d.out_pedestal = 5000;
    add_case(d, 7);

    d = base;
    d.weight_gr = 400;
    d.out_14 = 0;
    d.out_pedestal = 5000;
    add_case(d, 8);

    accepted = 0;
    foreach (refusal_cases[c]) begin
      wait_room();
      push(refusal_cases[c], refusal_codes[c]);
      if (refusal_codes[c] == 0) accepted++;
    end
    wait_idle();
    read_reg(AddrJobsDone, jobs_after);
    if (jobs_after - jobs_before != 32'(accepted)) begin
      fail($sformatf("%0d jobs done, expected %0d", jobs_after - jobs_before, accepted));
    end
  endtask

  task automatic test_sequences();
    desc_m_t d;
    logic [31:0] jobs_before;
    logic [31:0] value;
    int count;
    int sizes[6][2];

    $display("[%0d] pass sequences", cycle);
    read_reg(AddrJobsDone, jobs_before);
    count = 0;
    sizes = '{'{64, 64}, '{8192, 6144}, '{1030, 778}, '{4002, 2002}, '{66, 130}, '{3840, 2160}};
    stray_dones = 1;
    for (int fused = 0; fused < 2; fused++) begin
      for (int n = 2; n <= 5; n++) begin
        foreach (sizes[s]) begin
          d = random_desc(sizes[s][0], sizes[s][1], n, fused[0]);
          max_done_delay = 1 + $urandom_range(12);
          max_idle_tail = $urandom_range(4) == 0 ? 40 : 4;
          wait_room();
          push(d, 0);
          count++;
        end
      end
    end
    for (int j = 0; j < 20; j++) begin
      d = random_desc(
          2 * $urandom_range(
              32, 4096
          ),
          2 * $urandom_range(
              32, 3072
          ),
          $urandom_range(
              2, 5
          ),
          $urandom_range(
              1)
      );
      max_done_delay = 1 + $urandom_range(12);
      wait_room();
      push(d, 0);
      count++;
    end
    wait_idle();
    stray_dones = 0;
    check_reg(AddrJobsDone, jobs_before + 32'(count), "JOBS_DONE after the sequences");
    check_reg(AddrLastDone, 32'(d.job_id), "LAST_DONE after the sequences");
  endtask

  task automatic test_completion();
    desc_m_t d;
    logic [31:0] jobs_before;
    logic [31:0] value;
    longint unsigned rise;

    $display("[%0d] completion fence and interrupt", cycle);
    read_reg(AddrJobsDone, jobs_before);
    write_reg(AddrIrqStatus, 32'h1F);
    write_reg(AddrIrqEnable, 32'(1 << IrqJobDone));
    if (irq) fail("irq high with no cause set");

    // hold the write master busy through the whole last pass
    d = random_desc(640, 480, 3, 1'b0);
    max_done_delay = 4;
    hold_armed = 1;
    hold_kind = PASS_APPLY;
    push(d, 0);
    wait_holding();
    manual_idle = 1;
    manual_rd_idle = 1;
    manual_wr_idle = 0;
    stub_holding = 0;
    repeat (100) @(posedge clk);
    check_reg(AddrJobsDone, jobs_before, "JOBS_DONE while the write master is busy");
    read_reg(AddrStatus, value);
    if (!value[4] || (value[6:5] != 2'd2) || (value[2:0] != 1)) begin
      fail($sformatf("STATUS 0x%08h during the apply pass", value));
    end
    if (irq) fail("irq before the job completed");

    @(posedge clk);
    manual_wr_idle <= 1;
    rise = cycle;
    while (!irq && (cycle - rise < 20)) @(posedge clk);
    if (!irq) fail("no interrupt after the job completed");
    manual_idle = 0;
    check_reg(AddrJobsDone, jobs_before + 1, "JOBS_DONE after completion");
    check_reg(AddrLastDone, 32'(d.job_id), "LAST_DONE");
    read_reg(AddrIrqStatus, value);
    if (value[4:0] != 5'(1 << IrqJobDone)) fail($sformatf("IRQ_STATUS 0x%02h", value));
    write_reg(AddrIrqEnable, '0);
    repeat (2) @(posedge clk);
    if (irq) fail("irq high with its cause disabled");
    write_reg(AddrIrqEnable, 32'(1 << IrqJobDone));
    repeat (2) @(posedge clk);
    if (!irq) fail("irq low with an enabled cause set");
    write_reg(AddrIrqStatus, 32'(1 << IrqJobDone));
    repeat (2) @(posedge clk);
    if (irq) fail("irq high after the cause was cleared");
    check_reg(AddrIrqStatus, '0, "IRQ_STATUS after W1C");
    write_reg(AddrIrqEnable, '0);
    wait_idle();
  endtask

  task automatic test_queue_and_lock();
    desc_m_t jobs[4];
    desc_m_t d;
    logic [31:0] value;
    logic [31:0] point;
    logic [31:0] jobs_before;
    logic error;

    $display("[%0d] queue full and curve lock", cycle);
    read_reg(AddrJobsDone, jobs_before);
    max_done_delay = 3;
    max_idle_tail = 2;
    stub_hold = 1;
    for (int j = 0; j < 4; j++) begin
      jobs[j] = good_desc();
      jobs[j].bank = 1;
      push(jobs[j], 0);
    end
    read_reg(AddrStatus, value);
    if ((value[2:0] != 4) || !value[4]) fail($sformatf("STATUS 0x%08h with four jobs", value));
    d = good_desc();
    push(d, 2);
    d.width += 1;
    push(d, 2);

    // staging writes while jobs run change only the staging copy
    write_reg(AddrDescJobId, 32'hBEEF);
    check_reg(AddrDescJobId, 32'hBEEF, "staging while jobs run");

    // bank 1 is named by queued jobs, bank 0 is free
    apb(1'b1, base_addr(1, 5), 32'h1357, 4'hF, value, error);
    if (!error) fail("write to a locked bank accepted");
    apb(1'b1, detail_addr(1, 4, 16), 32'h2468, 4'hF, value, error);
    if (!error) fail("write to a locked bank accepted");
    apb(1'b1, range_addr(1, 15), 32'h99, 4'hF, value, error);
    if (!error) fail("write to a locked bank accepted");
    check_reg(base_addr(1, 5), 32'(bank_base[1][5]), "locked bank after a refused write");
    check_reg(detail_addr(1, 4, 16), 32'(bank_detail[1][3][15]),
              "locked bank after a refused write");
    check_reg(range_addr(1, 15), 32'(bank_range[1][15]), "locked bank after a refused write");
    write_reg(base_addr(0, 5), 32'h1357);
    bank_base[0][5] = 16'h1357;
    write_reg(range_addr(0, 2), 32'hA5);
    bank_range[0][2] = 8'hA5;
    check_reg(base_addr(0, 5), 32'h1357, "free bank write");

    stub_hold = 0;
    wait_idle();
    check_reg(AddrJobsDone, jobs_before + 4, "JOBS_DONE after the full queue");
    check_reg(AddrLastDone, 32'(jobs[3].job_id), "LAST_DONE after the full queue");

    // unlocked once the jobs are done
    write_reg(base_addr(1, 5), 32'h1357);
    bank_base[1][5] = 16'h1357;
    check_reg(base_addr(1, 5), 32'h1357, "bank write after the jobs");

    // one job at a time, so each queue entry alone holds its bank
    for (int round = 0; round < 2 * LTM_QUEUE_DEPTH; round++) begin
      bit locked;
      locked = round[0];
      stub_hold = 1;
      d = good_desc();
      d.bank = locked;
      push(d, 0);
      point = $urandom;
      apb(1'b1, detail_addr(locked, 1 + round % 4, 1 + round), point, 4'hF, value, error);
      if (!error) fail($sformatf("write to bank %0d accepted while its job runs", locked));
      point = $urandom;
      apb(1'b1, detail_addr(!locked, 1 + round % 4, 1 + round), point, 4'hF, value, error);
      if (error) fail($sformatf("write to bank %0d refused while it is free", !locked));
      bank_detail[!locked][round%4][round] = point[15:0];
      stub_hold = 0;
      wait_idle();
    end
  endtask

  task automatic test_proto_errors();
    desc_m_t d;
    logic [31:0] proto_errors_before;
    logic [31:0] value;
    $display("[%0d] stray responses", cycle);
    read_reg(AddrProtoErrors, proto_errors_before);
    write_reg(AddrIrqStatus, 32'h1F);
    d = good_desc();
    max_done_delay = 40;
    push(d, 0);
    repeat (20) @(posedge clk);
    @(posedge clk);
    rd_proto_err <= 1;
    wr_proto_err <= 1;
    @(posedge clk);
    wr_proto_err <= 0;
    repeat (3) @(posedge clk);
    rd_proto_err <= 0;
    @(posedge clk);
    check_reg(AddrProtoErrors, proto_errors_before + 5, "PROTO_ERRORS");
    read_reg(AddrIrqStatus, value);
    if (!value[IrqProtocolError] || value[IrqAxiError] || value[IrqAborted]) begin
      fail($sformatf("IRQ_STATUS 0x%02h after stray responses", value));
    end
    if (halt) fail("stray response halted the engine");
    wait_idle();
    write_reg(AddrIrqStatus, 32'h1F);
    check_reg(AddrIrqStatus, '0, "IRQ_STATUS after clearing every cause");

    // a stray response in the access cycle of the clearing write leaves the cause set
    proto_on_clear = 1;
    write_reg(AddrIrqStatus, 32'(1 << IrqProtocolError));
    proto_on_clear = 0;
    check_reg(AddrProtoErrors, proto_errors_before + 6, "PROTO_ERRORS after the race");
    check_reg(AddrIrqStatus, 32'(1 << IrqProtocolError), "cause raised in its clearing cycle");
    write_reg(AddrIrqStatus, 32'(1 << IrqProtocolError));
  endtask

  // pulses a stray response into the access cycle of an IRQ_STATUS write
  always @(posedge clk) begin
    proto_race <= proto_on_clear && psel && !penable && pwrite && (paddr == AddrIrqStatus);
  end

  // finishes a halt with both masters busy until the given cycles
  task automatic drain(input int rd_busy, input int wr_busy, input bit error_halt);
    longint unsigned start;
    longint unsigned idle_cycle;
    longint unsigned flushes;
    logic [31:0] value;

    start   = cycle;
    flushes = flush_count;
    fork
      begin
        repeat (rd_busy) @(posedge clk);
        manual_rd_idle <= 1;
      end
      begin
        repeat (wr_busy) @(posedge clk);
        manual_wr_idle <= 1;
      end
      begin
        while (!(manual_rd_idle && manual_wr_idle)) begin
          @(posedge clk);
          if (flush_count != flushes) fail("flush while a master was busy");
        end
        idle_cycle = cycle;
        while ((flush_count == flushes) && (cycle - idle_cycle < FlushBound)) @(posedge clk);
        if (flush_count == flushes) fail("no flush after both masters went idle");
        if (last_flush_cycle < halt_rise_cycle + 3) fail("flush too soon after the halt started");
        while (!irq && (cycle - idle_cycle < CauseBound)) @(posedge clk);
        if (!irq) fail("halt cause not raised within its bound");
      end
    join
    repeat (2) @(posedge clk);
    if (halt) fail("halt still high after the flush");
    if (flush_count != flushes + 1) fail("more than one flush");
    read_reg(AddrStatus, value);
    if (!value[12] || value[13]) fail($sformatf("STATUS 0x%08h after the flush", value));
    read_reg(AddrIrqStatus, value);
    if (value[IrqAxiError] != error_halt || value[IrqAborted] != !error_halt) begin
      fail($sformatf("IRQ_STATUS 0x%02h after the flush", value));
    end
    manual_idle = 0;
  endtask

  task automatic test_abort();
    desc_m_t d;
    desc_m_t later;
    logic [31:0] value;
    logic [31:0] jobs_before;
    longint unsigned passes_before;

    $display("[%0d] abort during a pass", cycle);
    read_reg(AddrJobsDone, jobs_before);
    write_reg(AddrIrqStatus, 32'h1F);
    write_reg(AddrIrqEnable, 32'(1 << IrqAborted));
    d = random_desc(1280, 720, 4, 1'b0);
    max_done_delay = 3;
    hold_armed = 1;
    hold_kind = PASS_RECON;
    hold_level = 2;
    push(d, 0);
    later = good_desc();
    push(later, 0);
    wait_holding();
    manual_rd_idle = 0;
    manual_wr_idle = 0;
    manual_idle = 1;
    read_reg(AddrStatus, value);
    if ((value[6:5] != 2'd1) || (value[10:8] != 3'd2) || (value[2:0] != 2)) begin
      fail($sformatf("STATUS 0x%08h in the level 2 reconstruction", value));
    end

    write_reg(AddrCtrl, 32'h2);
    @(posedge clk);
    if (!halt) fail("no halt after abort");
    model_halt();
    read_reg(AddrStatus, value);
    if (value != 32'h0000_3000) fail($sformatf("STATUS 0x%08h during the halt", value));

    // refused while the halt runs, whatever else is wrong, and a second abort is ignored
    passes_before = passes_seen;
    push(good_desc(), 1);
    d = good_desc();
    d.width = 3;
    push(d, 1);
    write_reg(AddrCtrl, 32'h2);
    forced_done <= '1;
    @(posedge clk);
    forced_done <= '0;
    repeat (30) @(posedge clk);
    if (passes_seen != passes_before) fail("pass started during the halt");

    drain(40, 70, 1'b0);
    if (passes_seen != passes_before) fail("pass started after the flush");

    push(good_desc(), 1);
    write_reg(AddrIrqStatus, 32'(1 << IrqAborted));
    read_reg(AddrStatus, value);
    if (value != 0) fail($sformatf("STATUS 0x%08h after the cause was cleared", value));
    check_reg(AddrJobsDone, jobs_before, "JOBS_DONE after an abort");
    check_reg(AddrErrInfo, '0, "ERR_INFO after an abort");

    d = good_desc();
    push(d, 0);
    wait_idle();
    check_reg(AddrLastDone, 32'(d.job_id), "LAST_DONE after the abort");

    // an idle block halts too, and the masters see the halt before the flush
    for (int wr_busy = 0; wr_busy <= 10; wr_busy += 10) begin
      manual_rd_idle = 1;
      manual_wr_idle = (wr_busy == 0);
      manual_idle = 1;
      write_reg(AddrCtrl, 32'h2);
      @(posedge clk);
      if (!halt) fail("no halt after an idle abort");
      drain(0, wr_busy, 1'b0);
      write_reg(AddrIrqStatus, 32'(1 << IrqAborted));
    end
    write_reg(AddrIrqEnable, '0);
    check_reg(AddrStatus, '0, "STATUS after an idle abort");
  endtask

  task automatic test_axi_error();
    desc_m_t d;
    logic [31:0] value;
    logic [31:0] errors_before;
    tcn_ltm_axi_err_t first;
    tcn_ltm_axi_err_t second;

    $display("[%0d] bus error halt", cycle);
    read_reg(AddrAxiErrors, errors_before);
    write_reg(AddrIrqStatus, 32'h1F);
    write_reg(AddrIrqEnable, 32'(1 << IrqAxiError));
    d = random_desc(800, 600, 5, 1'b1);
    d.gain_in = 1;
    max_done_delay = 3;
    hold_armed = 1;
    hold_kind = PASS_RECON;
    hold_level = 3;
    push(d, 0);
    wait_holding();
    manual_rd_idle = 0;
    manual_wr_idle = 0;
    manual_idle = 1;

    first = '0;
    first.write = 1'b0;
    first.resp = AXI_RESP_SLVERR;
    first.addr = AXI_ADDR_W'(random_base() | 64'h8);
    first.source = 2'd2;
    second = '0;
    second.write = 1'b1;
    second.resp = AXI_RESP_DECERR;
    second.addr = AXI_ADDR_W'(random_base());
    second.source = 2'd3;

    @(posedge clk);
    rd_err_valid <= 1;
    rd_err <= first;
    @(posedge clk);
    rd_err_valid <= 0;
    rd_err <= '0;
    @(posedge clk);
    if (!halt) fail("no halt after a read error");
    model_halt();
    repeat (5) @(posedge clk);
    wr_err_valid <= 1;
    wr_err <= second;
    @(posedge clk);
    wr_err_valid <= 0;
    wr_err <= '0;
    push(good_desc(), 1);

    drain(60, 20, 1'b1);
    check_reg(AddrAxiErrors, errors_before + 2, "AXI_ERRORS");
    value = 32'h1 | (32'(first.resp) << 2) | (32'(PASS_RECON) << 4) | (32'(first.source) << 8)
            | (32'(d.job_id) << 16);
    check_reg(AddrErrInfo, value, "ERR_INFO of a read error");
    check_reg(AddrErrAddrLo, first.addr[31:0], "ERR_ADDR_LO");
    check_reg(AddrErrAddrHi, 32'(first.addr[39:32]), "ERR_ADDR_HI");
    push(good_desc(), 1);
    write_reg(AddrIrqStatus, 32'(1 << IrqAxiError));
    check_reg(AddrErrInfo, '0, "ERR_INFO after clearing AXI_ERROR");
    check_reg(AddrErrAddrLo, '0, "ERR_ADDR_LO after clearing AXI_ERROR");
    check_reg(AddrErrAddrHi, '0, "ERR_ADDR_HI after clearing AXI_ERROR");
    check_reg(AddrStatus, '0, "STATUS after clearing AXI_ERROR");

    // a write error in the apply pass, answered in the same cycle as a read error later
    d = random_desc(512, 256, 2, 1'b0);
    hold_armed = 1;
    hold_kind = PASS_APPLY;
    push(d, 0);
    wait_holding();
    manual_rd_idle = 0;
    manual_wr_idle = 0;
    manual_idle = 1;
    @(posedge clk);
    wr_err_valid <= 1;
    wr_err <= second;
    @(posedge clk);
    wr_err_valid <= 0;
    model_halt();
    repeat (3) @(posedge clk);
    rd_err_valid <= 1;
    rd_err <= first;
    wr_err_valid <= 1;
    @(posedge clk);
    rd_err_valid <= 0;
    wr_err_valid <= 0;
    drain(10, 10, 1'b1);
    check_reg(AddrAxiErrors, errors_before + 5, "AXI_ERRORS after three more");
    value = 32'h1 | 32'h2 | (32'(second.resp) << 2) | (32'(PASS_APPLY) << 4)
            | (32'(second.source) << 8) | (32'(d.job_id) << 16);
    check_reg(AddrErrInfo, value, "ERR_INFO of a write error");
    check_reg(AddrErrAddrLo, second.addr[31:0], "ERR_ADDR_LO of a write error");
    write_reg(AddrIrqStatus, 32'(1 << IrqAxiError));

    // read and write errors in one cycle on an idle block: the read one is captured
    repeat (3) @(posedge clk);
    rd_err_valid <= 1;
    rd_err <= first;
    wr_err_valid <= 1;
    wr_err <= second;
    @(posedge clk);
    rd_err_valid <= 0;
    wr_err_valid <= 0;
    manual_rd_idle = 1;
    manual_wr_idle = 0;
    manual_idle = 1;
    @(posedge clk);
    if (!halt) fail("no halt after errors on an idle block");
    drain(0, 5, 1'b1);
    check_reg(AddrAxiErrors, errors_before + 7, "AXI_ERRORS after a tie");
    read_reg(AddrErrInfo, value);
    if ((value[1:0] != 2'b01) || (value[9:8] != first.source)) begin
      fail($sformatf("ERR_INFO 0x%08h after a tie", value));
    end
    write_reg(AddrIrqStatus, 32'(1 << IrqAxiError));
    write_reg(AddrIrqEnable, '0);

    d = good_desc();
    push(d, 0);
    wait_idle();
    check_reg(AddrLastDone, 32'(d.job_id), "LAST_DONE after the errors");
  endtask

  task automatic test_reset_in_pass();
    desc_m_t d;
    $display("[%0d] reset in a pass", cycle);
    d = good_desc();
    hold_armed = 1;
    hold_kind = d.fused ? PASS_FUSED : PASS_PYRAMID;
    push(d, 0);
    push(good_desc(), 0);
    wait_holding();
    @(posedge clk);
    rst_n <= 0;
    repeat (3) @(posedge clk);
    if (pready || irq || halt || flush || pass_start) fail("output high in reset");
    model_halt();
    rst_n <= 1;
    @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      foreach (bank_base[b][i]) bank_base[b][i] = '0;
      foreach (bank_detail[b][k, j]) bank_detail[b][k][j] = '0;
      foreach (bank_range[b][i]) bank_range[b][i] = '0;
    end
    check_reset_values();
    d = good_desc();
    push(d, 0);
    wait_idle();
    check_reg(AddrJobsDone, 1, "JOBS_DONE after a reset");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    passes_seen = 0;
    jobs_started = 0;
    flush_count = 0;
    last_flush_cycle = 0;
    halt_rise_cycle = 0;
    stub_hold = 0;
    hold_armed = 0;
    hold_level = 0;
    hold_kind = PASS_PYRAMID;
    max_done_delay = 4;
    max_idle_tail = 4;
    stray_dones = 0;
    manual_idle = 0;
    manual_rd_idle = 1;
    manual_wr_idle = 1;
    forced_done = '0;
    rd_err_valid = 0;
    rd_err = '0;
    rd_proto_err = 0;
    proto_on_clear = 0;
    wr_err_valid = 0;
    wr_err = '0;
    wr_proto_err = 0;
    for (int b = 0; b < 2; b++) begin
      foreach (bank_base[b][i]) bank_base[b][i] = '0;
      foreach (bank_detail[b][k, j]) bank_detail[b][k][j] = '0;
      foreach (bank_range[b][i]) bank_range[b][i] = '0;
    end

    // an access in reset gets no pready
    u_apb.idle();
    rst_n = 1;
    #1 rst_n = 0;
    repeat (2) @(posedge clk);
    begin
      logic [31:0] value;
      logic error;
      bit timed_out;
      u_apb.transfer(1'b0, AddrId, '0, 4'h0, 3, value, error, timed_out);
      if (!timed_out) fail("apb access completed in reset");
    end
    if (irq || halt || flush || pass_start) fail("output high in reset");
    u_apb.idle();
    @(posedge clk);
    rst_n <= 1;

    fork
      begin
        repeat (Watchdog) @(posedge clk);
        fail($sformatf(
             "watchdog expired: pass %0d level %0d, units left %b, holding %0b %0b, wr_idle %0b, %0d jobs expected",
             pass.kind,
             pass.level,
             pending_units,
             stub_hold,
             stub_holding,
             wr_idle,
             expected_jobs.size()
             ));
        $display("FAIL: %0d errors", errors);
        $fatal(1);
      end
    join_none

    check_reset_values();
    test_register_access();
    test_curve_banks();
    test_refusals();
    test_queue_and_lock();
    test_sequences();
    test_completion();
    test_proto_errors();
    test_abort();
    test_axi_error();
    test_reset_in_pass();

    repeat (10) @(posedge clk);
    $display("%0d jobs and %0d passes checked", jobs_started, passes_seen);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
