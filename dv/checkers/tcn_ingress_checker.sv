module tcn_ingress_checker
  import tcn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  s_axis_tvalid_i,
    input logic                  s_axis_tready_o,
    input logic                  jc_in_start_i,
    input logic                  in_jc_ready_o,
    input logic                  in_jc_last_o,
    input logic                  in_jc_written_o,
    input logic      [TAG_W-1:0] in_jc_written_tag_o,
    input logic                  jc_all_halt_i,
    input logic                  jc_all_flush_i,
    input logic                  in_ow_req_valid_o,
    input logic                  ow_in_req_ready_i,
    input tcn_wreq_t             in_ow_req_o,
    input logic                  in_ow_dat_valid_o,
    input logic                  ow_in_dat_ready_i,
    input tcn_wdat_t             in_ow_dat_o,

    input logic      py_req_valid,
    input logic      py_req_ready,
    input tcn_wreq_t py_req,
    input logic      py_dat_valid,
    input logic      py_dat_ready,
    input tcn_wdat_t py_dat,

    input logic       padding,
    input logic       beat_push,
    input logic       beat_room,
    input logic       frame_push,
    input logic       frame_full,
    input logic [3:0] live_rows,
    input logic [6:0] line_write,
    input logic [6:0] line_read,
    input logic       line_push,
    input logic       line_room,
    input logic       pack_emit,
    input logic       pack_room,
    input logic       pack_req_push,
    input logic       pack_req_room,
    input logic       pack_tail,
    input logic       pack_take,
    input logic       pack_pair_emits,
    input logic       frame_list_push,
    input logic       frame_list_room
);

  localparam int unsigned LineSlots = 7;
  localparam int unsigned PageBeats = PAGE_BYTES / BEAT_BYTES;

  logic [BURST_LEN_W:0] owed_q;
  logic                 req_take;
  logic                 dat_take;

  assign req_take = in_ow_req_valid_o && ow_in_req_ready_i;
  assign dat_take = in_ow_dat_valid_o && ow_in_dat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (jc_all_flush_i) begin
      owed_q <= '0;
    end else if (req_take) begin
      owed_q <= {1'b0, in_ow_req_o.len} + 1'b1;
    end else if (dat_take) begin
      owed_q <= owed_q - 1'b1;
    end
  end

  // reset, sampled on the falling edge so that a reset held from time zero has taken effect
  assert property (@(negedge clk_i)
      !rst_ni |-> !in_ow_req_valid_o && !in_ow_dat_valid_o && !in_jc_last_o && !in_jc_written_o)
  else $error("ingress active during reset");

  // the top masks the stream ready with reset, so the flop holds the first cycle's value
  assert property (@(negedge clk_i) !rst_ni |-> s_axis_tready_o)
  else $error("stream ready flop not set during reset");

  // stream
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      padding && !jc_all_halt_i |-> !s_axis_tready_o)
  else $error("stream ready while padding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) jc_in_start_i |-> in_jc_ready_o)
  else $error("job started while ingress not ready");

  // write client request
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
      in_ow_req_valid_o && !ow_in_req_ready_i |=> in_ow_req_valid_o && $stable(
      in_ow_req_o
  ))
  else $error("write request dropped or changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ow_req_valid_o |-> (in_ow_req_o.addr[3:0] == '0))
  else $error("write request not beat aligned");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ow_req_valid_o |-> ({1'b0, in_ow_req_o.addr[11:4]} + in_ow_req_o.len) < 9'(PageBeats))
  else $error("write burst crosses 4 KB at %h len %0d", in_ow_req_o.addr, in_ow_req_o.len);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ow_req_valid_o |-> in_ow_req_o.len <= BURST_LEN_W'(AXI_MAX_BEATS - 1))
  else $error("write burst longer than 16 beats");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take |-> (owed_q == '0))
  else $error("write request while beats of the previous burst are owed");

  // write client data
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
      in_ow_dat_valid_o && !ow_in_dat_ready_i |=> in_ow_dat_valid_o && $stable(
      in_ow_dat_o
  ))
  else $error("write data dropped or changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
      (owed_q != '0) |-> in_ow_dat_valid_o)
  else $error("gap in write data after the request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ow_dat_valid_o |-> (owed_q != '0))
  else $error("write data before its request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ow_dat_valid_o |-> (in_ow_dat_o.last == (owed_q == 1)))
  else $error("write last flag on the wrong beat");

  // completion
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_jc_written_o |-> !(req_take && (in_ow_req_o.tag == in_jc_written_tag_o)))
  else $error("job written in the cycle of one of its requests");

  // pyramid channels
  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
      py_req_valid && !py_req_ready |=> py_req_valid && $stable(
      py_req
  ))
  else $error("pyramid request dropped or changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni || jc_all_flush_i)
      py_dat_valid && !py_dat_ready |=> py_dat_valid && $stable(
      py_dat
  ))
  else $error("pyramid data dropped or changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      py_req_valid |-> ({1'b0, py_req.addr[11:4]} + py_req.len) < 9'(PageBeats) && (py_req.addr[3:0] == '0))
  else $error("pyramid burst misaligned or crossing 4 KB");

  // buffers
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> beat_room)
  else $error("stream beat pushed into a full fifo");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_push |-> !frame_full)
  else $error("frame context pushed into a full ring");

  assert property (@(posedge clk_i) disable iff (!rst_ni) live_rows <= 4'(LineSlots))
  else $error("%0d rows held in %0d line buffers", live_rows, LineSlots);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (line_write & line_read) == '0)
  else $error("line buffer slot read and written in the same cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) line_push |-> line_room)
  else $error("defect output pushed beyond its credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_emit |-> pack_room)
  else $error("packed beat pushed into a full fifo");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_req_push |-> pack_req_room)
  else $error("raw request pushed into a full fifo");

  // the packer's ready ignores the pair, because a pair taken beside the tail never emits
  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_tail && pack_take |-> !pack_pair_emits)
  else $error("packed pair emits beside the row tail");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_list_push |-> frame_list_room)
  else $error("pyramid frame list overflow");

endmodule

bind tcn_ingress tcn_ingress_checker u_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .s_axis_tvalid_i    (s_axis_tvalid_i),
    .s_axis_tready_o    (s_axis_tready_o),
    .jc_in_start_i      (jc_in_start_i),
    .in_jc_ready_o      (in_jc_ready_o),
    .in_jc_last_o       (in_jc_last_o),
    .in_jc_written_o    (in_jc_written_o),
    .in_jc_written_tag_o(in_jc_written_tag_o),
    .jc_all_halt_i      (jc_all_halt_i),
    .jc_all_flush_i     (jc_all_flush_i),
    .in_ow_req_valid_o  (in_ow_req_valid_o),
    .ow_in_req_ready_i  (ow_in_req_ready_i),
    .in_ow_req_o        (in_ow_req_o),
    .in_ow_dat_valid_o  (in_ow_dat_valid_o),
    .ow_in_dat_ready_i  (ow_in_dat_ready_i),
    .in_ow_dat_o        (in_ow_dat_o),
    .py_req_valid       (py_req_valid),
    .py_req_ready       (py_req_ready),
    .py_req             (py_req),
    .py_dat_valid       (py_dat_valid),
    .py_dat_ready       (py_dat_ready),
    .py_dat             (py_dat),
    .padding            (u_stream.pad_q),
    .beat_push          (stream_beat_valid),
    .beat_room          (stream_beat_ready),
    .frame_push         (frame_push),
    .frame_full         (frame_full),
    .live_rows          (u_defect.live_rows),
    .line_write         (u_defect.write_enable),
    .line_read          (u_defect.read_enable),
    .line_push          (u_defect.out_push),
    .line_room          (u_defect.u_out_fifo.in_ready_o),
    .pack_emit          (u_pack.emit),
    .pack_room          (u_pack.dat_ready_in),
    .pack_req_push      (u_pack.req_push),
    .pack_req_room      (u_pack.req_ready_in),
    .pack_tail          (u_pack.tail_valid_q),
    .pack_take          (u_pack.px_take),
    .pack_pair_emits    (u_pack.pair_emits),
    .frame_list_push    (u_frame_list.in_valid_i),
    .frame_list_room    (frame_list_ready)
);
