module tb_ingress_wr_arb;

  import tcn_pkg::*;
  import tcn_ingress_pkg::*;

  localparam int unsigned RandomCycles = 200000;
  localparam int unsigned SettleCycles = 8;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        flush = 1'b0;
  logic                        halt = 1'b0;
  logic                        flush_next = 1'b0;
  logic                        halt_next = 1'b0;
  logic                        raw_req_valid = 1'b0;
  logic                        raw_req_ready;
  tcn_in_raw_req_t             raw_req = '0;
  logic                        raw_dat_valid = 1'b0;
  logic                        raw_dat_ready;
  tcn_wdat_t                   raw_dat = '0;
  logic                        py_req_valid = 1'b0;
  logic                        py_req_ready;
  tcn_wreq_t                   py_req = '0;
  logic                        py_dat_valid = 1'b0;
  logic                        py_dat_ready;
  tcn_wdat_t                   py_dat = '0;
  logic                        req_valid;
  logic                        req_ready = 1'b0;
  tcn_wreq_t                   req;
  logic                        dat_valid;
  logic                        dat_ready = 1'b0;
  tcn_wdat_t                   dat;
  logic                        raw_done;
  logic            [TAG_W-1:0] raw_done_tag;
  logic                        py_pending;
  logic            [TAG_W-1:0] py_pending_tag;
  logic                        burst_open;
  logic                        burst_open_d;
  logic                        idle;

  always #5 clk = ~clk;

  tcn_ingress_wr_arb u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .halt_i          (halt),
      .raw_req_valid_i (raw_req_valid),
      .raw_req_ready_o (raw_req_ready),
      .raw_req_i       (raw_req),
      .raw_dat_valid_i (raw_dat_valid),
      .raw_dat_ready_o (raw_dat_ready),
      .raw_dat_i       (raw_dat),
      .py_req_valid_i  (py_req_valid),
      .py_req_ready_o  (py_req_ready),
      .py_req_i        (py_req),
      .py_dat_valid_i  (py_dat_valid),
      .py_dat_ready_o  (py_dat_ready),
      .py_dat_i        (py_dat),
      .req_valid_o     (req_valid),
      .req_ready_i     (req_ready),
      .req_o           (req),
      .dat_valid_o     (dat_valid),
      .dat_ready_i     (dat_ready),
      .dat_o           (dat),
      .raw_done_o      (raw_done),
      .raw_done_tag_o  (raw_done_tag),
      .py_pending_o    (py_pending),
      .py_pending_tag_o(py_pending_tag),
      .burst_open_o    (burst_open),
      .burst_open_d_o  (burst_open_d),
      .idle_o          (idle)
  );

  typedef struct {
    bit              pyramid;
    tcn_in_raw_req_t burst;
    tcn_wdat_t       beats[$];
  } claim_t;

  // client queues, every burst fully buffered as the real clients keep it
  tcn_in_raw_req_t             raw_reqs              [$];
  tcn_wdat_t                   raw_beats             [$];
  tcn_wreq_t                   py_reqs               [$];
  tcn_wdat_t                   py_beats              [$];

  // bursts taken from a client and not yet by the master, and each client's beats in order
  claim_t                      claims                [$];
  tcn_wdat_t                   raw_stream            [$];
  tcn_wdat_t                   py_stream             [$];
  int unsigned                 raw_beats_claimed = 0;
  int unsigned                 py_beats_claimed = 0;

  // write master model
  int unsigned                 other_left = 0;
  int unsigned                 beats_owed = 0;
  tcn_wdat_t                   expect_beats          [$];
  int unsigned                 space_pct = 70;
  int unsigned                 other_pct = 10;
  int unsigned                 new_pct = 20;

  // previous cycle, for the handshake rules
  logic                        offer_waiting = 1'b0;
  tcn_wreq_t                   offer_held;
  logic                        halt_seen = 1'b0;
  logic                        done_expected = 1'b0;
  logic            [TAG_W-1:0] done_tag_expected;
  logic                        open_expected = 1'b0;

  int unsigned                 errors = 0;
  int unsigned                 taken = 0;
  int unsigned                 taken_in_halt = 0;
  int unsigned                 held_in_halt = 0;
  int unsigned                 beats_checked = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR: %0t %s", $time, what);
    end
  endfunction

  function automatic void add_burst(bit pyramid);
    tcn_in_raw_req_t burst;
    int unsigned     beats;
    beats          = ($urandom() % AXI_MAX_BEATS) + 1;
    burst.req.addr = AXI_ADDR_W'({$urandom(), 12'h000});
    burst.req.len  = BURST_LEN_W'(beats - 1);
    burst.req.tag  = TAG_W'($urandom());
    burst.job_end  = ($urandom() % 8) == 0;
    if (pyramid) py_reqs.push_back(burst.req);
    else raw_reqs.push_back(burst);
    for (int b = 0; b < beats; b++) begin
      tcn_wdat_t beat;
      beat.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      beat.strb = AXI_STRB_W'($urandom());
      beat.last = (b == beats - 1);
      if (pyramid) begin
        py_beats.push_back(beat);
        py_stream.push_back(beat);
      end else begin
        raw_beats.push_back(beat);
        raw_stream.push_back(beat);
      end
    end
  endfunction

  function automatic void clear_all();
    raw_reqs.delete();
    raw_beats.delete();
    py_reqs.delete();
    py_beats.delete();
    expect_beats.delete();
    claims.delete();
    raw_stream.delete();
    py_stream.delete();
    raw_beats_claimed = 0;
    py_beats_claimed = 0;
    other_left    = 0;
    beats_owed    = 0;
    offer_waiting = 1'b0;
    done_expected = 1'b0;
  endfunction

  // one clock cycle: drive at the falling edge, check and advance the model before the rising edge
  task automatic step(bit start_other = 1'b0);
    logic      req_take;
    logic      dat_take;
    logic      raw_pop;
    logic      py_pop;
    logic      raw_beat_pop;
    logic      py_beat_pop;
    logic      space;
    claim_t    claim;
    bit        py_claimed;
    tcn_wreq_t py_claimed_req;

    @(negedge clk);
    halt          = halt_next;
    flush         = flush_next;
    raw_req_valid = (raw_reqs.size() != 0);
    raw_req       = raw_req_valid ? raw_reqs[0] : '0;
    raw_dat_valid = (raw_beats.size() != 0);
    raw_dat       = raw_dat_valid ? raw_beats[0] : '0;
    py_req_valid  = (py_reqs.size() != 0);
    py_req        = py_req_valid ? py_reqs[0] : '0;
    py_dat_valid  = (py_beats.size() != 0);
    py_dat        = py_dat_valid ? py_beats[0] : '0;

    // the master takes a request whenever no burst of its own is open, and in a halt without
    // buffer space, because a halted burst is dropped
    space         = ($urandom() % 100) < space_pct;
    req_ready     = (other_left == 0) && (beats_owed == 0) && (space || halt);
    dat_ready     = (beats_owed != 0);
    #2;

    req_take = req_valid && req_ready;
    dat_take = dat_valid && dat_ready;
    raw_pop = raw_req_valid && raw_req_ready;
    py_pop = py_req_valid && py_req_ready;
    raw_beat_pop = raw_dat_valid && raw_dat_ready;
    py_beat_pop = py_dat_valid && py_dat_ready;

    // request rules
    if (offer_waiting && !flush) begin
      if (!req_valid) begin
        fail($sformatf("request %h withdrawn before its handshake", offer_held.addr));
      end else if (req != offer_held) begin
        fail("request changed before its handshake");
      end else if (halt) begin
        held_in_halt++;
      end
    end
    if (req_valid && !offer_waiting && halt_seen) begin
      fail("new request offered during a halt");
    end
    if ((raw_req_ready && !raw_req_valid) || (py_req_ready && !py_req_valid)) begin
      fail("client ready without a request");
    end
    if (raw_pop && py_pop) begin
      fail("requests of both clients taken in one cycle");
    end
    if (req_take) begin
      if (claims.size() == 0) begin
        fail("request offered without a client request");
      end else if (req != claims[0].burst.req) begin
        fail($sformatf("request %h forwarded as %h", claims[0].burst.req.addr, req.addr));
      end
      if (beats_owed != 0) begin
        fail("request taken inside a burst");
      end
    end

    // the pyramid request still held inside, which keeps its job from completing
    py_claimed = 1'b0;
    py_claimed_req = '0;
    foreach (claims[i]) begin
      if (claims[i].pyramid && !py_claimed) begin
        py_claimed = 1'b1;
        py_claimed_req = claims[i].burst.req;
      end
    end
    if (!flush && (py_pending != py_claimed || (py_claimed && py_pending_tag != py_claimed_req.tag)))
    begin
      fail($sformatf(
           "pyramid pending %0b tag %0d, expected %0b tag %0d",
           py_pending,
           py_pending_tag,
           py_claimed,
           py_claimed_req.tag
           ));
    end

    // the burst flag and its next value
    if (burst_open != (beats_owed != 0) || burst_open != open_expected) begin
      fail($sformatf("burst open %0b with %0d beats owed", burst_open, beats_owed));
    end
    open_expected = burst_open_d && !flush;

    // beat rules
    if (dat_valid && (beats_owed == 0)) begin
      fail("beat offered outside a burst");
    end
    if (raw_dat_ready && py_dat_ready) begin
      fail("beats of both clients taken in one cycle");
    end
    if ((raw_beat_pop && raw_beats_claimed == 0) || (py_beat_pop && py_beats_claimed == 0)) begin
      fail("client beat taken before its request");
    end
    if (dat_take) begin
      beats_checked++;
      if (expect_beats.size() == 0) begin
        fail("beat taken with none expected");
      end else begin
        if (dat != expect_beats[0]) begin
          fail($sformatf("beat %h expected %h", dat.data, expect_beats[0].data));
        end
        void'(expect_beats.pop_front());
      end
    end

    // completion pulse
    if (raw_done != done_expected || (done_expected && raw_done_tag != done_tag_expected)) begin
      fail($sformatf(
           "raw done %0b tag %0d, expected %0b tag %0d",
           raw_done,
           raw_done_tag,
           done_expected,
           done_tag_expected
           ));
    end
    done_expected = req_take && (claims.size() != 0) && !claims[0].pyramid &&
        claims[0].burst.job_end && !flush;
    if (req_take && (claims.size() != 0)) begin
      done_tag_expected = claims[0].burst.req.tag;
    end

    // advance the clients and the master
    if (flush) begin
      clear_all();
    end else begin
      if (req_take && (claims.size() != 0)) begin
        taken++;
        if (halt) taken_in_halt++;
        beats_owed = int'(req.len) + 1;
        foreach (claims[0].beats[b]) begin
          expect_beats.push_back(claims[0].beats[b]);
        end
        void'(claims.pop_front());
      end
      if (raw_pop || py_pop) begin
        claim.pyramid = py_pop;
        claim.burst   = raw_pop ? raw_req : '{req: py_req, job_end: 1'b0};
        claim.beats.delete();
        for (int b = 0; b <= int'(claim.burst.req.len); b++) begin
          if (py_pop) claim.beats.push_back(py_stream.pop_front());
          else claim.beats.push_back(raw_stream.pop_front());
        end
        claims.push_back(claim);
        if (py_pop) py_beats_claimed += int'(py_req.len) + 1;
        else raw_beats_claimed += int'(raw_req.req.len) + 1;
        if (py_pop) void'(py_reqs.pop_front());
        else void'(raw_reqs.pop_front());
      end
      if (raw_beat_pop) begin
        void'(raw_beats.pop_front());
        if (raw_beats_claimed != 0) raw_beats_claimed--;
      end
      if (py_beat_pop) begin
        void'(py_beats.pop_front());
        if (py_beats_claimed != 0) py_beats_claimed--;
      end
      if (dat_take) begin
        beats_owed--;
      end
      if (other_left != 0) begin
        other_left--;
      end else if (req_ready && !req_valid && start_other) begin
        other_left = AXI_MAX_BEATS;
      end else if (req_ready && !req_valid && (($urandom() % 100) < other_pct)) begin
        other_left = ($urandom() % AXI_MAX_BEATS) + 1;
      end
      if (start_other && other_left == 0) begin
        fail("directed output burst could not start");
      end
      offer_waiting = req_valid && !req_ready;
      offer_held    = req;
    end
    halt_seen = halt;
  endtask

  // the controller's halt: settle, wait for the open burst to end, then one flush cycle
  task automatic halt_and_flush(int unsigned settle);
    int unsigned timeout;
    halt_next = 1'b1;
    repeat (settle) step();
    timeout = 0;
    while (burst_open) begin
      step();
      timeout++;
      if (timeout == 1000) begin
        fail("burst still open in a halt");
        break;
      end
    end
    halt_next  = 1'b0;
    flush_next = 1'b1;
    step();
    flush_next = 1'b0;
    step();
    if (!idle) begin
      fail("not idle after the flush");
    end
  endtask

  task automatic drain();
    int unsigned timeout;
    timeout = 0;
    while (raw_reqs.size() != 0 || py_reqs.size() != 0 || beats_owed != 0 || !idle) begin
      step();
      timeout++;
      if (timeout == 20000) begin
        fail("clients not drained");
        break;
      end
    end
  endtask

  initial begin
    int unsigned halts;

    repeat (3) step();
    rst_n = 1'b1;
    repeat (2) step();

    // a request offered while the master writes a burst of its own, then a halt before the
    // master is free again. the request must stay offered until the master takes it
    for (int delay = 0; delay < 6; delay++) begin
      for (int pyramid = 0; pyramid < 2; pyramid++) begin
        space_pct = 100;
        other_pct = 0;
        step();
        add_burst(pyramid != 0);
        step(1'b1);
        // the request reaches the offer register two cycles after its client offers it
        step();
        for (int c = 0; c <= delay; c++) begin
          step();
        end
        if (!(req_valid && !req_ready)) begin
          fail("directed request not waiting when the halt starts");
        end
        halt_and_flush(SettleCycles + 8);
        drain();
      end
    end
    if (held_in_halt == 0) begin
      fail("no request was held across a halt");
    end

    // random traffic, rates and halts
    halts = 0;
    for (int c = 0; c < RandomCycles; c++) begin
      if (c % 5000 == 0) begin
        space_pct = 20 + ($urandom() % 81);
        other_pct = $urandom() % 40;
        new_pct   = 5 + ($urandom() % 40);
      end
      if (($urandom() % 100) < new_pct && raw_reqs.size() < 4) add_burst(1'b0);
      if (($urandom() % 100) < new_pct && py_reqs.size() < 4) add_burst(1'b1);
      if (($urandom() % 1500) == 0) begin
        halt_and_flush(($urandom() % 2 == 0) ? 1 : SettleCycles);
        halts++;
      end else begin
        step();
      end
    end
    space_pct = 100;
    drain();

    $display(
        "ingress_wr_arb: %0d requests, %0d taken in a halt, %0d held in a halt, %0d beats, %0d halts",
        taken, taken_in_halt, held_in_halt, beats_checked, halts);
    if (taken_in_halt == 0) begin
      fail("no request was taken during a halt");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL (%0d errors)", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
