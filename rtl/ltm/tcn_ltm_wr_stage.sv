module tcn_ltm_wr_stage
  import tcn_ltm_pkg::*;
#(
    parameter int unsigned STAGE_BEATS  = 32,
    parameter int unsigned QUEUE_BURSTS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic halt_i,
    input logic flush_i,

    input  logic            [WR_CLIENTS-1:0] beat_valid_i,
    output logic            [WR_CLIENTS-1:0] beat_ready_o,
    input  tcn_ltm_wbeat_t  [WR_CLIENTS-1:0] beat_i,
    input  logic            [WR_CLIENTS-1:0] burst_valid_i,
    output logic            [WR_CLIENTS-1:0] burst_ready_o,
    input  tcn_ltm_wburst_t [WR_CLIENTS-1:0] burst_i,

    // head burst of each client, valid once all its beats are staged
    output logic            [WR_CLIENTS-1:0] head_valid_o,
    output tcn_ltm_wburst_t [WR_CLIENTS-1:0] head_o,
    input  logic            [WR_CLIENTS-1:0] head_take_i,

    // beats of taken bursts, data in the cycle after the read
    input  logic                             read_i,
    input  logic           [WR_CLIENT_W-1:0] read_client_i,
    output tcn_ltm_wbeat_t                   read_beat_o,

    output logic staged_o
);

  localparam int unsigned PointerW = $clog2(STAGE_BEATS);
  localparam int unsigned CountW = $clog2(STAGE_BEATS + 1);
  localparam int unsigned RamDepth = WR_CLIENTS * STAGE_BEATS;
  localparam int unsigned RamAddrW = WR_CLIENT_W + PointerW;
  localparam int unsigned BeatW = $bits(tcn_ltm_wbeat_t);

  // push arbitration, one client per cycle into the shared RAM
  logic           [ WR_CLIENTS-1:0]               push_request;
  logic           [ WR_CLIENTS-1:0]               push_grant;
  logic           [WR_CLIENT_W-1:0]               push_client;
  logic           [WR_CLIENT_W-1:0]               push_turn_q;
  logic                                           push;

  logic           [ WR_CLIENTS-1:0][PointerW-1:0] write_pointer_q;
  logic           [ WR_CLIENTS-1:0][PointerW-1:0] read_pointer_q;
  logic           [ WR_CLIENTS-1:0][  CountW-1:0] stored_q;
  logic           [ WR_CLIENTS-1:0][  CountW-1:0] unclaimed_q;

  // two-entry skid buffer per client, so that every client ready comes from a flop
  logic           [ WR_CLIENTS-1:0]               skid_ready;
  logic           [ WR_CLIENTS-1:0]               skid_valid;
  tcn_ltm_wbeat_t [ WR_CLIENTS-1:0]               skid_beat;

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_skid
    // verilator lint_off PINCONNECTEMPTY
    tcn_fifo #(
        .T    (tcn_ltm_wbeat_t),
        .DEPTH(2)
    ) u_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (beat_valid_i[c] && !halt_i),
        .in_ready_o (skid_ready[c]),
        .in_data_i  (beat_i[c]),
        .out_valid_o(skid_valid[c]),
        .out_ready_i(push_grant[c]),
        .out_data_o (skid_beat[c]),
        .count_o    ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_request
    assign push_request[c] = skid_valid[c] && (stored_q[c] != CountW'(STAGE_BEATS)) && !halt_i;
  end

  always_comb begin
    push_grant  = '0;
    push_client = '0;
    for (int offset = WR_CLIENTS; offset >= 1; offset--) begin
      logic [WR_CLIENT_W-1:0] index;
      index = push_turn_q + WR_CLIENT_W'(offset);
      if (push_request[index]) begin
        push_grant  = WR_CLIENTS'(1) << index;
        push_client = index;
      end
    end
  end

  assign push = (push_request != '0);

  // beats and bursts pushed during a halt are dropped, so a client never waits on a halted engine
  assign beat_ready_o = skid_ready | {WR_CLIENTS{halt_i}};

  // burst queues
  logic [WR_CLIENTS-1:0] queue_ready;
  logic [WR_CLIENTS-1:0] queue_valid;

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_queue
    // verilator lint_off PINCONNECTEMPTY
    tcn_fifo #(
        .T    (tcn_ltm_wburst_t),
        .DEPTH(QUEUE_BURSTS)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (burst_valid_i[c] && !halt_i),
        .in_ready_o (queue_ready[c]),
        .in_data_i  (burst_i[c]),
        .out_valid_o(queue_valid[c]),
        .out_ready_i(head_take_i[c]),
        .out_data_o (head_o[c]),
        .count_o    ()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign head_valid_o[c] = queue_valid[c] && (unclaimed_q[c] > CountW'(head_o[c].len));
  end

  assign burst_ready_o = queue_ready | {WR_CLIENTS{halt_i}};

  // staging counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_turn_q     <= '0;
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      unclaimed_q     <= '0;
    end else if (flush_i) begin
      push_turn_q     <= '0;
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      unclaimed_q     <= '0;
    end else begin
      if (push) begin
        push_turn_q                  <= push_client;
        write_pointer_q[push_client] <= write_pointer_q[push_client] + 1'b1;
      end
      if (read_i) begin
        read_pointer_q[read_client_i] <= read_pointer_q[read_client_i] + 1'b1;
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (push_grant[c] || (read_i && (read_client_i == WR_CLIENT_W'(c)))) begin
          stored_q[c] <= stored_q[c] + CountW'(push_grant[c])
                         - CountW'(read_i && (read_client_i == WR_CLIENT_W'(c)));
        end
        if (push_grant[c] || head_take_i[c]) begin
          unclaimed_q[c] <= unclaimed_q[c] + CountW'(push_grant[c])
                            - (head_take_i[c] ? CountW'(head_o[c].len) + 1'b1 : '0);
        end
      end
    end
  end

  // beat RAM, one region per client
  logic [BeatW-1:0] read_data;

  tcn_sram_1r1w #(
      .DEPTH    (RamDepth),
      .WIDTH    (BeatW),
      .READ_HOLD(1'b0)
  ) u_beats (
      .clk_i  (clk_i),
      .we_i   (push),
      .wlane_i(1'b1),
      .waddr_i(RamAddrW'({push_client, write_pointer_q[push_client]})),
      .wdata_i(skid_beat[push_client]),
      .re_i   (read_i),
      .raddr_i(RamAddrW'({read_client_i, read_pointer_q[read_client_i]})),
      .rdata_o(read_data)
  );

  assign read_beat_o = tcn_ltm_wbeat_t'(read_data);

  always_comb begin
    staged_o = (queue_valid != '0) || (skid_valid != '0);
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (stored_q[c] != '0) begin
        staged_o = 1'b1;
      end
    end
  end

endmodule
