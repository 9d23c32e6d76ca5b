module tb_ltm_top;
  import tcn_pkg::*;
  import tcn_tb_pkg::*;
  import tcn_ltm_tb_pkg::*;

  // delays are in the default unit of 1 ps, so the clock runs at the nominal 2.60 ns.
  localparam int unsigned HalfPeriod = 1300;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned ApbMaxWait = 1000;
  localparam int unsigned MaxJobsPerRead = 1024;

  // a halt cause must be set within 64 cycles of the last response or owed W beat. One more
  // cycle passes before irq_o is sampled high, because the cause is a flop.
  localparam longint unsigned DrainBound = 65;
  localparam logic [APB_DATA_W-1:0] ProbeJobId = 32'h0000_a5c3;
  localparam logic [AXI_ID_W-1:0] ProbeId = AXI_ID_W'(5);

  // cycles a halt may take to reach the masters before a new AR or AW, or a W beat with strobes,
  // counts against it
  localparam longint unsigned HaltReach = 8;

  // a stray probe is placed one edge ahead of the edge that takes it
  localparam longint unsigned ProbeLead = 1;

  // the testbench drives the reset from its command process and the clock has a start value.
  // verilator lint_off SYNCASYNCNET
  // verilator lint_off PROCASSINIT
  logic clk = 1'b0;
  logic rst_n;
  logic [63:0] cycle = '0;
  // verilator lint_on PROCASSINIT
  // verilator lint_on SYNCASYNCNET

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
  ltm_case_config settings;
  string failures[$];
  string mark_names[$];
  longint unsigned mark_cycles[$];
  longint unsigned job_done_cycles[$];
  int unsigned jobs_counted;
  longint unsigned max_cycles = 64'd1_000_000;
  bit commands_done;
  bit commands_started;
  string current_command;

  // halt bookkeeping
  typedef struct {
    bit by_error;
    bit by_irq;
    longint unsigned start;
    longint unsigned finish;
    longint unsigned last_traffic;
    longint unsigned drain;
    int unsigned reads;
    int unsigned writes;
    int unsigned owed_beats;
    int unsigned late_requests;
    int unsigned late_strobes;
    longint unsigned last_response;
    bit irq_shared;
  } halt_record_t;

  halt_record_t halts[$];
  halt_record_t resets[$];
  halt_record_t halt_now;
  bit halt_pending;
  int unsigned halts_waited;
  bit irq_previous;
  int unsigned errors_seen;
  longint unsigned ar_offered;
  longint unsigned aw_offered;
  longint unsigned w_offered;
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;

  // apb wait states
  int unsigned apb_waits;

  // interrupt causes that a stray may have raised
  logic [APB_DATA_W-1:0] irq_enable_shadow;
  bit stray_cause_pending;

  // PROTO_ERRORS and the strays sent at its previous check
  int unsigned proto_base_read;
  int unsigned proto_base_strays;

  // stray probes, one armed at a time
  typedef enum int {
    AnchorAbort,
    AnchorLast,
    AnchorNow
  } probe_anchor_e;

  typedef struct {
    bit on_b;
    probe_anchor_e anchor_kind;
    longint unsigned offset;
    bit anchored;
    longint unsigned anchor;
    bit placed;
    int rule;
    logic [AXI_ID_W-1:0] id;
    bit taken;
    longint unsigned taken_cycle;
    bit abort_seen;
    int halt;
    longint unsigned irq_rise;
    bit proto_checked;
    int unsigned proto_counted;
    int unsigned proto_sent;
  } probe_t;

  probe_t probe;
  bit probe_armed;
  probe_t probes[$];
  string probe_label;
  bit probe_irq_previous;

  // first cycles after a reset
  int unsigned edges_since_reset;
  bit access_check_armed;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  tcn_ltm_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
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
    if (probe_label != "") message = {probe_label, ": ", message};
    $display("tb: FAIL at cycle %0d: %s", cycle, message);
    failures.push_back(message);
  endfunction

  function automatic void start_halt(bit by_error);
    halt_pending = 1'b1;
    halt_now = '{
        by_error: by_error,
        by_irq: 1'b0,
        start: cycle,
        finish: 0,
        last_traffic: 0,
        drain: 0,
        reads: u_memory.reads.size(),
        writes: u_memory.writes.size() + u_memory.responses.size(),
        owed_beats: u_memory.owed_write_beats(),
        late_requests: 0,
        late_strobes: 0,
        last_response: 0,
        irq_shared: stray_cause_pending && (irq_enable_shadow & IrqProtocolError) != 0
    };
    if (by_error) begin
      halt_now.start = u_memory.first_error.cycle;
      halt_now.reads = u_memory.first_error.reads;
      halt_now.writes = u_memory.first_error.writes;
      halt_now.owed_beats = u_memory.first_error.owed_beats;
    end
  endfunction

  // a rise of irq_o ends the halt with a measured drain, a read of STATUS only closes it
  function automatic void end_halt(bit by_irq);
    longint unsigned since;
    halt_now.by_irq = by_irq;
    halt_now.finish = cycle;
    halt_now.last_traffic = u_memory.last_traffic_cycle;
    since = halt_now.start > halt_now.last_traffic ? halt_now.start : halt_now.last_traffic;
    halt_now.drain = cycle - since;
    if (u_memory.outstanding() != 0) begin
      fail($sformatf("halt ended with traffic outstanding: %s", u_memory.traffic_state()));
    end
    if (by_irq && halt_now.drain > DrainBound) begin
      fail($sformatf(
           "halt cause raised %0d cycles after the last response or W beat", halt_now.drain));
    end
    if (halt_now.late_requests != 0 || halt_now.late_strobes != 0) begin
      fail($sformatf(
           "halt from cycle %0d let %0d new AR or AW and %0d W beats with strobes through",
           halt_now.start,
           halt_now.late_requests,
           halt_now.late_strobes
           ));
    end
    halts.push_back(halt_now);
    halt_pending = 1'b0;
  endfunction

  // monitor state is updated in place with blocking assignments.
  // verilator lint_off BLKSEQ

  // halts
  always @(posedge clk) begin
    if (!rst_n) begin
      halt_pending = 1'b0;
      errors_seen  = 0;
      irq_previous = 1'b0;
      ar_waiting   = 1'b0;
      aw_waiting   = 1'b0;
      w_waiting    = 1'b0;
      irq_enable_shadow = '0;
      stray_cause_pending = 1'b0;
      proto_base_read = 0;
      proto_base_strays = 0;
    end else begin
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

      // once a stray may have raised PROTOCOL_ERROR, a rise of irq_o no longer marks the end
      if (irq && !irq_previous && halt_pending && !halt_now.irq_shared) end_halt(1'b1);
      irq_previous = irq;

      if (halt_pending && ((m_axi_rvalid && m_axi_rready && !axi_r_stray) ||
                           (m_axi_bvalid && m_axi_bready && !axi_b_stray)))
        halt_now.last_response = cycle;
      if ((m_axi_rvalid && m_axi_rready && axi_r_stray) ||
          (m_axi_bvalid && m_axi_bready && axi_b_stray))
        stray_cause_pending = 1'b1;
      if (halt_pending && stray_cause_pending && (irq_enable_shadow & IrqProtocolError) != 0)
        halt_now.irq_shared = 1'b1;
    end
  end

  // probe anchors and the stray taken
  always @(posedge clk) begin
    if (!rst_n) begin
      probe_irq_previous = 1'b0;
    end else begin
      if (probe_armed && probe.anchor_kind == AnchorAbort && probe.anchored && !probe.abort_seen &&
          s_apb_psel && s_apb_penable && s_apb_pready && is_abort_write()) begin
        probe.abort_seen = 1'b1;
        if (cycle != probe.anchor) begin
          fail($sformatf("ABORT write completed in cycle %0d, expected %0d", cycle, probe.anchor));
        end
      end
      if (probe_armed && probe.placed && !probe.taken &&
          (probe.on_b ? m_axi_bvalid && m_axi_bready && axi_b_stray :
                        m_axi_rvalid && m_axi_rready && axi_r_stray)) begin
        probe.taken = 1'b1;
        probe.taken_cycle = cycle;
        if ((probe.on_b ? u_memory.stray_presented_b : u_memory.stray_presented_r) != probe.rule) begin
          fail("a stray other than the probe was taken");
        end
        if (cycle != probe.anchor + probe.offset) begin
          fail($sformatf(
               "stray taken in cycle %0d, expected %0d", cycle, probe.anchor + probe.offset));
        end
        if (probe.on_b ? m_axi_awvalid && m_axi_awready && m_axi_awid == probe.id :
                         m_axi_arvalid && m_axi_arready && m_axi_arid == probe.id) begin
          fail($sformatf(
               "a request with ID %0d was issued in the cycle its stray was taken", probe.id));
        end
      end else if (probe_armed && probe.taken && probe.irq_rise == 0 && irq && !probe_irq_previous) begin
        probe.irq_rise = cycle;
      end
      probe_irq_previous = irq;
    end
  end

  // The probe is placed in the memory model between edges, so that the next edge presents it
  // and the one after takes it, with rready and bready high.
  always @(negedge clk) begin
    if (rst_n && probe_armed && !probe.placed) begin
      if (!probe.anchored) begin
        case (probe.anchor_kind)
          AnchorAbort: begin
            if (s_apb_psel && !s_apb_penable && is_abort_write()) begin
              probe.anchor   = cycle + 1;
              probe.anchored = 1'b1;
            end
          end
          AnchorLast: begin
            if (halt_pending && last_response_next()) begin
              probe.anchor   = cycle;
              probe.anchored = 1'b1;
            end
          end
          default: begin
            probe.anchor   = cycle;
            probe.anchored = 1'b1;
          end
        endcase
      end
      if (probe.anchored && cycle + ProbeLead == probe.anchor + probe.offset) place_probe();
      else if (probe.anchored && cycle + ProbeLead > probe.anchor + probe.offset) begin
        fail(
            $sformatf(
            "probe %0d cycles after cycle %0d cannot be placed any more", probe.offset, probe.anchor
            ));
        probe.placed = 1'b1;
      end
    end
  end

  // apb port rules
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_waits = 0;
      if (s_apb_pready || irq) begin
        fail($sformatf("in reset: pready %0b irq %0b", s_apb_pready, irq));
      end
    end else if (s_apb_psel && s_apb_penable && !s_apb_pready) begin
      apb_waits++;
      if (!(s_apb_pwrite && same_word(
              s_apb_paddr, RegCtrl
          ) && (s_apb_pwdata & CtrlPush) != 0)) begin
        if (apb_waits == 1) begin
          fail($sformatf(
               "wait state on an APB %s of %03h", s_apb_pwrite ? "write" : "read", s_apb_paddr));
        end
      end else if (apb_waits == PushMaxWait + 1) begin
        fail($sformatf("push took more than %0d wait states", PushMaxWait));
      end
    end else begin
      apb_waits = 0;
    end
  end

  // outputs are quiet in reset. In the first cycle after it every ready is high, and the
  // responses offered at the next edge are taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      edges_since_reset = 0;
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
      if (access_check_armed && edges_since_reset == 1 && (!m_axi_rready || !m_axi_bready)) begin
        fail($sformatf("first cycle after reset: rready %0b bready %0b", m_axi_rready, m_axi_bready
             ));
      end
      if (access_check_armed && edges_since_reset == 2) begin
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

  // bits 1:0 of an APB address are ignored
  function automatic bit same_word(logic [APB_ADDR_W-1:0] address, int unsigned offset);
    return address[APB_ADDR_W-1:2] == offset[APB_ADDR_W-1:2];
  endfunction

  function automatic bit is_abort_write();
    return s_apb_pwrite && same_word(s_apb_paddr, RegCtrl) && (s_apb_pwdata & CtrlAbort) != 0;
  endfunction

  // The next edge takes the last response the memory model owes, with nothing else in flight.
  // Both readies are high, so a presented response is taken there.
  function automatic bit last_response_next();
    bit r_last;
    bit b_last;
    if (m_axi_arvalid || m_axi_awvalid || u_memory.writes.size() != 0 || u_memory.beats.size() != 0)
      return 1'b0;
    r_last = m_axi_rvalid && !axi_r_stray && m_axi_rlast;
    b_last = m_axi_bvalid && !axi_b_stray;
    if (u_memory.reads.size() != int'(r_last) || u_memory.responses.size() != int'(b_last))
      return 1'b0;
    return r_last || b_last;
  endfunction

  // an ID that nothing holds and that the next edge cannot hand out, starting from the offset
  function automatic void place_probe();
    logic [AXI_ID_W-1:0] id;
    bit busy;
    probe.placed = 1'b1;
    for (int unsigned i = 0; i < AXI_IDS; i++) begin
      id = AXI_ID_W'(probe.offset + i);
      if (probe.on_b) busy = u_memory.write_busy[id] || (m_axi_awvalid && m_axi_awid == id);
      else busy = u_memory.read_id_busy(id) || (m_axi_arvalid && m_axi_arid == id);
      if (busy) continue;
      probe.id   = id;
      probe.rule = u_memory.stray_rules.size();
      u_memory.add_stray(probe.on_b, id);
      return;
    end
    fail("no free ID for the stray probe");
  endfunction

  // jobs counted by a read of JOBS_DONE
  function automatic void note_jobs_done(logic [APB_DATA_W-1:0] count);
    if (count < jobs_counted || count - jobs_counted > MaxJobsPerRead) begin
      fail($sformatf("JOBS_DONE reads %0d after %0d", count, jobs_counted));
      return;
    end
    while (jobs_counted < count) begin
      job_done_cycles.push_back(cycle);
      jobs_counted++;
    end
  endfunction

  task automatic apb_write(logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] data,
                           bit expect_error);
    logic [APB_DATA_W-1:0] unused;
    logic error;
    bit timed_out;
    string seen;
    u_host.transfer(1'b1, address, data, 4'hf, ApbMaxWait, unused, error, timed_out);
    if (!timed_out && !error && same_word(
            address, RegCtrl
        ) && (data & CtrlAbort) != 0 && !halt_pending) begin
      start_halt(1'b0);
    end
    if (!timed_out && !error && same_word(address, RegIrqStatus) && (data & IrqAxiError) != 0) begin
      u_memory.rearm_error_capture();
    end
    if (!timed_out && !error && same_word(
            address, RegIrqStatus
        ) && (data & IrqProtocolError) != 0) begin
      stray_cause_pending = 1'b0;
    end
    if (!timed_out && !error && same_word(address, RegIrqEnable)) irq_enable_shadow = data;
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
    if (ok && same_word(address, RegJobsDone)) note_jobs_done(data);
  endtask

  function automatic void note_reset();
    resets.push_back('{by_error: 1'b0, by_irq: 1'b0, start: cycle, finish: 0, last_traffic: 0,
                     drain: 0, reads: u_memory.reads.size(),
                     writes: u_memory.writes.size() + u_memory.responses.size(),
                     owed_beats: u_memory.owed_write_beats(), late_requests: 0, late_strobes: 0,
                     last_response: 0, irq_shared: 1'b0});
  endfunction

  // jobs completed before a reset keep their numbers
  task automatic apply_reset(int unsigned cycles);
    @(posedge clk);
    if (commands_started) note_reset();
    rst_n <= 1'b0;
    jobs_counted = 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // the APB setup phase shares the edge that releases the reset. AXI responses are offered from
  // the next edge, the earliest that AMBA allows.
  task automatic reset_with_access(int unsigned cycles);
    logic [APB_DATA_W-1:0] data;
    logic error;
    bit timed_out;

    @(posedge clk);
    note_reset();
    rst_n <= 1'b0;
    jobs_counted = 0;
    repeat (cycles) @(posedge clk);
    u_memory.add_stray(1'b0, ProbeId);
    u_memory.add_stray(1'b1, ProbeId);
    access_check_armed = 1'b1;
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      u_host.transfer(1'b1, APB_ADDR_W'(RegDescJobId), ProbeJobId, 4'hf, ApbMaxWait, data, error,
                      timed_out);
    join
    if (timed_out || error || u_host.wait_states != 0) begin
      fail($sformatf(
           "APB write in the first cycle after reset: error %0b, %0d wait states",
           error,
           u_host.wait_states
           ));
    end
    u_host.transfer(1'b0, APB_ADDR_W'(RegDescJobId), '0, 4'h0, ApbMaxWait, data, error, timed_out);
    if (timed_out || error || u_host.wait_states != 0 || data != ProbeJobId) begin
      fail($sformatf(
           "APB read after reset: %08h, error %0b, %0d wait states", data, error, u_host.wait_states
           ));
    end
    while (access_check_armed) @(posedge clk);
  endtask

  task automatic check_error_capture(bit given, int unsigned pass, int unsigned source,
                                     int unsigned job_id);
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    logic [APB_DATA_W-1:0] expected;
    bit ok;
    int plane;

    if (!u_memory.first_error.valid) begin
      fail("no error response was sent to capture");
      return;
    end
    if (!given) begin
      plane = -1;
      foreach (settings.planes[i]) begin
        if (u_memory.first_error.address >= settings.planes[i].base &&
            u_memory.first_error.address - settings.planes[i].base < settings.planes[i].bytes)
          plane = i;
      end
      if (plane < 0) begin
        fail($sformatf("error address %010h is in no plane", u_memory.first_error.address));
        return;
      end
      job_id = settings.planes[plane].job_id;
      pass = u_memory.first_error.on_b ? settings.planes[plane].write_pass :
          settings.planes[plane].read_pass;
      source = u_memory.first_error.on_b ? settings.planes[plane].write_source :
          settings.planes[plane].read_source;
      if (pass == NoAccess || source == NoAccess) begin
        fail($sformatf(
             "error at %010h on %s, which the plane line rules out",
             u_memory.first_error.address,
             u_memory.first_error.on_b ? "B" : "R"
             ));
        return;
      end
    end
    expected = 32'h1 | (32'(u_memory.first_error.on_b) << 1) |
        (32'(u_memory.first_error.resp) << 2) | (32'(pass & 3) << 4) | (32'(source & 3) << 8) |
        (32'(job_id & 16'hffff) << 16);

    apb_read(APB_ADDR_W'(RegErrInfo), info, ok);
    if (ok && info != expected) begin
      fail($sformatf(
           "ERR_INFO reads %08h, expected %08h (%s, resp %0d, pass %0d, source %0d, job %04h)",
           info,
           expected,
           u_memory.first_error.on_b ? "B" : "R",
           u_memory.first_error.resp,
           pass,
           source,
           job_id
           ));
    end
    apb_read(APB_ADDR_W'(RegErrAddrLo), low, ok);
    if (ok && low != u_memory.first_error.address[31:0]) begin
      fail($sformatf(
           "ERR_ADDR_LO reads %08h, expected %08h", low, u_memory.first_error.address[31:0]));
    end
    apb_read(APB_ADDR_W'(RegErrAddrHi), high, ok);
    if (ok && high != 32'(u_memory.first_error.address[39:32])) begin
      fail($sformatf(
           "ERR_ADDR_HI reads %08h, expected %08h", high, 32'(u_memory.first_error.address[39:32])
           ));
    end
  endtask

  task automatic check_error_count();
    logic [APB_DATA_W-1:0] data;
    bit ok;
    apb_read(APB_ADDR_W'(RegAxiErrors), data, ok);
    if (ok && data != u_memory.error_responses) begin
      fail($sformatf(
           "AXI_ERRORS reads %0d after %0d error responses", data, u_memory.error_responses));
    end
  endtask

  task automatic run_commands(string path);
    int fd;
    int line_number;
    int fields;
    string line;
    string command;
    string name;
    string anchor_name;
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] third;
    logic [31:0] fourth;
    logic [APB_DATA_W-1:0] data;
    longint unsigned start;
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

        "RESET": begin
          if ($sscanf(line, "%s %d", command, first) != 2 || first == 0) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          apply_reset(first);
        end

        "RESET_ACCESS": begin
          if ($sscanf(line, "%s %d", command, first) != 2 || first == 0) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          reset_with_access(first);
        end

        "WAIT_READS": begin
          if ($sscanf(line, "%s %d %d", command, first, second) != 3) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start = cycle;
          while (u_memory.reads.size() < int'(first) && cycle - start < 64'(second)) begin
            @(posedge clk);
          end
          if (u_memory.reads.size() < int'(first)) begin
            fail($sformatf(
                 "apb.txt:%0d: %0d reads outstanding, never %0d",
                 line_number,
                 u_memory.reads.size(),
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
          while (halts.size() + int'(halt_pending) <= halts_waited && cycle - start < 64'(first)) begin
            @(posedge clk);
          end
          if (halts.size() + int'(halt_pending) <= halts_waited) begin
            fail($sformatf("apb.txt:%0d: no halt started within %0d cycles", line_number, first));
            continue;
          end
          do begin
            apb_read(APB_ADDR_W'(RegStatus), data, ok);
          end while (ok && (data & StatusDraining) != 0 && cycle - start < 64'(first));
          if (ok && (data & StatusDraining) != 0) begin
            fail($sformatf(
                 "apb.txt:%0d: STATUS still DRAINING after %0d cycles (%s)",
                 line_number,
                 first,
                 u_memory.traffic_state()
                 ));
          end else if (ok && halt_pending) begin
            // irq_o may become visible in the same edge as DRAINING or one later
            repeat (2) @(posedge clk);
            if (halt_pending) end_halt(1'b0);
          end
          halts_waited = halts.size() + int'(halt_pending);
        end

        "CHECK_ERR": begin
          fields = $sscanf(line, "%s %d %d %d", command, first, second, third);
          if (fields <= 1) check_error_capture(1'b0, 0, 0, 0);
          else if (fields == 4 && first < 4 && second < 4 && third <= 16'hffff)
            check_error_capture(1'b1, first, second, third);
          else fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
        end

        "CHECK_AXI_ERRORS": check_error_count();

        "WAIT_IRQ_LOW": begin
          if ($sscanf(line, "%s %d", command, first) != 2) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start = cycle;
          while (irq && cycle - start < 64'(first)) @(posedge clk);
          if (irq)
            fail($sformatf("apb.txt:%0d: interrupt still high after %0d cycles", line_number, first
                 ));
        end

        "WAIT_TRAFFIC": begin
          if ($sscanf(line, "%s %d %d %d", command, first, second, third) != 4) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start = cycle;
          while (!traffic_reached(first, second) && cycle - start < 64'(third)) @(posedge clk);
          if (!traffic_reached(first, second)) begin
            fail($sformatf(
                 "apb.txt:%0d: never %0d reads and %0d writes outstanding together (%s)",
                 line_number,
                 first,
                 second,
                 u_memory.traffic_state()
                 ));
          end
        end

        "STRAY_ARM": begin
          if ($sscanf(
                  line, "%s %s %s %d", command, name, anchor_name, first
              ) != 4 || !(name inside {"R", "B"}) || !(anchor_name inside {"ABORT", "LAST", "NOW"})
                  || (anchor_name == "NOW" && first == 0)) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          arm_probe(name == "B", anchor_name, first);
        end

        "STRAY_CHECK": begin
          if ($sscanf(line, "%s %d", command, first) != 2 || !probe_armed) begin
            fail($sformatf("apb.txt:%0d: bad command '%s'", line_number, line));
            continue;
          end
          start = cycle;
          while (!probe.taken && cycle - start < 64'(first)) @(posedge clk);
          if (!probe.taken) fail($sformatf("stray not taken within %0d cycles", first));
        end

        "CHECK_PROTO_ERRORS": check_proto_count();

        "STRAY_CLOSE": begin
          if (!probe_armed) begin
            fail($sformatf("apb.txt:%0d: no stray probe to close", line_number));
            continue;
          end
          close_probe();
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

  function automatic bit traffic_reached(int unsigned reads, int unsigned writes);
    return u_memory.reads.size() >= reads &&
        u_memory.writes.size() + u_memory.responses.size() >= writes;
  endfunction

  function automatic void arm_probe(bit on_b, string anchor_name, longint unsigned offset);
    probe_anchor_e kind;
    if (probe_armed) fail("stray probe armed twice");
    if (anchor_name != "NOW" && halt_pending) fail("stray probe armed during a halt");
    kind = AnchorNow;
    if (anchor_name == "ABORT") kind = AnchorAbort;
    if (anchor_name == "LAST") kind = AnchorLast;
    probe = '{
        on_b: on_b,
        anchor_kind: kind,
        offset: offset,
        anchored: 1'b0,
        anchor: 0,
        placed: 1'b0,
        rule: -1,
        id: '0,
        taken: 1'b0,
        taken_cycle: 0,
        abort_seen: 1'b0,
        halt: kind == AnchorNow ? -1 : halts.size(),
        irq_rise: 0,
        proto_checked: 1'b0,
        proto_counted: 0,
        proto_sent: 0
    };
    probe_armed = 1'b1;
    probe_label = $sformatf("stray %s at %s + %0d", on_b ? "B" : "R", anchor_name, offset);
  endfunction

  function automatic string anchor_text(probe_anchor_e kind);
    case (kind)
      AnchorAbort: return "abort";
      AnchorLast: return "last";
      default: return "now";
    endcase
  endfunction

  // The anchor of a LAST probe was foreseen one edge ahead, so it is compared with the last
  // response that the halt really took.
  function automatic void close_probe();
    if (!probe.taken) fail("stray probe closed before its stray was taken");
    if (probe.anchor_kind == AnchorAbort && !probe.abort_seen) fail("no ABORT write for the probe");
    if (probe.anchor_kind != AnchorNow) begin
      if (probe.halt >= halts.size()) fail("stray probe closed before its halt ended");
      else if (probe.anchor_kind == AnchorLast && halts[probe.halt].last_response != probe.anchor) begin
        fail($sformatf(
             "last response of the halt taken in cycle %0d, foreseen in %0d",
             halts[probe.halt].last_response,
             probe.anchor
             ));
      end
    end
    if (!probe.proto_checked) fail("stray probe closed without a PROTO_ERRORS check");
    probes.push_back(probe);
    probe_armed = 1'b0;
    probe_label = "";
  endfunction

  // PROTO_ERRORS must have gone up by the strays sent since its previous check, so one lost
  // stray fails only the check that follows it
  task automatic check_proto_count();
    logic [APB_DATA_W-1:0] data;
    int unsigned sent;
    bit ok;
    apb_read(APB_ADDR_W'(RegProtoErrors), data, ok);
    if (!ok) return;
    sent = u_memory.strays_since_reset - proto_base_strays;
    if (probe_armed) begin
      probe.proto_checked = 1'b1;
      probe.proto_counted = data - proto_base_read;
      probe.proto_sent    = sent;
    end
    if (data - proto_base_read != sent) begin
      fail($sformatf(
           "PROTO_ERRORS went from %0d to %0d with %0d strays sent", proto_base_read, data, sent));
    end
    proto_base_read   = data;
    proto_base_strays = u_memory.strays_since_reset;
  endtask

  // a stray response must be counted by the block exactly once.
  task automatic check_strays();
    logic [APB_DATA_W-1:0] data;
    bit ok;
    if (u_memory.strays_pending() != 0) begin
      fail($sformatf("%0d stray responses were never sent", u_memory.strays_pending()));
    end
    if (u_memory.strays_total == 0) return;
    apb_read(APB_ADDR_W'(RegProtoErrors), data, ok);
    if (ok && data != u_memory.strays_since_reset) begin
      fail($sformatf("PROTO_ERRORS reads %0d after %0d strays", data, u_memory.strays_since_reset));
    end
  endtask

  task automatic write_results(string path, longint unsigned mismatches);
    int fd;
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
    foreach (job_done_cycles[i]) $fwrite(fd, "job_done_%0d %0d\n", i, job_done_cycles[i]);
    if (u_memory.strays_total != 0) $fwrite(fd, "strays %0d\n", u_memory.strays_total);
    foreach (halts[i]) begin
      $fwrite(fd, "halt_%0d_cause %s\n", i, halts[i].by_error ? "error" : "abort");
      $fwrite(fd, "halt_%0d_start %0d\n", i, halts[i].start);
      $fwrite(fd, "halt_%0d_end %0d\n", i, halts[i].finish);
      $fwrite(fd, "halt_%0d_by_irq %0d\n", i, halts[i].by_irq);
      $fwrite(fd, "halt_%0d_drain %0d\n", i, halts[i].drain);
      $fwrite(fd, "halt_%0d_reads %0d\n", i, halts[i].reads);
      $fwrite(fd, "halt_%0d_writes %0d\n", i, halts[i].writes);
      $fwrite(fd, "halt_%0d_owed_beats %0d\n", i, halts[i].owed_beats);
      $fwrite(fd, "halt_%0d_late_requests %0d\n", i, halts[i].late_requests);
      $fwrite(fd, "halt_%0d_late_strobes %0d\n", i, halts[i].late_strobes);
      $fwrite(fd, "halt_%0d_last_response %0d\n", i, halts[i].last_response);
      $fwrite(fd, "halt_%0d_irq_shared %0d\n", i, halts[i].irq_shared);
    end
    foreach (probes[i]) begin
      $fwrite(fd, "probe_%0d_channel %s\n", i, probes[i].on_b ? "B" : "R");
      $fwrite(fd, "probe_%0d_anchor %s\n", i, anchor_text(probes[i].anchor_kind));
      $fwrite(fd, "probe_%0d_offset %0d\n", i, probes[i].offset);
      $fwrite(fd, "probe_%0d_anchor_cycle %0d\n", i, probes[i].anchor);
      $fwrite(fd, "probe_%0d_id %0d\n", i, probes[i].id);
      $fwrite(fd, "probe_%0d_taken %0d\n", i, probes[i].taken_cycle);
      if (probes[i].halt >= 0) $fwrite(fd, "probe_%0d_halt %0d\n", i, probes[i].halt);
      $fwrite(fd, "probe_%0d_irq_rise %0d\n", i, probes[i].irq_rise);
      $fwrite(fd, "probe_%0d_counted %0d\n", i, probes[i].proto_counted);
      $fwrite(fd, "probe_%0d_sent %0d\n", i, probes[i].proto_sent);
    end
    if (halt_pending) $fwrite(fd, "halt_unfinished %0d\n", halt_now.start);
    if (probe_armed) $fwrite(fd, "probe_unfinished %0d\n", probes.size());
    foreach (resets[i]) begin
      $fwrite(fd, "reset_%0d_start %0d\n", i, resets[i].start);
      $fwrite(fd, "reset_%0d_reads %0d\n", i, resets[i].reads);
      $fwrite(fd, "reset_%0d_writes %0d\n", i, resets[i].writes);
      $fwrite(fd, "reset_%0d_owed_beats %0d\n", i, resets[i].owed_beats);
    end
    $fwrite(fd, "axi_errors %0d\n", u_memory.error_responses);
    $fwrite(fd, "mismatches %0d\n", mismatches);
    $fwrite(fd, "status %s\n", failures.size() == 0 ? "PASS" : "FAIL");
    $fclose(fd);
  endtask

  task automatic finish_case(bit bus_usable);
    longint unsigned mismatches;
    int problems;

    if (bus_usable) begin
      check_strays();
      if (u_memory.outstanding() != 0) begin
        fail($sformatf("traffic outstanding at END: %s", u_memory.traffic_state()));
      end
    end
    if (probe_armed) fail("stray probe armed at END");
    if (halt_pending && halt_now.late_requests + halt_now.late_strobes != 0) begin
      fail($sformatf(
           "unfinished halt let %0d requests and %0d strobed beats through",
           halt_now.late_requests,
           halt_now.late_strobes
           ));
    end

    u_memory.check_image({case_dir, "/expect.txt"}, mismatches, problems);
    if (problems != 0) fail($sformatf("expect.txt has %0d bad lines", problems));
    if (mismatches != 0) fail($sformatf("%0d bytes differ from expect.txt", mismatches));
    if (settings.pair_errors && !u_memory.pair_sent) begin
      fail("the paired R and B error responses never went out together");
    end
    if (u_memory.protocol_notes != 0) begin
      fail($sformatf("the memory saw %0d misplaced wlast beats", u_memory.protocol_notes));
    end

    foreach (settings.byte_dumps[i]) begin
      u_memory.dump_bytes($sformatf("%s/%s.hex", case_dir, settings.byte_dumps[i].name),
                          settings.byte_dumps[i].base, settings.byte_dumps[i].bytes);
    end
    u_memory.close_log();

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
    if (settings.regions.size() != 0 || settings.dumps.size() != 0) begin
      fail("config.txt has region or dump_out lines, which belong to the merge engine");
    end
    max_cycles = settings.max_cycles;
    void'($urandom(settings.seed));
    u_memory.configure(settings);
    u_memory.load_image({case_dir, "/mem_init.txt"}, problems);
    if (problems != 0) fail($sformatf("mem_init.txt has %0d bad lines", problems));
    u_memory.open_log({case_dir, "/axi_log.txt"});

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
