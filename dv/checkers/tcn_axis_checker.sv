module tcn_axis_checker (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        s_axis_tvalid_i,
    input logic        s_axis_tready_i,
    input logic [31:0] s_axis_tdata_i,
    input logic [ 3:0] s_axis_tuser_i,
    input logic        s_axis_tlast_i,
    input logic        halted_i
);

  logic first_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) first_cycle_q <= 1'b1;
    else first_cycle_q <= 1'b0;
  end

  assert property (@(posedge clk_i) !rst_ni |-> !s_axis_tready_i)
  else $error("tready high during reset");

  assert property (@(posedge clk_i) rst_ni && first_cycle_q |-> s_axis_tready_i)
  else $error("tready low in the first cycle after reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_i |-> s_axis_tready_i)
  else $error("tready low while halted");

  // source side
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axis_tvalid_i && !s_axis_tready_i |=> s_axis_tvalid_i && $stable(
      {s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i}
  ))
  else $error("stream beat changed or tvalid dropped before tready");

endmodule
