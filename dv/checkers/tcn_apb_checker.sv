module tcn_apb_checker
  import tcn_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  s_apb_psel_i,
    input logic                  s_apb_penable_i,
    input logic                  s_apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] s_apb_paddr_i,
    input logic [APB_DATA_W-1:0] s_apb_pwdata_i,
    input logic [           3:0] s_apb_pstrb_i,
    input logic [           2:0] s_apb_pprot_i,
    input logic [APB_DATA_W-1:0] s_apb_prdata_i,
    input logic                  s_apb_pready_i,
    input logic                  s_apb_pslverr_i
);

  // the register map comes from the software header, so the two cannot drift
  import "DPI-C" pure function int tcn_reg_mapped(input int address);
  import "DPI-C" pure function int unsigned tcn_reg_const(input string name);

  localparam int unsigned PushMaxWait = 16;

  logic [APB_ADDR_W-1:0] ctrl_address;
  logic [APB_ADDR_W-1:0] id_address;
  logic [APB_ADDR_W-1:0] version_address;
  logic [APB_DATA_W-1:0] id_value;
  logic [APB_DATA_W-1:0] version_value;
  logic [APB_DATA_W-1:0] push_bit;

  assign ctrl_address = APB_ADDR_W'(tcn_reg_const("CTRL"));
  assign id_address = APB_ADDR_W'(tcn_reg_const("ID"));
  assign version_address = APB_ADDR_W'(tcn_reg_const("VERSION"));
  assign id_value = tcn_reg_const("ID_VALUE");
  assign version_value = tcn_reg_const("VERSION_VALUE");
  assign push_bit = tcn_reg_const("CTRL_PUSH");

  logic access;
  logic done;
  logic mapped;
  logic full_strobes;
  logic push;
  logic curve_write;
  logic [APB_ADDR_W-1:0] word;
  logic [4:0] wait_q;

  always_comb begin
    access = s_apb_psel_i && s_apb_penable_i;
    done = access && s_apb_pready_i;
    word = {s_apb_paddr_i[APB_ADDR_W-1:2], 2'b00};
    mapped = tcn_reg_mapped(int'(word)) != 0;
    full_strobes = s_apb_pstrb_i == 4'hf;
    push = s_apb_pwrite_i && word == ctrl_address && (s_apb_pwdata_i & push_bit) != '0;
    // a curve bank held by a queued job refuses writes
    curve_write = s_apb_pwrite_i && word >= APB_ADDR_W'('h800);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (access && !s_apb_pready_i) wait_q <= wait_q + 1'b1;
    else wait_q <= '0;
  end

  // host side
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_apb_psel_i && !s_apb_penable_i |=> s_apb_psel_i && s_apb_penable_i && $stable(
      {s_apb_pwrite_i, s_apb_paddr_i, s_apb_pwdata_i, s_apb_pstrb_i, s_apb_pprot_i}
  ))
  else $error("APB setup phase not followed by its access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !s_apb_pready_i |=> access && $stable(
      {s_apb_pwrite_i, s_apb_paddr_i, s_apb_pwdata_i, s_apb_pstrb_i, s_apb_pprot_i}
  ))
  else $error("APB access changed before pready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s_apb_penable_i |-> s_apb_psel_i)
  else $error("penable without psel");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done |=> !s_apb_penable_i)
  else $error("penable held after the transfer completed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_apb_psel_i && !s_apb_pwrite_i |-> s_apb_pstrb_i == 4'h0)
  else $error("pstrb set on a read");

  // wait states
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && !push |-> s_apb_pready_i)
  else $error("wait state on an access to %03h", s_apb_paddr_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !s_apb_pready_i |-> 32'(wait_q) < PushMaxWait)
  else $error("push took more than %0d wait states", PushMaxWait);

  // error response
  assert property (@(posedge clk_i) disable iff (!rst_ni) done && !mapped |-> s_apb_pslverr_i)
  else $error("access to unmapped %03h answered OKAY", s_apb_paddr_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done && s_apb_pwrite_i && !full_strobes |-> s_apb_pslverr_i)
  else $error("write to %03h with pstrb %0h answered OKAY", s_apb_paddr_i, s_apb_pstrb_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done && mapped && !(s_apb_pwrite_i && !full_strobes) && !push && !curve_write
    |-> !s_apb_pslverr_i)
  else $error("access to %03h answered PSLVERR", s_apb_paddr_i);

  // constant registers
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done && !s_apb_pwrite_i && word == id_address |-> s_apb_prdata_i == id_value)
  else $error("ID read %08h", s_apb_prdata_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done && !s_apb_pwrite_i && word == version_address |-> s_apb_prdata_i == version_value)
  else $error("VERSION read %08h", s_apb_prdata_i);

  // reset
  assert property (@(posedge clk_i) !rst_ni |-> !s_apb_pready_i)
  else $error("pready high during reset");

endmodule
