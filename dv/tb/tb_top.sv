module tb_top;
  import tcn_pkg::*;
  import tcn_tb_pkg::*;

  import "DPI-C" pure function int unsigned tcn_reg_const(input string name);

  // delays are in the default unit of 1 ps, so the clock runs at the nominal 2.60 ns.
  localparam int unsigned HalfPeriod = 1300;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned ApbMaxWait = 1000;
  localparam int unsigned UnitsIdleCycles = 200;
  localparam int unsigned UntilExtraWrites = 3;

  // a halt cause must be set within 64 cycles of the last response or owed W beat. One more
  // cycle passes before irq_o is sampled high, because the cause is a flop.
  localparam longint unsigned DrainBound = 65;
  localparam logic [APB_DATA_W-1:0] ProbeJobId = 32'h0000_a5c3;
  localparam logic [AXI_ID_W-1:0] ProbeId = AXI_ID_W'(5);

  // cycles a halt may take to reach the masters before a new AR or AW, or a W beat with strobes,
  // counts against it
  localparam longint unsigned HaltReach = 8;

  // a halt cause found by polling IRQ_STATUS, once irq_o is already high, is read up to four
  // cycles after irq_o would have risen for it
  localparam longint unsigned StatusPoll = 4;

  // cycles between a taken stray or start of frame and the reads that must count it
  localparam int unsigned ProbeSettle = 300;

  // every interrupt cause of IRQ_STATUS
  localparam logic [APB_DATA_W-1:0] IrqCauses = 32'h0000_01ff;

  // the testbench drives the reset from its command process and the clock has a start value.
  // verilator lint_off SYNCASYNCNET
  // verilator lint_off PROCASSINIT
  logic clk = 1'b0;
  logic rst_n;
  logic [63:0] cycle = '0;
  // verilator lint_on PROCASSINIT
  // verilator lint_on SYNCASYNCNET

  // pixel stream
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic [3:0] s_axis_tuser;
  logic s_axis_tlast;

  // apb
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [APB_ADDR_W-1:0] s_apb_paddr;
  logic [APB_DATA_W-1:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [APB_DATA_W-1:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic irq;

  // axi, with attributes read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  // verilator lint_on UNUSEDSIGNAL

  // read by the bound axi checker
  logic axi_r_stray;
  logic axi_b_stray;

  // case state
  string case_dir;
  case_config settings;
  string failures[$];
  string mark_names[$];
  longint unsigned mark_cycles[$];
  longint unsigned merge_starts[$];
  longint unsigned merge_dones[$];
  longint unsigned ingest_starts[$];
  longint unsigned until_offsets[$];
  longint unsigned max_cycles = 64'd1_000_000;
  bit commands_done;
  bit commands_started;
  string current_command;

  // halt bookkeeping
  typedef struct {
    bit by_error;
    longint unsigned start;
    longint unsigned irq;
    longint unsigned last_traffic;
    longint unsigned drain;
    int unsigned reads;
    int unsigned writes;
    int unsigned owed_beats;
    bit merging;
    int unsigned late_requests;
    int unsigned late_strobes;
    int unsigned stream_beats;
  } halt_record_t;

  halt_record_t halts[$];
  halt_record_t resets[$];
  halt_record_t halt_now;
  bit halt_pending;
  bit merge_active;
  bit irq_previous;
  int unsigned errors_seen;
  longint unsigned ar_offered;
  longint unsigned aw_offered;
  bit ar_waiting;
  longint unsigned w_offered;
  bit w_waiting;
  bit aw_waiting;

  // first cycles after a reset
  int unsigned edges_since_reset;
  bit access_check_armed;

  // stream held until an ingest start
  logic source_hold;
  bit stream_held;
  int unsigned hold_count;
  int unsigned ingest_start_count;
  longint unsigned release_cycles[$];
  longint unsigned first_beat_cycles[$];

  // one stray or start of frame placed against one halt. Cycles are those of the edge that ends
  // the cycle named, 0 while not yet seen. The count and the cause are PROTO_ERRORS and
  // PROTOCOL_ERROR for a stray, FRAMES_DROPPED and FRAME_DROPPED for a start of frame.
  typedef enum bit {
    ProbeStray,
    ProbeFrame
  } probe_kind_t;

  typedef struct {
    probe_kind_t kind;
    int unsigned offset;
    bit from_drain;
    longint unsigned setup;
    longint unsigned abort;
    longint unsigned drain;
    longint unsigned placed_drain;
    bit last_r;
    bit last_b;
    bit placed;
    longint unsigned target;
    bit taken;
    longint unsigned taken_cycle;
    longint unsigned irq;
    int unsigned irq_rises;
    longint unsigned status;
    longint unsigned halt_end;
    int unsigned reads;
    int unsigned writes;
    logic [APB_DATA_W-1:0] causes_seen;
    int unsigned count;
    int unsigned expected;
    bit cause;
    // stray
    bit on_b;
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ID_W-1:0] taken_id;
    // start of frame
    string name;
  } halt_probe_t;

  // s_axis_tready_o watched through one halt. READY_WATCH arms it, the access cycle of the next
  // CTRL write with ABORT starts it, and the access cycle of a write of IRQ_STATUS.ABORTED once
  // the halt's cause has been raised ends it, that cycle included. Cycles are named as in the
  // probe monitor.
  typedef enum bit [1:0] {
    WatchOff,
    WatchArmed,
    WatchOn
  } watch_state_t;

  typedef struct {
    longint unsigned abort;
    longint unsigned finish;
    longint unsigned beats;
    bit stalled;
    int unsigned min_held;
    int unsigned cycles;
    int unsigned held;
    int unsigned offered;
    int unsigned low;
    longint unsigned first_low;
  } ready_watch_t;

  // low cycles reported one by one before the rest are only counted
  localparam int unsigned WatchReported = 8;

  watch_state_t watch_state;
  ready_watch_t watch_now;
  ready_watch_t ready_watches[$];

  halt_probe_t probe_now;
  halt_probe_t stray_halts[$];
  halt_probe_t frame_halts[$];
  bit probe_armed;
  bit halt_by_status;
  bit frame_held;
  longint unsigned frame_release;

  // a job completes in the third cycle after its last write response. An ABORT whose access cycle
  // is that cycle no longer drops the job, because whatever happens in the access cycle comes
  // before the halt, and one a cycle earlier still does. A read whose access cycle is no later
  // shows the registers before the completion, one whose setup cycle is later shows them after
  // it, and irq_o rises two cycles after the completion.
  localparam longint unsigned DoneCycle = 3;
  localparam longint unsigned DoneIrqLag = 2;

  typedef struct {
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_DATA_W-1:0] old_value;
    logic [APB_DATA_W-1:0] new_value;
  } done_register_t;

  typedef struct {
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] data;
    longint unsigned setup;
    longint unsigned access;
  } read_record_t;

  // what a read whose setup cycle is the completion cycle showed
  typedef enum bit [1:0] {
    StraddleNone,
    StraddleBefore,
    StraddleAfter
  } straddle_t;

  // cycles are those of the falling edge inside the cycle named. The last response is the latest
  // B handshake after which the memory model holds no write and no AW or W is offered.
  typedef struct {
    logic [APB_ADDR_W-1:0] pinned;
    int unsigned offset;
    longint unsigned request;
    longint unsigned response;
    longint unsigned any_response;
    longint unsigned irq;
    int unsigned checked;
    int unsigned pinned_reads;
    straddle_t straddle;
  } done_watch_t;

  done_register_t done_registers[$];
  done_watch_t done_now;
  done_watch_t done_watches[$];
  read_record_t done_reads[$];
  bit done_on;
  straddle_t done_straddle;
  string done_straddle_first;
  longint unsigned apb_setup;

  typedef struct {
    longint unsigned beat;
    longint unsigned setup;
    logic [APB_DATA_W-1:0] data;
  } last_beat_read_t;

  last_beat_read_t last_beat_reads[$];

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  tcn_hdr_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .s_apb_psel_i   (s_apb_psel),
      .s_apb_penable_i(s_apb_penable),
      .s_apb_pwrite_i (s_apb_pwrite),
      .s_apb_paddr_i  (s_apb_paddr),
      .s_apb_pwdata_i (s_apb_pwdata),
      .s_apb_pstrb_i  (s_apb_pstrb),
      .s_apb_pprot_i  (s_apb_pprot),
      .s_apb_prdata_o (s_apb_prdata),
      .s_apb_pready_o (s_apb_pready),
      .s_apb_pslverr_o(s_apb_pslverr),
      .irq_o          (irq),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arcache_o(m_axi_arcache),
      .m_axi_arprot_o (m_axi_arprot),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_rid_i    (m_axi_rid),
      .m_axi_rdata_i  (m_axi_rdata),
      .m_axi_rresp_i  (m_axi_rresp),
      .m_axi_rlast_i  (m_axi_rlast),
      .m_axi_rvalid_i (m_axi_rvalid),
      .m_axi_rready_o (m_axi_rready),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_bid_i    (m_axi_bid),
      .m_axi_bresp_i  (m_axi_bresp),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready)
  );

  tcn_tb_axi_memory u_memory (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cycle_i        (cycle),
      .m_axi_arid_i   (m_axi_arid),
      .m_axi_araddr_i (m_axi_araddr),
      .m_axi_arlen_i  (m_axi_arlen),
      .m_axi_arvalid_i(m_axi_arvalid),
      .m_axi_arready_o(m_axi_arready),
      .m_axi_rid_o    (m_axi_rid),
      .m_axi_rdata_o  (m_axi_rdata),
      .m_axi_rresp_o  (m_axi_rresp),
      .m_axi_rlast_o  (m_axi_rlast),
      .m_axi_rvalid_o (m_axi_rvalid),
      .m_axi_rready_i (m_axi_rready),
      .m_axi_awid_i   (m_axi_awid),
      .m_axi_awaddr_i (m_axi_awaddr),
      .m_axi_awlen_i  (m_axi_awlen),
      .m_axi_awvalid_i(m_axi_awvalid),
      .m_axi_awready_o(m_axi_awready),
      .m_axi_wdata_i  (m_axi_wdata),
      .m_axi_wstrb_i  (m_axi_wstrb),
      .m_axi_wlast_i  (m_axi_wlast),
      .m_axi_wvalid_i (m_axi_wvalid),
      .m_axi_wready_o (m_axi_wready),
      .m_axi_bid_o    (m_axi_bid),
      .m_axi_bresp_o  (m_axi_bresp),
      .m_axi_bvalid_o (m_axi_bvalid),
      .m_axi_bready_i (m_axi_bready),
      .r_stray_o      (axi_r_stray),
      .b_stray_o      (axi_b_stray)
  );

  tcn_tb_pixel_source u_source (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hold_i         (source_hold),
      .s_axis_tvalid_o(s_axis_tvalid),
      .s_axis_tready_i(s_axis_tready),
      .s_axis_tdata_o (s_axis_tdata),
      .s_axis_tuser_o (s_axis_tuser),
      .s_axis_tlast_o (s_axis_tlast)
  );

  tcn_tb_apb_host u_host (
      .clk_i          (clk),
      .s_apb_psel_o   (s_apb_psel),
      .s_apb_penable_o(s_apb_penable),
      .s_apb_pwrite_o (s_apb_pwrite),
      .s_apb_paddr_o  (s_apb_paddr),
      .s_apb_pwdata_o (s_apb_pwdata),
      .s_apb_pstrb_o  (s_apb_pstrb),
      .s_apb_pprot_o  (s_apb_pprot),
      .s_apb_prdata_i (s_apb_prdata),
      .s_apb_pready_i (s_apb_pready),
      .s_apb_pslverr_i(s_apb_pslverr)
  );

  function automatic void fail(string message);
    $display("tb: FAIL at cycle %0d: %s", cycle, message);
    failures.push_back(message);
  endfunction

  function automatic void finish_halt(longint unsigned at, longint unsigned bound);
    longint unsigned since;
    halt_now.irq = at;
    halt_now.last_traffic = u_memory.last_traffic_cycle;
    since = halt_now.start > halt_now.last_traffic ? halt_now.start : halt_now.last_traffic;
    halt_now.drain = at - since;
    if (u_memory.outstanding() != 0) begin
      fail($sformatf("halt ended with traffic outstanding: %s", u_memory.traffic_state()));
    end
    if (halt_now.drain > bound) begin
      fail($sformatf(
           "halt cause raised %0d cycles after the last response or W beat", halt_now.drain));
    end
    halts.push_back(halt_now);
    halt_pending   = 1'b0;
    halt_by_status = 1'b0;
    merge_active   = 1'b0;
  endfunction

  function automatic void start_halt(bit by_error);
    halt_pending = 1'b1;
    halt_now = '{
        by_error: by_error,
        start: cycle,
        irq: 0,
        last_traffic: 0,
        drain: 0,
        reads: u_memory.reads.size(),
        writes: u_memory.writes.size() + u_memory.responses.size(),
        owed_beats: u_memory.owed_write_beats(),
        merging: merge_active,
        late_requests: 0,
        late_strobes: 0,
        stream_beats: 0
    };
    if (by_error) begin
      halt_now.start = u_memory.first_error.cycle;
      halt_now.reads = u_memory.first_error.reads;
      halt_now.writes = u_memory.first_error.writes;
      halt_now.owed_beats = u_memory.first_error.owed_beats;
    end
  endfunction

  // monitor state is updated in place with blocking assignments.
  // verilator lint_off BLKSEQ

  // the first error response starts a halt, and the next rise of irq_o ends it. Only the halt
  // causes are enabled while a case waits for one, except in the halts of a sweep, where every
  // cause is.
  always @(posedge clk) begin
    if (!rst_n) begin
      halt_pending = 1'b0;
      halt_by_status = 1'b0;
      merge_active = 1'b0;
      errors_seen = 0;
      irq_previous = 1'b0;
    end else begin
      // stage probes
      if (u_dut.jc_in_start) begin
        ingest_starts.push_back(cycle);
        ingest_start_count++;
        if (stream_held && ingest_start_count >= hold_count) begin
          stream_held = 1'b0;
          release_cycles.push_back(cycle);
        end
      end
      if (s_axis_tvalid && s_axis_tready && first_beat_cycles.size() < release_cycles.size()) begin
        first_beat_cycles.push_back(cycle);
      end
      if (u_dut.jc_mg_start) begin
        merge_starts.push_back(cycle);
        merge_active = 1'b1;
      end
      if (u_dut.ow_jc_done) begin
        merge_dones.push_back(cycle);
        merge_active = 1'b0;
      end

      if (u_memory.error_responses != errors_seen) begin
        if (!halt_pending && u_memory.first_error.valid) start_halt(1'b1);
        errors_seen = u_memory.error_responses;
      end

      // requests first offered once the halt has had time to reach the masters
      if (m_axi_arvalid && !ar_waiting) ar_offered = cycle;
      if (m_axi_awvalid && !aw_waiting) aw_offered = cycle;
      if (m_axi_wvalid && !w_waiting) w_offered = cycle;
      if (halt_pending && m_axi_arvalid && m_axi_arready && ar_offered > halt_now.start + HaltReach)
        halt_now.late_requests++;
      if (halt_pending && m_axi_awvalid && m_axi_awready && aw_offered > halt_now.start + HaltReach)
        halt_now.late_requests++;
      // a beat already on the bus keeps its strobes until taken, as AXI requires
      if (halt_pending && m_axi_wvalid && m_axi_wready && m_axi_wstrb != '0 &&
          w_offered > halt_now.start + HaltReach)
        halt_now.late_strobes++;
      ar_waiting = m_axi_arvalid && !m_axi_arready;
      aw_waiting = m_axi_awvalid && !m_axi_awready;
      w_waiting  = m_axi_wvalid && !m_axi_wready;

      if (irq && !irq_previous && probe_armed && probe_now.abort != 0) begin
        if (probe_now.irq == 0) probe_now.irq = cycle;
        probe_now.irq_rises++;
      end

      // a rise that the stray or start of frame may have caused leaves the end of the halt to the
      // status read
      if (irq && !irq_previous && halt_pending && !halt_by_status) begin
        if (probe_armed && probe_now.taken && cycle >= probe_now.taken_cycle + 2) begin
          halt_by_status = 1'b1;
        end else begin
          finish_halt(cycle, DrainBound);
        end
      end
      irq_previous = irq;
    end
  end

  // a stray goes to the memory model, and a start of frame is released from the pixel source
  function automatic void place_probe(longint unsigned rule_cycle);
    if (probe_now.kind == ProbeStray) begin
      u_memory.add_stray_at(probe_now.on_b, probe_now.id, rule_cycle);
    end else begin
      frame_release = rule_cycle;
    end
    probe_now.placed = 1'b1;
    probe_now.target = rule_cycle + 1;
  endfunction

  // a probe placed at a falling edge is offered at the next rising edge, and cycle already holds
  // the number of that edge. The halt's last response is the R or B handshake after which the
  // memory model holds nothing outstanding and no request is offered.
  always @(negedge clk) begin
    bit abort_write;
    bit status_read;
    bit r_real;
    bit b_real;
    bit handshake;
    int unsigned left;
    if (rst_n && probe_armed) begin
      abort_write = s_apb_psel && s_apb_pwrite && s_apb_paddr ==
          APB_ADDR_W'(tcn_reg_const("CTRL")) && (s_apb_pwdata & tcn_reg_const("CTRL_ABORT")) != 0;
      if (abort_write && !s_apb_penable && probe_now.setup == 0) begin
        probe_now.setup = cycle;
        if (!probe_now.from_drain) place_probe(cycle + 64'(probe_now.offset));
      end
      if (abort_write && s_apb_penable && s_apb_pready && probe_now.abort == 0) begin
        probe_now.abort = cycle;
      end

      r_real = m_axi_rvalid && m_axi_rready && !axi_r_stray;
      b_real = m_axi_bvalid && m_axi_bready && !axi_b_stray;
      left   = u_memory.outstanding() - int'(r_real && m_axi_rlast) - int'(b_real);
      if (probe_now.abort != 0 && (r_real || b_real) && left == 0 && !m_axi_arvalid &&
          !m_axi_awvalid) begin
        probe_now.drain  = cycle;
        probe_now.last_r = r_real;
        probe_now.last_b = b_real;
        if (probe_now.from_drain && !probe_now.placed) begin
          probe_now.placed_drain = cycle;
          place_probe(cycle + 64'(probe_now.offset) - 1);
        end
      end

      if (probe_now.kind == ProbeFrame) begin
        handshake = s_axis_tvalid && s_axis_tready && s_axis_tuser[0];
      end else if (probe_now.on_b) begin
        handshake = m_axi_bvalid && m_axi_bready && axi_b_stray;
      end else begin
        handshake = m_axi_rvalid && m_axi_rready && axi_r_stray;
      end
      if (!probe_now.taken && handshake) begin
        probe_now.taken = 1'b1;
        probe_now.taken_cycle = cycle;
        probe_now.taken_id = probe_now.on_b ? m_axi_bid : m_axi_rid;
      end

      status_read = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite &&
          s_apb_paddr == APB_ADDR_W'(tcn_reg_const("IRQ_STATUS"));
      if (status_read && (s_apb_prdata & tcn_reg_const(
              "IRQ_ABORTED"
          )) != 0 && probe_now.status == 0) begin
        probe_now.status = cycle;
      end
    end
  end

  // STATUS.HALTED reads 1 from the cycle after the ABORT's access cycle until the write that
  // clears the raised cause, and the specification holds s_axis_tready_o high while halted.
  // Sampled at the falling edge, so the port shows the cycle's settled value.
  always @(negedge clk) begin
    bit abort_access;
    bit clear_access;
    string writes;
    if (rst_n && watch_state != WatchOff) begin
      abort_access = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
          s_apb_paddr == APB_ADDR_W'(tcn_reg_const("CTRL")) &&
          (s_apb_pwdata & tcn_reg_const("CTRL_ABORT")) != 0;
      clear_access = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
          s_apb_paddr == APB_ADDR_W'(tcn_reg_const("IRQ_STATUS")) &&
          (s_apb_pwdata & tcn_reg_const("IRQ_ABORTED")) != 0;
      if (watch_state == WatchArmed) begin
        if (abort_access) begin
          watch_now.abort = cycle;
          watch_now.stalled = s_axis_tvalid && !s_axis_tready;
          watch_now.beats = u_source.beats_sent;
          watch_state = WatchOn;
        end
      end else begin
        watch_now.cycles++;
        if (u_memory.hold_writes && halt_pending) watch_now.held++;
        if (s_axis_tvalid) watch_now.offered++;
        if (!s_axis_tready) begin
          watch_now.low++;
          if (watch_now.first_low == 0) watch_now.first_low = cycle;
          if (watch_now.low <= WatchReported) begin
            writes = u_memory.hold_writes ? "held" : "released";
            fail($sformatf(
                 "s_axis_tready_o low in cycle %0d, %0d cycles after the ABORT access cycle %0d, with STATUS.HALTED set (tvalid %0b, writes %s)",
                 cycle,
                 cycle - watch_now.abort,
                 watch_now.abort,
                 s_axis_tvalid,
                 writes
                 ));
          end
        end
        if (clear_access && !halt_pending) begin
          watch_now.finish = cycle;
          finish_watch();
        end
      end
    end
  end

  // the halt must have met a held beat and drained with the writes held for long enough
  function automatic void finish_watch();
    string where;
    where = $sformatf("ready watch of the ABORT in cycle %0d", watch_now.abort);
    if (!watch_now.stalled) begin
      fail($sformatf("%s: no beat was held off with s_axis_tready_o low in the access cycle",
                     where));
    end
    if (watch_now.held < watch_now.min_held) begin
      fail($sformatf("%s: %0d cycles of the halt with the writes held, wanted %0d", where,
                     watch_now.held, watch_now.min_held));
    end
    if (watch_now.low > WatchReported) begin
      fail($sformatf("%s: s_axis_tready_o low in %0d cycles in all, the first %0d", where,
                     watch_now.low, watch_now.first_low));
    end
    ready_watches.push_back(watch_now);
    watch_state = WatchOff;
  endfunction

  // the only write in the memory model answered, with no AW or W offered
  function automatic bit last_write_response();
    int unsigned left;
    if (!(m_axi_bvalid && m_axi_bready && !axi_b_stray)) return 1'b0;
    left = u_memory.writes.size() + u_memory.responses.size() + u_memory.beats.size();
    return left == 1 && !m_axi_awvalid && !m_axi_wvalid;
  endfunction

  // reads, write traffic and irq_o during a completion watch
  always @(negedge clk) begin
    if (rst_n) begin
      if (s_apb_psel && !s_apb_penable) apb_setup = cycle;
      if (done_on) begin
        if (s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite) begin
          done_reads.push_back('{address: s_apb_paddr, data: s_apb_prdata, setup: apb_setup,
                                 access: cycle});
        end
        if (m_axi_awvalid && m_axi_awready) done_now.request = cycle;
        if (m_axi_bvalid && m_axi_bready && !axi_b_stray) done_now.any_response = cycle;
        if (last_write_response()) done_now.response = cycle;
        if (irq && done_now.irq == 0) done_now.irq = cycle;
      end
    end
  end

  // the first beat goes out at the edge that ends the cycle of the named start
  always_comb begin
    source_hold = stream_held && ingest_start_count < hold_count &&
        !(u_dut.jc_in_start && ingest_start_count + 1 == hold_count) ||
        frame_held && 64'(cycle) < frame_release;
  end

  // outputs are quiet in reset. In the first cycle after it every ready is high, and the
  // transfers offered at the next edge are taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      edges_since_reset = 0;
      if (s_axis_tready || s_apb_pready || irq) begin
        fail($sformatf("in reset: tready %0b pready %0b irq %0b", s_axis_tready, s_apb_pready, irq
             ));
      end
      if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready) begin
        fail($sformatf(
             "in reset: arvalid %0b awvalid %0b wvalid %0b rready %0b bready %0b",
             m_axi_arvalid,
             m_axi_awvalid,
             m_axi_wvalid,
             m_axi_rready,
             m_axi_bready
             ));
      end
    end else begin
      edges_since_reset++;
      if (access_check_armed && edges_since_reset <= 2 &&
          (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)) begin
        fail($sformatf(
             "request %0d cycles after reset with no job: arvalid %0b awvalid %0b wvalid %0b",
             edges_since_reset,
             m_axi_arvalid,
             m_axi_awvalid,
             m_axi_wvalid
             ));
      end
      if (access_check_armed && edges_since_reset == 1) begin
        if (!s_axis_tready || !m_axi_rready || !m_axi_bready) begin
          fail($sformatf(
               "first cycle after reset: tready %0b rready %0b bready %0b",
               s_axis_tready,
               m_axi_rready,
               m_axi_bready
               ));
        end
      end
      if (access_check_armed && edges_since_reset == 2) begin
        if (!(s_axis_tvalid && s_axis_tready)) begin
          fail($sformatf(
               "stream beat offered after reset not taken (tvalid %0b tready %0b)",
               s_axis_tvalid,
               s_axis_tready
               ));
        end
        if (!(m_axi_rvalid && m_axi_rready && axi_r_stray)) begin
          fail($sformatf(
               "R response offered after reset not taken (rvalid %0b rready %0b)",
               m_axi_rvalid,
               m_axi_rready
               ));
        end
        if (!(m_axi_bvalid && m_axi_bready && axi_b_stray)) begin
          fail($sformatf(
               "B response offered after reset not taken (bvalid %0b bready %0b)",
               m_axi_bvalid,
               m_axi_bready
               ));
        end
        access_check_armed = 1'b0;
      end
    end
  end
  // verilator lint_on BLKSEQ

  task automatic apb_write(logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] data,
                           bit expect_error);
    logic [APB_DATA_W-1:0] unused;
    logic error;
    bit timed_out;
    string seen;
    u_host.transfer(1'b1, address, data, 4'hf, ApbMaxWait, unused, error, timed_out);
    if (!timed_out && !error && address == APB_ADDR_W'(tcn_reg_const(
            "CTRL"
        )) && (data & tcn_reg_const(
            "CTRL_ABORT"
        )) != 0 && !halt_pending) begin
      start_halt(1'b0);
    end
    if (!timed_out && !error && address == APB_ADDR_W'(tcn_reg_const(
            "IRQ_STATUS"
        )) && (data & tcn_reg_const(
            "IRQ_AXI_ERROR"
        )) != 0) begin
      u_memory.rearm_error_capture();
    end
    if (timed_out) fail($sformatf("APB write to %03h never completed", address));
    else if (error != expect_error) begin
      seen = error ? "PSLVERR, expected OKAY" : "OKAY, expected PSLVERR";
      fail($sformatf("APB write %08h to %03h answered %s", data, address, seen));
    end
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                          output bit ok);
    logic error;
    bit   timed_out;
    u_host.transfer(1'b0, address, '0, 4'h0, ApbMaxWait, data, error, timed_out);
    ok = 1'b1;
    if (timed_out) begin
      fail($sformatf("APB read of %03h never completed", address));
      ok = 1'b0;
    end else if (error) begin
      fail($sformatf("APB read of %03h answered PSLVERR", address));
      ok = 1'b0;
    end
  endtask

  function automatic void note_reset();
    resets.push_back('{by_error: 1'b0, start: cycle, irq: 0, last_traffic: 0, drain: 0,
                     reads: u_memory.reads.size(),
                     writes: u_memory.writes.size() + u_memory.responses.size(),
                     owed_beats: u_memory.owed_write_beats(), merging: merge_active,
                     late_requests: 0, late_strobes: 0, stream_beats: u_source.beats_left()});
  endfunction

  task automatic apply_reset(int unsigned cycles);
    @(posedge clk);
    if (commands_started) note_reset();
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // the APB setup phase shares the edge that releases the reset. Stream and AXI responses are
  // offered from the next edge, the earliest that AMBA allows.
  task automatic reset_with_access(int unsigned cycles, string stream_path);
    logic [APB_DATA_W-1:0] data;
    logic error;
    bit timed_out;
    int problems;

    @(posedge clk);
    note_reset();
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    u_memory.add_stray(1'b0, ProbeId);
    u_memory.add_stray(1'b1, ProbeId);
    u_source.append_file(stream_path, problems);
    if (problems != 0) fail($sformatf("%s has %0d bad lines", stream_path, problems));
    access_check_armed = 1'b1;
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      u_host.transfer(1'b1, APB_ADDR_W'(tcn_reg_const("DESC_JOB_ID")), ProbeJobId, 4'hf, ApbMaxWait,
                      data, error, timed_out);
    join
    if (timed_out || error || u_host.wait_states != 0) begin
      fail($sformatf(
           "APB write in the first cycle after reset: error %0b, %0d wait states",
           error,
           u_host.wait_states
           ));
    end
    u_host.transfer(1'b0, APB_ADDR_W'(tcn_reg_const("DESC_JOB_ID")), '0, 4'h0, ApbMaxWait, data,
                    error, timed_out);
    if (timed_out || error || u_host.wait_states != 0 || data != ProbeJobId) begin
      fail($sformatf(
           "APB read after reset: %08h, error %0b, %0d wait states", data, error, u_host.wait_states
           ));
    end
    while (access_check_armed) @(posedge clk);
  endtask

  task automatic check_error_capture();
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    logic [APB_DATA_W-1:0] expected;
    bit ok;
    int client;
    int region;

    if (!u_memory.first_error.valid) begin
      fail("no error response was sent to capture");
      return;
    end
    region = -1;
    foreach (settings.regions[i]) begin
      if (u_memory.first_error.address >= settings.regions[i].base &&
          u_memory.first_error.address - settings.regions[i].base < settings.regions[i].bytes)
        region = i;
    end
    if (region < 0) begin
      fail($sformatf("error address %010h is in no job buffer", u_memory.first_error.address));
      return;
    end
    client = u_memory.first_error.on_b ? settings.regions[region].write_client :
        settings.regions[region].read_client;
    expected = 32'h1 | (32'(u_memory.first_error.on_b) << 1) |
        (32'(u_memory.first_error.resp) << 2) | (32'(settings.regions[region].tag & 3) << 4) |
        (32'(client & 7) << 8) | (32'(settings.regions[region].job_id & 16'hffff) << 16);

    apb_read(APB_ADDR_W'(tcn_reg_const("ERR_INFO")), info, ok);
    if (ok && info != expected) begin
      fail($sformatf(
           "ERR_INFO reads %08h, expected %08h (%s, resp %0d, client %0d, tag %0d, job %04h)",
           info,
           expected,
           u_memory.first_error.on_b ? "B" : "R",
           u_memory.first_error.resp,
           client,
           settings.regions[region].tag,
           settings.regions[region].job_id
           ));
    end
    apb_read(APB_ADDR_W'(tcn_reg_const("ERR_ADDR_LO")), low, ok);
    if (ok && low != u_memory.first_error.address[31:0]) begin
      fail($sformatf(
           "ERR_ADDR_LO reads %08h, expected %08h", low, u_memory.first_error.address[31:0]));
    end
    apb_read(APB_ADDR_W'(tcn_reg_const("ERR_ADDR_HI")), high, ok);
    if (ok && high != 32'(u_memory.first_error.address[39:32])) begin
      fail($sformatf(
           "ERR_ADDR_HI reads %08h, expected %08h", high, 32'(u_memory.first_error.address[39:32])
           ));
    end
  endtask

  // refused writes are repeated until the stage has started its COUNT-th job and for a few writes
  // more, and the distance from that start to the next write is recorded, so a case can place a
  // write on the shadow load itself.
  task automatic write_until_start(bit merge, int unsigned count, logic [APB_ADDR_W-1:0] address,
                                   logic [APB_DATA_W-1:0] data, longint unsigned timeout);
    longint unsigned start;
    longint unsigned started_at;
    longint unsigned accesses[$];
    int unsigned after;

    start = cycle;
    after = 0;
    while (after < UntilExtraWrites && cycle - start < timeout) begin
      apb_write(address, data, 1'b1);
      accesses.push_back(cycle);
      if ((merge ? merge_starts.size() : ingest_starts.size()) >= count) after++;
    end
    if (after == 0) begin
      fail($sformatf(
           "%s start %0d not seen within %0d cycles", merge ? "merge" : "ingest", count, timeout));
      return;
    end
    started_at = merge ? merge_starts[count-1] : ingest_starts[count-1];
    foreach (accesses[i]) begin
      if (accesses[i] >= started_at) begin
        until_offsets.push_back(accesses[i] - started_at);
        break;
      end
    end
  endtask

  task automatic check_error_count();
    logic [APB_DATA_W-1:0] data;
    bit ok;
    apb_read(APB_ADDR_W'(tcn_reg_const("AXI_ERRORS")), data, ok);
    if (ok && data != u_memory.error_responses) begin
      fail($sformatf(
           "AXI_ERRORS reads %0d after %0d error responses", data, u_memory.error_responses));
    end
  endtask

  // a write burst is outstanding until its B response
  function automatic int bursts_outstanding(bit writes);
    return writes ? u_memory.writes.size() + u_memory.responses.size() : u_memory.reads.size();
  endfunction

  task automatic run_commands(string path);
    int fd;
    int line_number;
    int problems;
    string line;
    string command;
    string name;
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] third;
    logic [31:0] fourth;
    logic [31:0] fifth;
    string channel;
    logic [APB_DATA_W-1:0] data;
    longint unsigned start;
    longint unsigned held_beat;
    bit ok;
    bit matched;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end

    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      line = chomp(line);
      if (is_blank(line)) continue;
      void'($sscanf(line, "%s", command));
      current_command = $sformatf("apb.txt:%0d '%s'", line_number, line);

      case (command)
        "W", "WE": begin
          if ($sscanf(line, "%s %h %h", command, first, second) != 3) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          apb_write(APB_ADDR_W'(first), second, command == "WE");
        end

        "R": begin
          if ($sscanf(line, "%s %h %h %h", command, first, second, third) != 4) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          apb_read(APB_ADDR_W'(first), data, ok);
          if (ok && (data & third) != second) begin
            fail($sformatf(
                 "apb.txt:%0d: read %08h from %03h, expected %08h under mask %08h",
                 line_number,
                 data,
                 APB_ADDR_W'(first),
                 second,
                 third
                 ));
          end
        end

        "POLL": begin
          if ($sscanf(line, "%s %h %h %h %d", command, first, second, third, fourth) != 5) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start   = cycle;
          matched = 1'b0;
          do begin
            apb_read(APB_ADDR_W'(first), data, ok);
            matched = ok && (data & second) == third;
          end while (ok && !matched && cycle - start < 64'(fourth));
          if (ok && !matched) begin
            fail($sformatf(
                 "apb.txt:%0d: %03h read %08h, still not %08h under mask %08h after %0d cycles",
                 line_number,
                 APB_ADDR_W'(first),
                 data,
                 third,
                 second,
                 fourth
                 ));
          end
        end

        "WAIT_IRQ": begin
          if ($sscanf(line, "%s %d", command, first) != 2) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start = cycle;
          while (!irq && cycle - start < 64'(first)) @(posedge clk);
          if (!irq)
            fail($sformatf("apb.txt:%0d: no interrupt within %0d cycles", line_number, first));
        end

        "DELAY": begin
          if ($sscanf(line, "%s %d", command, first) != 2) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          repeat (first) @(posedge clk);
        end

        "STREAM": begin
          if ($sscanf(line, "%s %d", command, first) != 2) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          u_source.append_file($sformatf("%s/stream_%0d.txt", case_dir, first), problems);
          if (problems != 0) fail($sformatf("stream_%0d.txt has %0d bad lines", first, problems));
        end

        "STREAM_ON_START": begin
          if ($sscanf(line, "%s %d %d", command, first, second) != 3) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          if (u_source.busy() || ingest_start_count >= first) begin
            fail($sformatf(
                 "apb.txt:%0d: source busy or ingest start %0d already seen", line_number, first));
            continue;
          end
          hold_count  = first;
          stream_held = 1'b1;
          u_source.append_file($sformatf("%s/stream_%0d.txt", case_dir, second), problems);
          if (problems != 0) fail($sformatf("stream_%0d.txt has %0d bad lines", second, problems));
        end

        "WAIT_STREAM_HELD": begin
          if ($sscanf(line, "%s %d %d", command, first, second) != 3) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start = cycle;
          while (!(u_source.starts_sent == 64'(first) && u_source.presenting && !s_axis_tready) &&
                 cycle - start < 64'(second)) begin
            @(posedge clk);
          end
          held_beat = u_source.beats_sent;
          if (u_source.starts_sent != 64'(first) || !u_source.presenting || s_axis_tready) begin
            fail($sformatf(
                 "apb.txt:%0d: stream never held after start of frame %0d", line_number, first));
          end
        end

        "CHECK_STREAM_HELD": begin
          if (!u_source.presenting || u_source.beats_sent != held_beat) begin
            fail($sformatf("apb.txt:%0d: the held beat was taken before this point", line_number));
          end
        end

        "STREAM_WAIT": begin
          while (u_source.busy()) @(posedge clk);
        end

        "RESET": begin
          if ($sscanf(line, "%s %d", command, first) != 2) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          apply_reset(first);
        end

        "RESET_ACCESS": begin
          if ($sscanf(line, "%s %d %d", command, first, second) != 3) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          reset_with_access(first, $sformatf("%s/stream_%0d.txt", case_dir, second));
        end

        "WAIT_READS", "WAIT_WRITES": begin
          if ($sscanf(line, "%s %d %d", command, first, second) != 3) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start = cycle;
          while (bursts_outstanding(
              command == "WAIT_WRITES"
          ) < int'(first) && cycle - start < 64'(second)) begin
            @(posedge clk);
          end
          if (bursts_outstanding(command == "WAIT_WRITES") < int'(first)) begin
            fail($sformatf(
                 "apb.txt:%0d: %0d %s outstanding, never %0d",
                 line_number,
                 bursts_outstanding(
                     command == "WAIT_WRITES"
                 ),
                 command == "WAIT_WRITES" ? "writes" : "reads",
                 first
                 ));
          end
        end

        "WAIT_OWED": begin
          if ($sscanf(line, "%s %d %d", command, first, second) != 3) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start = cycle;
          while (u_memory.owed_write_beats() < first && cycle - start < 64'(second)) begin
            @(posedge clk);
          end
          if (u_memory.owed_write_beats() < first) begin
            fail($sformatf(
                 "apb.txt:%0d: %0d W beats owed, never %0d",
                 line_number,
                 u_memory.owed_write_beats(),
                 first
                 ));
          end
        end

        "HALT_WAIT": begin
          if ($sscanf(line, "%s %d", command, first) != 2) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start = cycle;
          while (halt_pending && cycle - start < 64'(first)) @(posedge clk);
          if (halt_pending) begin
            fail($sformatf(
                 "apb.txt:%0d: halt not finished after %0d cycles (%s)",
                 line_number,
                 first,
                 u_memory.traffic_state()
                 ));
          end else if (halts.size() == 0) begin
            fail($sformatf("apb.txt:%0d: no halt was started", line_number));
          end
        end

        "WE_UNTIL": begin
          if ($sscanf(
                  line, "%s %s %d %h %h %d", command, name, first, second, third, fourth
              ) != 6 || !(name inside {"ingest", "merge"})) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          write_until_start(name == "merge", first, APB_ADDR_W'(second), third, 64'(fourth));
        end

        "CHECK_ERR": check_error_capture();

        "CHECK_AXI_ERRORS": check_error_count();

        "STRAY_HALT": begin
          if ($sscanf(
                  line,
                  "%s %s %d %s %d %d %d %d",
                  command,
                  channel,
                  first,
                  name,
                  second,
                  third,
                  fourth,
                  fifth
              ) != 8 || !(channel inside {"R", "B"}) || !(name inside {"abort", "drain"}) ||
                  first > 15 || (name == "drain" && second == 0)) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          stray_halt(channel == "B", AXI_ID_W'(first), name == "drain", second, third, fourth,
                     64'(fifth));
        end

        "FRAME_HALT": begin
          if ($sscanf(
                  line, "%s %s %d %d %d %d %d", command, name, first, second, third, fourth, fifth
              ) != 7) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          frame_halt(name, first, $sformatf("%s/stream_%0d.txt", case_dir, second), third, fourth,
                     64'(fifth));
        end

        "HOLD_WRITES": begin
          if ($sscanf(line, "%s %d", command, first) != 2 || first > 1) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          u_memory.hold_writes = first[0];
        end

        "READY_WATCH": begin
          if ($sscanf(line, "%s %d", command, first) != 2) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          if (watch_state != WatchOff || halt_pending) begin
            fail($sformatf(
                 "apb.txt:%0d: a ready watch or a halt is already in progress", line_number));
            continue;
          end
          watch_now = '{min_held: first, default: '0};
          watch_state = WatchArmed;
        end

        "WRITE_LATENCY": begin
          if ($sscanf(line, "%s %d", command, first) != 2) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          u_memory.write_latency = first;
        end

        "DONE_READ": begin
          if ($sscanf(line, "%s %h %h %h %h", command, first, second, third, fourth) != 5) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          done_registers.push_back('{address: APB_ADDR_W'(first), mask: second,
                                     old_value: third & second, new_value: fourth & second});
        end

        "DONE_WATCH": begin
          if ($sscanf(line, "%s %h %d %d", command, first, second, third) != 4) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          done_watch(APB_ADDR_W'(first), second, 64'(third));
        end

        "READ_AFTER_LAST_BEAT": begin
          if ($sscanf(line, "%s %h %h %h %d", command, first, second, third, fourth) != 5) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          read_after_last_beat(APB_ADDR_W'(first), second, third, 64'(fourth));
        end

        "MARK": begin
          if ($sscanf(line, "%s %s", command, name) != 2) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          mark_names.push_back(name);
          mark_cycles.push_back(cycle);
        end

        "END": break;

        default: fail($sformatf("apb.txt:%0d: unknown command '%s'", line_number, line));
      endcase
    end
    $fclose(fd);
    commands_done = 1'b1;
  endtask

  function automatic void probe_disarm();
    probe_armed = 1'b0;
    u_memory.strays_on_time = 1'b0;
    frame_held = 1'b0;
  endfunction

  // One abort against the stray or start of frame set up in probe_now, which the monitor places
  // once it sees the CTRL write or the halt's last outstanding response. The task waits for irq_o,
  // reads IRQ_STATUS until ABORTED is set and writes back the value read or ABORTED alone. Once
  // the probe has been taken and its count has had time to settle, it reads COUNT_NAME into the
  // probe's count and IRQ_STATUS into STATUS. An abort that starts no halt disarms the probe.
  task automatic probe_halt(string where, int unsigned min_reads, int unsigned min_writes,
                            bit clear_all, string count_name, longint unsigned timeout,
                            output logic [APB_DATA_W-1:0] status);
    logic [APB_DATA_W-1:0] aborted;
    logic [APB_DATA_W-1:0] count;
    longint unsigned start;
    bit ok;

    aborted = tcn_reg_const("IRQ_ABORTED");
    status = '0;
    probe_armed = 1'b1;
    apb_write(APB_ADDR_W'(tcn_reg_const("CTRL")), tcn_reg_const("CTRL_ABORT"), 1'b0);
    if (!halt_pending) begin
      fail($sformatf("%s: the abort started no halt", where));
      probe_disarm();
      return;
    end
    probe_now.reads  = halt_now.reads;
    probe_now.writes = halt_now.writes;
    if (halt_now.reads < min_reads || halt_now.writes < min_writes) begin
      fail($sformatf(
           "%s: %0d reads and %0d writes outstanding at the abort, wanted %0d and %0d",
           where,
           halt_now.reads,
           halt_now.writes,
           min_reads,
           min_writes
           ));
    end

    // the abort's cause
    start = cycle;
    while (!irq && cycle - start < timeout) @(posedge clk);
    do begin
      apb_read(APB_ADDR_W'(tcn_reg_const("IRQ_STATUS")), status, ok);
      probe_now.causes_seen |= status;
    end while (ok && (status & aborted) == '0 && cycle - start < timeout);
    if ((status & aborted) == '0) begin
      fail($sformatf("%s: ABORTED not raised within %0d cycles", where, timeout));
    end else if (halt_pending) begin
      finish_halt(probe_now.status, DrainBound + StatusPoll);
    end
    if (halts.size() != 0) probe_now.halt_end = halts[$].irq;
    apb_write(APB_ADDR_W'(tcn_reg_const("IRQ_STATUS")), clear_all ? status : aborted, 1'b0);

    // a start of frame also waits for the rest of its stream
    while ((!probe_now.taken || probe_now.kind == ProbeFrame && u_source.busy()) &&
           cycle - start < timeout) begin
      @(posedge clk);
    end
    repeat (ProbeSettle) @(posedge clk);
    apb_read(APB_ADDR_W'(tcn_reg_const(count_name)), count, ok);
    apb_read(APB_ADDR_W'(tcn_reg_const("IRQ_STATUS")), status, ok);
    probe_now.causes_seen |= status;
    probe_now.count = count;
  endtask

  function automatic void check_probe_placed(string where, string what);
    if (!probe_now.placed) begin
      fail($sformatf(
           "%s: no %s seen to place the %s against",
           where,
           probe_now.from_drain ? "last outstanding response" : "abort",
           what
           ));
    end else if (!probe_now.taken) begin
      fail($sformatf("%s: the %s was never taken", where, what));
    end else if (probe_now.taken_cycle != probe_now.target) begin
      fail($sformatf(
           "%s: the %s was taken in cycle %0d, placed for %0d",
           where,
           what,
           probe_now.taken_cycle,
           probe_now.target
           ));
    end
    if (probe_now.abort != probe_now.setup + 1) begin
      fail($sformatf(
           "%s: the ABORT write took %0d wait states", where, probe_now.abort - probe_now.setup - 1
           ));
    end
    if (probe_now.from_drain && probe_now.drain != probe_now.placed_drain) begin
      fail($sformatf(
           "%s: the last outstanding response moved from cycle %0d to %0d",
           where,
           probe_now.placed_drain,
           probe_now.drain
           ));
    end
  endfunction

  // every cause cleared, so irq_o must fall
  task automatic finish_probe(string where, logic [APB_DATA_W-1:0] status);
    bit ok;
    apb_write(APB_ADDR_W'(tcn_reg_const("IRQ_STATUS")), status, 1'b0);
    apb_read(APB_ADDR_W'(tcn_reg_const("IRQ_STATUS")), status, ok);
    if (ok && status != '0) begin
      fail($sformatf("%s: IRQ_STATUS reads %08h once cleared", where, status));
    end else if (irq) begin
      fail($sformatf("%s: irq_o high with every cause cleared", where));
    end

    if (probe_now.kind == ProbeStray) stray_halts.push_back(probe_now);
    else frame_halts.push_back(probe_now);
    probe_disarm();
  endtask

  // One abort with one stray taken OFFSET cycles after the abort's access cycle, or after the
  // halt's last outstanding response. The case enables every cause beforehand, and the count is
  // checked against the strays the memory model sent since the last reset.
  task automatic stray_halt(bit on_b, logic [AXI_ID_W-1:0] id, bit from_drain, int unsigned offset,
                            int unsigned min_reads, int unsigned min_writes,
                            longint unsigned timeout);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] protocol;
    int unsigned sent_before;
    string where;

    protocol = tcn_reg_const("IRQ_PROTOCOL_ERROR");
    where =
        $sformatf("stray %s at %s+%0d", on_b ? "B" : "R", from_drain ? "drain" : "abort", offset);
    if (halt_pending) begin
      fail($sformatf("%s: a halt is already in progress", where));
      return;
    end
    if (irq) fail($sformatf("%s: irq_o high before the abort", where));

    probe_now = '{
        kind: ProbeStray,
        on_b: on_b,
        id: id,
        from_drain: from_drain,
        offset: offset,
        default: '0
    };
    sent_before = u_memory.strays_since_reset;
    u_memory.strays_on_time = 1'b1;
    probe_halt(where, min_reads, min_writes, 1'b1, "PROTO_ERRORS", timeout, status);
    if (!probe_armed) return;
    probe_now.expected = u_memory.strays_since_reset;
    probe_now.cause = (probe_now.causes_seen & protocol) != '0;

    check_probe_placed(where, "stray");
    if (u_memory.strays_since_reset != sent_before + 1) begin
      fail($sformatf(
           "%s: %0d strays sent, expected one", where, u_memory.strays_since_reset - sent_before));
    end
    if (probe_now.count != probe_now.expected || !probe_now.cause) begin
      fail($sformatf(
           "%s (cycle %0d, id %0d): PROTO_ERRORS reads %0d, expected %0d; PROTOCOL_ERROR %s",
           where,
           probe_now.taken_cycle,
           probe_now.taken_id,
           probe_now.count,
           probe_now.expected,
           probe_now.cause ? "raised" : "never raised"
           ));
    end
    if ((status & protocol) != '0 && !irq) begin
      fail($sformatf("%s: irq_o low with PROTOCOL_ERROR set and enabled", where));
    end
    finish_probe(where, status);
  endtask

  // One abort with one start of frame taken OFFSET cycles after the abort's access cycle. The
  // case enables every cause beforehand and gives the frames the block must drop for it.
  task automatic frame_halt(string name, int unsigned offset, string stream_path,
                            int unsigned expected, int unsigned min_writes,
                            longint unsigned timeout);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] count_before;
    logic [APB_DATA_W-1:0] dropped_cause;
    logic [APB_DATA_W-1:0] wanted;
    int problems;
    bit ok;
    string where;

    dropped_cause = tcn_reg_const("IRQ_FRAME_DROPPED");
    where = $sformatf("%s start of frame at abort+%0d", name, offset);
    if (halt_pending || u_source.busy()) begin
      fail($sformatf("%s: a halt is in progress or the pixel source is busy", where));
      return;
    end
    if (irq) fail($sformatf("%s: irq_o high before the abort", where));
    apb_read(APB_ADDR_W'(tcn_reg_const("FRAMES_DROPPED")), count_before, ok);
    if (!ok) return;

    // the frame waits in the pixel source until the abort's setup cycle places it
    probe_now = '{
        kind: ProbeFrame,
        name: name,
        offset: offset,
        expected: expected,
        default: '0
    };
    frame_release = '1;
    frame_held = 1'b1;
    u_source.append_file(stream_path, problems);
    if (problems != 0) fail($sformatf("%s has %0d bad lines", stream_path, problems));

    // ABORTED alone is cleared, so that FRAME_DROPPED stays to be read
    probe_halt(where, 0, min_writes, 1'b0, "FRAMES_DROPPED", timeout, status);
    if (!probe_armed) return;
    probe_now.count -= count_before;
    probe_now.cause = (status & dropped_cause) != '0;
    wanted = expected != 0 ? dropped_cause : '0;

    check_probe_placed(where, "start of frame");
    if (probe_now.count != expected) begin
      fail($sformatf(
           "%s (cycle %0d): FRAMES_DROPPED rose by %0d, expected %0d",
           where,
           probe_now.taken_cycle,
           probe_now.count,
           expected
           ));
    end
    if ((status & IrqCauses) != wanted) begin
      fail($sformatf(
           "%s (cycle %0d): IRQ_STATUS reads %08h with ABORTED cleared, expected %08h",
           where,
           probe_now.taken_cycle,
           status,
           wanted
           ));
    end
    if ((status & IrqCauses) != '0 && !irq) begin
      fail($sformatf("%s: irq_o low with IRQ_STATUS %08h and every cause enabled", where, status));
    end
    finish_probe(where, status);
  endtask

  // reads of the DONE_READ registers, starting OFFSET cycles after every write response that
  // leaves no write outstanding, until irq_o rises. The pinned register is read twice, so that its
  // two reads can be placed on either side of the completion.
  task automatic done_watch(logic [APB_ADDR_W-1:0] pinned, int unsigned offset,
                            longint unsigned timeout);
    logic [APB_ADDR_W-1:0] addresses[$];
    logic [APB_DATA_W-1:0] data[$];
    longint unsigned start;
    bit known;
    bit failed;

    known = 1'b0;
    foreach (done_registers[i]) if (done_registers[i].address == pinned) known = 1'b1;
    if (!known || offset == 0) begin
      fail($sformatf("done watch: %03h is no DONE_READ register or the offset is 0", pinned));
      return;
    end
    if (irq) begin
      fail("done watch: irq_o already high when armed");
      return;
    end
    addresses.push_back(pinned);
    addresses.push_back(pinned);
    foreach (done_registers[i]) begin
      if (done_registers[i].address != pinned) addresses.push_back(done_registers[i].address);
    end

    done_now = '{pinned: pinned, offset: offset, straddle: StraddleNone, default: '0};
    done_reads.delete();
    done_on = 1'b1;
    start = cycle;
    while (!irq && cycle - start < timeout) begin
      @(negedge clk);
      if (!irq && last_write_response()) begin
        repeat (offset - 1) @(posedge clk);
        u_host.read_sequence(addresses, ApbMaxWait, data, failed);
        if (failed) fail("done watch: a register read failed or answered PSLVERR");
      end
    end
    repeat (2) @(negedge clk);
    done_on = 1'b0;
    finish_done_watch(timeout);
    done_registers.delete();
  endtask

  function automatic string straddle_name(straddle_t kind);
    case (kind)
      StraddleBefore: return "before";
      StraddleAfter: return "after";
      default: return "none";
    endcase
  endfunction

  function automatic void finish_done_watch(longint unsigned timeout);
    string where;
    longint unsigned completion;
    logic [APB_DATA_W-1:0] value;
    straddle_t kind;
    int found;

    where = $sformatf("done watch %0d (pinned %03h at +%0d)", done_watches.size(), done_now.pinned,
                      done_now.offset);
    if (done_now.irq == 0 || done_now.response == 0) begin
      fail($sformatf("%s: no completion within %0d cycles (last response %0d, irq_o %0d)", where,
                     timeout, done_now.response, done_now.irq));
      done_watches.push_back(done_now);
      return;
    end
    completion = done_now.response + DoneCycle;
    if (done_now.any_response != done_now.response) begin
      fail($sformatf("%s: a write response in cycle %0d followed the last one in cycle %0d", where,
                     done_now.any_response, done_now.response));
    end
    if (done_now.irq != completion + DoneIrqLag) begin
      fail($sformatf(
           "%s: irq_o rose in cycle %0d, %0d cycles after the last write response in cycle %0d, expected %0d",
           where,
           done_now.irq,
           done_now.irq - done_now.response,
           done_now.response,
           DoneCycle + DoneIrqLag
           ));
    end

    // reads from the job's last AW on
    foreach (done_reads[i]) begin
      if (done_reads[i].access <= done_now.request) continue;
      found = -1;
      foreach (done_registers[j]) if (done_registers[j].address == done_reads[i].address) found = j;
      if (found < 0) continue;
      done_now.checked++;
      value = done_reads[i].data & done_registers[found].mask;
      if (done_reads[i].address == done_now.pinned &&
          (done_reads[i].setup == done_now.response + 64'(done_now.offset) ||
           done_reads[i].setup == done_now.response + 64'(done_now.offset) + 2)) begin
        done_now.pinned_reads++;
      end

      if (done_reads[i].access <= completion) begin
        if (value != done_registers[found].old_value) begin
          fail($sformatf(
               "%s: %03h read %08h in access cycle %0d, %0d after the last response, expected %08h before the completion",
               where,
               done_reads[i].address,
               value,
               done_reads[i].access,
               done_reads[i].access - done_now.response,
               done_registers[found].old_value
               ));
        end
      end else if (done_reads[i].setup > completion) begin
        if (value != done_registers[found].new_value) begin
          fail($sformatf(
               "%s: %03h read %08h with setup cycle %0d, %0d after the last response, expected %08h after the completion",
               where,
               done_reads[i].address,
               value,
               done_reads[i].setup,
               done_reads[i].setup - done_now.response,
               done_registers[found].new_value
               ));
        end
      end else begin
        // reads set up in the completion cycle must all show the same side
        kind = value == done_registers[found].old_value ? StraddleBefore :
            value == done_registers[found].new_value ? StraddleAfter : StraddleNone;
        if (kind == StraddleNone) begin
          fail($sformatf("%s: %03h read %08h in the completion cycle, expected %08h or %08h", where,
                         done_reads[i].address, value, done_registers[found].old_value,
                         done_registers[found].new_value));
        end else if (done_straddle == StraddleNone) begin
          done_straddle = kind;
          done_straddle_first = $sformatf("%03h in done watch %0d", done_reads[i].address,
                                          done_watches.size());
        end else if (kind != done_straddle) begin
          fail($sformatf(
               "%s: %03h read with its setup in the completion cycle shows the registers %s the completion, %s showed them %s it",
               where,
               done_reads[i].address,
               straddle_name(kind),
               done_straddle_first,
               straddle_name(done_straddle)
               ));
        end
        done_now.straddle = kind;
      end
    end
    if (done_now.pinned_reads != 2) begin
      fail($sformatf("%s: %0d of the two reads of %03h placed after the last response were made",
                     where, done_now.pinned_reads, done_now.pinned));
    end
    done_watches.push_back(done_now);
  endfunction

  // one read with its setup phase in the cycle after the pixel source's last beat is taken
  task automatic read_after_last_beat(logic [APB_ADDR_W-1:0] address,
                                      logic [APB_DATA_W-1:0] expected, logic [APB_DATA_W-1:0] mask,
                                      longint unsigned timeout);
    logic [APB_DATA_W-1:0] data;
    longint unsigned start;
    longint unsigned beat;
    bit ok;

    if (!u_source.busy()) begin
      fail("read after the last beat: the pixel source has nothing to send");
      return;
    end
    start = cycle;
    beat  = 0;
    while (beat == 0 && cycle - start < timeout) begin
      @(negedge clk);
      if (s_axis_tvalid && s_axis_tready && u_source.presenting && u_source.beats_left() == 1) begin
        beat = cycle;
      end
    end
    if (beat == 0) begin
      fail($sformatf("read after the last beat: the last beat was not taken within %0d cycles",
                     timeout));
      return;
    end

    apb_read(address, data, ok);
    last_beat_reads.push_back('{beat: beat, setup: apb_setup, data: data});
    if (apb_setup != beat + 1) begin
      fail($sformatf("read after the last beat in cycle %0d had its setup in cycle %0d", beat,
                     apb_setup));
    end
    if (ok && (data & mask) != expected) begin
      fail($sformatf(
           "%03h read %08h with its setup in the cycle after the last beat in cycle %0d, expected %08h under mask %08h",
           address,
           data,
           beat,
           expected,
           mask
           ));
    end
  endtask

  // a stray response must be counted by the block exactly once.
  task automatic check_strays();
    logic [APB_DATA_W-1:0] data;
    bit ok;
    if (u_memory.strays_pending() != 0) begin
      fail($sformatf("%0d stray responses were never sent", u_memory.strays_pending()));
    end
    if (u_memory.strays_total == 0) return;
    apb_read(APB_ADDR_W'(tcn_reg_const("PROTO_ERRORS")), data, ok);
    if (ok && data != u_memory.strays_since_reset) begin
      fail($sformatf("PROTO_ERRORS reads %0d after %0d strays", data, u_memory.strays_since_reset));
    end
  endtask

  function automatic void write_probe(int fd, string prefix, halt_probe_t probe, string count,
                                      string cause);
    string last;
    $fwrite(fd, "%s_reads %0d\n", prefix, probe.reads);
    $fwrite(fd, "%s_writes %0d\n", prefix, probe.writes);
    $fwrite(fd, "%s_abort %0d\n", prefix, probe.abort);
    $fwrite(fd, "%s_taken %0d\n", prefix, probe.taken_cycle);
    $fwrite(fd, "%s_after_abort %0d\n", prefix, longint'(probe.taken_cycle - probe.abort));
    if (probe.drain != 0) begin
      last = probe.last_r ? "R" : "";
      if (probe.last_b) last = {last, "B"};
      $fwrite(fd, "%s_last %s\n", prefix, last);
      $fwrite(fd, "%s_after_last %0d\n", prefix,
              longint'(probe.taken_cycle) - longint'(probe.drain));
    end
    $fwrite(fd, "%s_end %0d\n", prefix, probe.halt_end);
    $fwrite(fd, "%s_after_end %0d\n", prefix,
            longint'(probe.taken_cycle) - longint'(probe.halt_end));
    $fwrite(fd, "%s_irq %0d\n", prefix, probe.irq);
    $fwrite(fd, "%s_after_irq %0d\n", prefix, longint'(probe.taken_cycle) - longint'(probe.irq));
    $fwrite(fd, "%s_irq_rises %0d\n", prefix, probe.irq_rises);
    $fwrite(fd, "%s_%s %0d\n", prefix, count, probe.count);
    $fwrite(fd, "%s_expected %0d\n", prefix, probe.expected);
    $fwrite(fd, "%s_%s %0d\n", prefix, cause, probe.cause);
  endfunction

  task automatic write_results(string path, longint unsigned mismatches);
    int fd;
    string prefix;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("tb: cannot write %s", path);
      return;
    end
    $fwrite(fd, "cycles %0d\n", cycle);
    $fwrite(fd, "rd_bytes %0d\n", u_memory.rd_bytes);
    $fwrite(fd, "wr_bytes %0d\n", u_memory.wr_bytes);
    $fwrite(fd, "rd_bursts %0d\n", u_memory.rd_bursts);
    $fwrite(fd, "wr_bursts %0d\n", u_memory.wr_bursts);
    foreach (mark_names[i]) $fwrite(fd, "%s %0d\n", mark_names[i], mark_cycles[i]);
    foreach (merge_starts[i]) $fwrite(fd, "merge_start_%0d %0d\n", i, merge_starts[i]);
    foreach (merge_dones[i]) $fwrite(fd, "merge_done_%0d %0d\n", i, merge_dones[i]);
    foreach (until_offsets[i]) $fwrite(fd, "until_%0d_offset %0d\n", i, until_offsets[i]);
    foreach (first_beat_cycles[i]) begin
      $fwrite(fd, "on_start_%0d_wait %0d\n", i, first_beat_cycles[i] - release_cycles[i]);
    end
    if (u_memory.strays_total != 0) $fwrite(fd, "strays %0d\n", u_memory.strays_total);
    foreach (halts[i]) begin
      $fwrite(fd, "halt_%0d_cause %s\n", i, halts[i].by_error ? "error" : "abort");
      $fwrite(fd, "halt_%0d_start %0d\n", i, halts[i].start);
      $fwrite(fd, "halt_%0d_irq %0d\n", i, halts[i].irq);
      $fwrite(fd, "halt_%0d_drain %0d\n", i, halts[i].drain);
      $fwrite(fd, "halt_%0d_reads %0d\n", i, halts[i].reads);
      $fwrite(fd, "halt_%0d_writes %0d\n", i, halts[i].writes);
      $fwrite(fd, "halt_%0d_owed_beats %0d\n", i, halts[i].owed_beats);
      $fwrite(fd, "halt_%0d_merging %0d\n", i, halts[i].merging);
      $fwrite(fd, "halt_%0d_late_requests %0d\n", i, halts[i].late_requests);
      $fwrite(fd, "halt_%0d_late_strobes %0d\n", i, halts[i].late_strobes);
    end
    if (halt_pending) $fwrite(fd, "halt_unfinished %0d\n", halt_now.start);
    foreach (stray_halts[i]) begin
      prefix = $sformatf("stray_halt_%0d", i);
      $fwrite(fd, "%s_channel %s\n", prefix, stray_halts[i].on_b ? "B" : "R");
      $fwrite(fd, "%s_id %0d\n", prefix, stray_halts[i].taken_id);
      write_probe(fd, prefix, stray_halts[i], "proto_errors", "protocol_error");
    end
    foreach (frame_halts[i]) begin
      prefix = $sformatf("frame_halt_%0d", i);
      $fwrite(fd, "%s_name %s\n", prefix, frame_halts[i].name);
      write_probe(fd, prefix, frame_halts[i], "dropped", "frame_dropped");
    end
    foreach (ready_watches[i]) begin
      prefix = $sformatf("ready_watch_%0d", i);
      $fwrite(fd, "%s_abort %0d\n", prefix, ready_watches[i].abort);
      $fwrite(fd, "%s_end %0d\n", prefix, ready_watches[i].finish);
      $fwrite(fd, "%s_beats %0d\n", prefix, ready_watches[i].beats);
      $fwrite(fd, "%s_stalled %0d\n", prefix, ready_watches[i].stalled);
      $fwrite(fd, "%s_cycles %0d\n", prefix, ready_watches[i].cycles);
      $fwrite(fd, "%s_held %0d\n", prefix, ready_watches[i].held);
      $fwrite(fd, "%s_offered %0d\n", prefix, ready_watches[i].offered);
      $fwrite(fd, "%s_low %0d\n", prefix, ready_watches[i].low);
      $fwrite(fd, "%s_first_low %0d\n", prefix, ready_watches[i].first_low);
    end
    foreach (done_watches[i]) begin
      prefix = $sformatf("done_%0d", i);
      $fwrite(fd, "%s_pinned %0d\n", prefix, done_watches[i].pinned);
      $fwrite(fd, "%s_offset %0d\n", prefix, done_watches[i].offset);
      $fwrite(fd, "%s_response %0d\n", prefix, done_watches[i].response);
      $fwrite(fd, "%s_irq %0d\n", prefix, done_watches[i].irq);
      $fwrite(fd, "%s_irq_after %0d\n", prefix,
              longint'(done_watches[i].irq) - longint'(done_watches[i].response));
      $fwrite(fd, "%s_reads %0d\n", prefix, done_watches[i].checked);
      $fwrite(fd, "%s_pinned_reads %0d\n", prefix, done_watches[i].pinned_reads);
      $fwrite(fd, "%s_straddle %s\n", prefix, straddle_name(done_watches[i].straddle));
    end
    foreach (last_beat_reads[i]) begin
      prefix = $sformatf("last_beat_%0d", i);
      $fwrite(fd, "%s_beat %0d\n", prefix, last_beat_reads[i].beat);
      $fwrite(fd, "%s_setup_after %0d\n", prefix,
              longint'(last_beat_reads[i].setup) - longint'(last_beat_reads[i].beat));
      $fwrite(fd, "%s_data %0d\n", prefix, last_beat_reads[i].data);
    end
    foreach (resets[i]) begin
      $fwrite(fd, "reset_%0d_start %0d\n", i, resets[i].start);
      $fwrite(fd, "reset_%0d_reads %0d\n", i, resets[i].reads);
      $fwrite(fd, "reset_%0d_writes %0d\n", i, resets[i].writes);
      $fwrite(fd, "reset_%0d_owed_beats %0d\n", i, resets[i].owed_beats);
      $fwrite(fd, "reset_%0d_merging %0d\n", i, resets[i].merging);
      $fwrite(fd, "reset_%0d_stream_beats %0d\n", i, resets[i].stream_beats);
    end
    $fwrite(fd, "axi_errors %0d\n", u_memory.error_responses);
    $fwrite(fd, "mismatches %0d\n", mismatches);
    $fwrite(fd, "status %s\n", failures.size() == 0 ? "PASS" : "FAIL");
    $fclose(fd);
  endtask

  // with no job queued or running, every unit must report idle within a short time
  task automatic check_units_idle();
    logic [APB_DATA_W-1:0] status;
    bit ok;
    int unsigned waited;
    apb_read(APB_ADDR_W'(tcn_reg_const("STATUS")), status, ok);
    if (!ok || status[7:0] != '0) return;
    waited = 0;
    while (!(u_dut.in_jc_idle && u_dut.tf_jc_idle && u_dut.ow_jc_idle && u_dut.mg_jc_idle
             && u_dut.me_jc_idle)) begin
      @(posedge clk);
      waited++;
      if (waited == UnitsIdleCycles) begin
        fail($sformatf(
             "units not idle %0d cycles after the last job: in %0b tf %0b ow %0b mg %0b me %0b",
             waited,
             u_dut.in_jc_idle,
             u_dut.tf_jc_idle,
             u_dut.ow_jc_idle,
             u_dut.mg_jc_idle,
             u_dut.me_jc_idle
             ));
        return;
      end
    end
  endtask

  task automatic finish_case(bit bus_usable);
    longint unsigned mismatches;
    int problems;

    if (watch_state == WatchArmed) fail("READY_WATCH armed but no ABORT was written");
    else if (watch_state == WatchOn) begin
      fail($sformatf("the ready watch of the ABORT in cycle %0d never saw ABORTED cleared",
                     watch_now.abort));
    end
    if (u_memory.hold_writes) fail("the writes are still held at the end");
    if (bus_usable) check_strays();
    if (bus_usable) check_units_idle();

    u_memory.check_image({case_dir, "/expect.txt"}, mismatches, problems);
    if (problems != 0) fail($sformatf("expect.txt has %0d bad lines", problems));
    if (mismatches != 0) fail($sformatf("%0d bytes differ from expect.txt", mismatches));
    if (settings.pair_errors && !u_memory.pair_sent) begin
      fail("the paired R and B error responses never went out together");
    end
    if (u_memory.protocol_notes != 0) begin
      fail($sformatf("the memory saw %0d misplaced wlast beats", u_memory.protocol_notes));
    end

    foreach (settings.dumps[i]) begin
      u_memory.dump_image($sformatf("%s/out_%0d.hex", case_dir, settings.dumps[i].job),
                          settings.dumps[i]);
    end

    write_results({case_dir, "/results.txt"}, mismatches);
    if (failures.size() != 0) begin
      $display("tb: memory model holds %s", u_memory.traffic_state());
      $display("tb: FAIL %s (%0d failures, first: %s)", case_dir, failures.size(), failures[0]);
      $fatal(1, "case failed");
    end
    $display("tb: PASS %s in %0d cycles, %0d interleaved read beats", case_dir, cycle,
             u_memory.read_interleaves);
    $finish;
  endtask

  // block waveform for make power, in a build with --trace
  initial begin
    string vcd_file;
    if ($value$plusargs("vcd=%s", vcd_file)) begin
      $dumpfile(vcd_file);
      $dumpvars(0, u_dut);
    end
  end

  initial begin
    int problems;

    // reset falls after time zero, so that every asynchronous reset sees an edge before the first
    // clock.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    u_host.idle();
    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "no +case=DIR given");
    end

    // an assertion stops the simulation before the end of the case, so the result reads FAIL
    // until the end check overwrites it.
    begin
      int fd;
      fd = $fopen({case_dir, "/results.txt"}, "w");
      if (fd != 0) begin
        $fwrite(fd, "status FAIL\n");
        $fclose(fd);
      end
    end

    settings = new();
    settings.load({case_dir, "/config.txt"});
    foreach (settings.problems[i]) fail(settings.problems[i]);
    max_cycles = settings.max_cycles;
    void'($urandom(settings.seed));
    u_memory.configure(settings);
    u_memory.load_image({case_dir, "/mem_init.txt"}, problems);
    if (problems != 0) fail($sformatf("mem_init.txt has %0d bad lines", problems));

    apply_reset(ResetCycles);

    commands_started = 1'b1;
    fork
      run_commands({case_dir, "/apb.txt"});
    join_none
    wait (commands_done || cycle >= max_cycles);

    if (!commands_done) begin
      fail($sformatf("watchdog after %0d cycles, stuck at %s", max_cycles, current_command));
      finish_case(1'b0);
    end
    finish_case(1'b1);
  end

endmodule
