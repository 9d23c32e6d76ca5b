module tcn_ingress_wr_arb
  import tcn_pkg::*;
  import tcn_ingress_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        halt_i,
    input  logic                        raw_req_valid_i,
    output logic                        raw_req_ready_o,
    input  tcn_in_raw_req_t             raw_req_i,
    input  logic                        raw_dat_valid_i,
    output logic                        raw_dat_ready_o,
    input  tcn_wdat_t                   raw_dat_i,
    input  logic                        py_req_valid_i,
    output logic                        py_req_ready_o,
    input  tcn_wreq_t                   py_req_i,
    input  logic                        py_dat_valid_i,
    output logic                        py_dat_ready_o,
    input  tcn_wdat_t                   py_dat_i,
    output logic                        req_valid_o,
    input  logic                        req_ready_i,
    output tcn_wreq_t                   req_o,
    output logic                        dat_valid_o,
    input  logic                        dat_ready_i,
    output tcn_wdat_t                   dat_o,
    output logic                        raw_done_o,
    output logic            [TAG_W-1:0] raw_done_tag_o,
    output logic                        py_pending_o,
    output logic            [TAG_W-1:0] py_pending_tag_o,
    output logic                        burst_open_o,
    output logic                        burst_open_d_o,
    output logic                        idle_o
);

  localparam int unsigned BeatDepth = 2;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);

  typedef enum logic [1:0] {
    SourceIdle,
    SourceRequest,
    SourceData
  } source_state_e;

  // source side
  source_state_e                  source_state_q;
  logic                           pyramid_q;
  logic                           last_pyramid_q;
  logic                           choose_pyramid;
  logic                           source_req_valid;
  logic                           source_req_take;
  logic                           source_dat_valid;
  tcn_wdat_t                      source_dat;
  logic                           source_dat_take;

  // master side
  tcn_wreq_t                      req_q;
  logic                           req_pyramid_q;
  logic                           req_job_end_q;
  logic                           req_full_q;
  logic                           req_full_d;
  logic                           req_valid_q;
  logic                           req_valid_d;
  logic                           req_take;
  logic                           burst_open_q;
  logic                           burst_open_d;
  logic                           beat_ready;
  logic                           beat_valid;
  logic                           dat_take;
  logic          [BeatCountW-1:0] beat_count;
  logic                           raw_done_q;
  logic          [     TAG_W-1:0] raw_done_tag_q;

  // alternate when both sources have a burst ready
  assign choose_pyramid   = py_req_valid_i && (!raw_req_valid_i || !last_pyramid_q);

  // every ready toward a source comes from flops, so a burst is taken from its source into the
  // request register and a two-beat buffer before it is offered to the write master
  assign raw_req_ready_o  = (source_state_q == SourceRequest) && !pyramid_q;
  assign py_req_ready_o   = (source_state_q == SourceRequest) && pyramid_q;
  assign source_req_valid = pyramid_q ? py_req_valid_i : raw_req_valid_i;
  assign source_req_take  = (source_state_q == SourceRequest) && source_req_valid;

  assign raw_dat_ready_o  = (source_state_q == SourceData) && !pyramid_q && beat_ready;
  assign py_dat_ready_o   = (source_state_q == SourceData) && pyramid_q && beat_ready;
  assign source_dat_valid = pyramid_q ? py_dat_valid_i : raw_dat_valid_i;
  assign source_dat       = pyramid_q ? py_dat_i : raw_dat_i;
  assign source_dat_take  = (source_state_q == SourceData) && beat_ready && source_dat_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_state_q <= SourceIdle;
      pyramid_q      <= 1'b0;
      last_pyramid_q <= 1'b0;
    end else if (flush_i) begin
      source_state_q <= SourceIdle;
      pyramid_q      <= 1'b0;
      last_pyramid_q <= 1'b0;
    end else begin
      unique case (source_state_q)
        SourceIdle: begin
          if (!halt_i && !req_full_q && (raw_req_valid_i || py_req_valid_i)) begin
            source_state_q <= SourceRequest;
            pyramid_q      <= choose_pyramid;
          end
        end
        SourceRequest: begin
          if (source_req_take) begin
            source_state_q <= SourceData;
            last_pyramid_q <= pyramid_q;
          end
        end
        SourceData: begin
          if (source_dat_take && source_dat.last) begin
            source_state_q <= SourceIdle;
          end
        end
        default: source_state_q <= SourceIdle;
      endcase
    end
  end

  // request register
  always_ff @(posedge clk_i) begin
    if (source_req_take) begin
      req_q         <= pyramid_q ? py_req_i : raw_req_i.req;
      req_pyramid_q <= pyramid_q;
      req_job_end_q <= !pyramid_q && raw_req_i.job_end;
    end
  end

  // burst beats
  tcn_fifo #(
      .T    (tcn_wdat_t),
      .DEPTH(BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (source_dat_take),
      .in_ready_o (beat_ready),
      .in_data_i  (source_dat),
      .out_valid_o(beat_valid),
      .out_ready_i(dat_take),
      .out_data_o (dat_o),
      .count_o    (beat_count)
  );

  // write master handshakes
  assign req_valid_o = req_valid_q;
  assign req_o       = req_q;
  assign req_take    = req_valid_q && req_ready_i;
  assign dat_valid_o = burst_open_q && beat_valid;
  assign dat_take    = dat_valid_o && dat_ready_i;

  always_comb begin
    req_full_d = req_full_q;
    if (req_take) begin
      req_full_d = 1'b0;
    end else if (source_req_take) begin
      req_full_d = 1'b1;
    end

    burst_open_d = burst_open_q;
    if (req_take) begin
      burst_open_d = 1'b1;
    end else if (dat_take && dat_o.last) begin
      burst_open_d = 1'b0;
    end

    // an offer starts only outside a halt, and one already made stays until it is taken
    req_valid_d = req_full_d && !burst_open_d && (req_valid_q || !halt_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_full_q     <= 1'b0;
      req_valid_q    <= 1'b0;
      burst_open_q   <= 1'b0;
      raw_done_q     <= 1'b0;
      raw_done_tag_q <= '0;
    end else if (flush_i) begin
      req_full_q     <= 1'b0;
      req_valid_q    <= 1'b0;
      burst_open_q   <= 1'b0;
      raw_done_q     <= 1'b0;
      raw_done_tag_q <= '0;
    end else begin
      req_full_q   <= req_full_d;
      req_valid_q  <= req_valid_d;
      burst_open_q <= burst_open_d;
      raw_done_q   <= req_take && !req_pyramid_q && req_job_end_q;
      if (req_take && !req_pyramid_q && req_job_end_q) begin
        raw_done_tag_q <= req_q.tag;
      end
    end
  end

  assign raw_done_o = raw_done_q;
  assign raw_done_tag_o = raw_done_tag_q;
  assign py_pending_o = req_full_q && req_pyramid_q;
  assign py_pending_tag_o = req_q.tag;
  assign burst_open_o = burst_open_q;
  assign burst_open_d_o = burst_open_d;
  assign idle_o           = (source_state_q == SourceIdle) && !req_full_q && !burst_open_q &&
                            (beat_count == '0);

endmodule
