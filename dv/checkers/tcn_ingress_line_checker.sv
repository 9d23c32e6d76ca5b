module tcn_ingress_line_checker #(
    parameter int unsigned SLOTS = 7
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [SLOTS-1:0] line_write,
    input logic [SLOTS-1:0] line_read,
    input logic [SLOTS-1:0] line_request,
    input logic [SLOTS-1:0] line_port_write
);

  // every read and write reaches its slot's one-port RAM
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (line_read & ~(line_request & ~line_port_write)) == '0)
  else
    $error(
        "line buffer read dropped: read %b write %b port %b/%b",
        line_read,
        line_write,
        line_request,
        line_port_write
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (line_write & ~(line_request & line_port_write)) == '0)
  else
    $error(
        "line buffer write dropped: read %b write %b port %b/%b",
        line_read,
        line_write,
        line_request,
        line_port_write
    );

endmodule

bind tcn_ingress_defect tcn_ingress_line_checker u_line_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .line_write(write_enable),
    .line_read(read_enable),
    .line_request({
      gen_line[6].u_line.req_i,
      gen_line[5].u_line.req_i,
      gen_line[4].u_line.req_i,
      gen_line[3].u_line.req_i,
      gen_line[2].u_line.req_i,
      gen_line[1].u_line.req_i,
      gen_line[0].u_line.req_i
    }),
    .line_port_write({
      gen_line[6].u_line.we_i,
      gen_line[5].u_line.we_i,
      gen_line[4].u_line.we_i,
      gen_line[3].u_line.we_i,
      gen_line[2].u_line.we_i,
      gen_line[1].u_line.we_i,
      gen_line[0].u_line.we_i
    })
);
