module tcn_tb_apb_host
  import tcn_pkg::*;
(
    input  logic                  clk_i,
    output logic                  s_apb_psel_o,
    output logic                  s_apb_penable_o,
    output logic                  s_apb_pwrite_o,
    output logic [APB_ADDR_W-1:0] s_apb_paddr_o,
    output logic [APB_DATA_W-1:0] s_apb_pwdata_o,
    output logic [           3:0] s_apb_pstrb_o,
    output logic [           2:0] s_apb_pprot_o,
    input  logic [APB_DATA_W-1:0] s_apb_prdata_i,
    input  logic                  s_apb_pready_i,
    input  logic                  s_apb_pslverr_i
);

  longint unsigned transfers;
  int unsigned wait_states;

  // setup phase, then access phase until pready
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] write_data, input logic [3:0] strobe,
                          input int unsigned max_wait, output logic [APB_DATA_W-1:0] read_data,
                          output logic error, output bit timed_out);
    int unsigned waited;

    @(posedge clk_i);
    s_apb_psel_o <= 1'b1;
    s_apb_penable_o <= 1'b0;
    s_apb_pwrite_o <= write;
    s_apb_paddr_o <= address;
    s_apb_pwdata_o <= write ? write_data : $urandom;
    s_apb_pstrb_o <= write ? strobe : 4'b0000;
    s_apb_pprot_o <= 3'b000;

    @(posedge clk_i);
    s_apb_penable_o <= 1'b1;

    timed_out = 1'b0;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (s_apb_pready_i) break;
      waited++;
      if (waited > max_wait) begin
        timed_out = 1'b1;
        break;
      end
    end
    read_data = s_apb_prdata_i;
    error = s_apb_pslverr_i;
    wait_states = waited;
    transfers++;

    s_apb_psel_o <= 1'b0;
    s_apb_penable_o <= 1'b0;
    s_apb_pwdata_o <= $urandom;
    s_apb_paddr_o <= APB_ADDR_W'($urandom);
  endtask

  // reads back to back, each setup phase in the cycle after the previous access phase
  task automatic read_sequence(input logic [APB_ADDR_W-1:0] addresses[$],
                               input int unsigned max_wait,
                               output logic [APB_DATA_W-1:0] read_data[$], output bit failed);
    int unsigned waited;

    read_data.delete();
    failed = 1'b0;
    @(posedge clk_i);
    foreach (addresses[i]) begin
      s_apb_psel_o <= 1'b1;
      s_apb_penable_o <= 1'b0;
      s_apb_pwrite_o <= 1'b0;
      s_apb_paddr_o <= addresses[i];
      s_apb_pwdata_o <= $urandom;
      s_apb_pstrb_o <= 4'b0000;
      s_apb_pprot_o <= 3'b000;

      @(posedge clk_i);
      s_apb_penable_o <= 1'b1;

      waited = 0;
      forever begin
        @(posedge clk_i);
        if (s_apb_pready_i) break;
        waited++;
        if (waited > max_wait) break;
      end
      if (!s_apb_pready_i || s_apb_pslverr_i) failed = 1'b1;
      read_data.push_back(s_apb_prdata_i);
      wait_states = waited;
      transfers++;
      if (failed) break;
    end

    s_apb_psel_o <= 1'b0;
    s_apb_penable_o <= 1'b0;
    s_apb_pwdata_o <= $urandom;
    s_apb_paddr_o <= APB_ADDR_W'($urandom);
  endtask

  task automatic idle();
    s_apb_psel_o <= 1'b0;
    s_apb_penable_o <= 1'b0;
    s_apb_pwrite_o <= 1'b0;
    s_apb_paddr_o <= '0;
    s_apb_pwdata_o <= '0;
    s_apb_pstrb_o <= '0;
    s_apb_pprot_o <= '0;
  endtask

endmodule
