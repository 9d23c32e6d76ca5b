`timescale 1ps / 1ps

module tcn_gls_apb_host (
    input  logic        clk_i,
    output logic        s_apb_psel_o,
    output logic        s_apb_penable_o,
    output logic        s_apb_pwrite_o,
    output logic [11:0] s_apb_paddr_o,
    output logic [31:0] s_apb_pwdata_o,
    output logic [ 3:0] s_apb_pstrb_o,
    output logic [ 2:0] s_apb_pprot_o,
    input  logic [31:0] s_apb_prdata_i,
    input  logic        s_apb_pready_i,
    input  logic        s_apb_pslverr_i
);

  longint unsigned transfers = 0;
  integer random_state = 3;
  logic [31:0] prdata_held;
  logic pready_held;
  logic pslverr_held;

  always @(negedge clk_i) begin
    prdata_held  <= s_apb_prdata_i;
    pready_held  <= s_apb_pready_i;
    pslverr_held <= s_apb_pslverr_i;
  end

  task automatic idle();
    s_apb_psel_o    <= 1'b0;
    s_apb_penable_o <= 1'b0;
    s_apb_pwrite_o  <= 1'b0;
    s_apb_paddr_o   <= '0;
    s_apb_pwdata_o  <= '0;
    s_apb_pstrb_o   <= '0;
    s_apb_pprot_o   <= '0;
  endtask

  // setup phase, then access phase until pready; an unknown pready ends the transfer as a
  // time-out, so that it is reported instead of read as low
  task automatic transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                          input int max_wait, output logic [31:0] read_data, output logic error,
                          output bit timed_out);
    int waited;

    @(posedge clk_i);
    s_apb_psel_o <= 1'b1;
    s_apb_penable_o <= 1'b0;
    s_apb_pwrite_o <= write;
    s_apb_paddr_o <= address;
    s_apb_pwdata_o <= write ? data : $random(random_state);
    s_apb_pstrb_o <= write ? 4'hf : 4'h0;
    s_apb_pprot_o <= 3'b000;

    @(posedge clk_i);
    s_apb_penable_o <= 1'b1;

    timed_out = 1'b0;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (pready_held === 1'b1) break;
      waited++;
      if (pready_held !== 1'b0 || waited > max_wait) begin
        timed_out = 1'b1;
        break;
      end
    end
    read_data = prdata_held;
    error = pslverr_held;
    transfers++;

    s_apb_psel_o <= 1'b0;
    s_apb_penable_o <= 1'b0;
    s_apb_pwdata_o <= $random(random_state);
    s_apb_paddr_o <= 12'($random(random_state));
  endtask

endmodule
