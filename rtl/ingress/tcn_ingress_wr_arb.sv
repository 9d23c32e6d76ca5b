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
    output logic                        burst_open_o,
    output logic                        idle_o
);

  typedef enum logic [1:0] {
    ArbIdle,
    ArbOffer,
    ArbData
  } arb_state_e;

  arb_state_e             state_q;
  logic                   pyramid_q;
  logic                   last_pyramid_q;
  logic                   choose_pyramid;
  logic                   req_take;
  logic                   dat_take;
  logic                   raw_done_q;
  logic       [TAG_W-1:0] raw_done_tag_q;

  // alternate when both sources have a burst ready
  assign choose_pyramid  = py_req_valid_i && (!raw_req_valid_i || !last_pyramid_q);

  assign req_valid_o     = (state_q == ArbOffer);
  assign req_o           = pyramid_q ? py_req_i : raw_req_i.req;
  assign req_take        = req_valid_o && req_ready_i;

  assign raw_req_ready_o = req_ready_i && (state_q == ArbOffer) && !pyramid_q;
  assign py_req_ready_o  = req_ready_i && (state_q == ArbOffer) && pyramid_q;

  assign dat_valid_o     = (state_q == ArbData) && (pyramid_q ? py_dat_valid_i : raw_dat_valid_i);
  assign dat_o           = pyramid_q ? py_dat_i : raw_dat_i;
  assign dat_take        = dat_valid_o && dat_ready_i;
  assign raw_dat_ready_o = dat_ready_i && (state_q == ArbData) && !pyramid_q;
  assign py_dat_ready_o  = dat_ready_i && (state_q == ArbData) && pyramid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ArbIdle;
      pyramid_q      <= 1'b0;
      last_pyramid_q <= 1'b0;
      raw_done_q     <= 1'b0;
      raw_done_tag_q <= '0;
    end else if (flush_i) begin
      state_q        <= ArbIdle;
      pyramid_q      <= 1'b0;
      last_pyramid_q <= 1'b0;
      raw_done_q     <= 1'b0;
      raw_done_tag_q <= '0;
    end else begin
      raw_done_q <= req_take && !pyramid_q && raw_req_i.job_end;
      if (req_take && !pyramid_q && raw_req_i.job_end) begin
        raw_done_tag_q <= raw_req_i.req.tag;
      end
      unique case (state_q)
        ArbIdle: begin
          if (!halt_i && (raw_req_valid_i || py_req_valid_i)) begin
            state_q   <= ArbOffer;
            pyramid_q <= choose_pyramid;
          end
        end
        ArbOffer: begin
          if (req_take) begin
            state_q        <= ArbData;
            last_pyramid_q <= pyramid_q;
          end
        end
        ArbData: begin
          if (dat_take && dat_o.last) begin
            state_q <= ArbIdle;
          end
        end
        default: state_q <= ArbIdle;
      endcase
    end
  end

  assign raw_done_o     = raw_done_q;
  assign raw_done_tag_o = raw_done_tag_q;
  assign burst_open_o   = (state_q == ArbData);
  assign idle_o         = (state_q == ArbIdle);

endmodule
