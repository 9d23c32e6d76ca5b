module tcn_ltm_top_checker (
    input logic clk_i,
    input logic rst_ni,

    input logic s_apb_pready_o,
    input logic irq_o,
    input logic m_axi_arvalid_o,
    input logic m_axi_rready_o,
    input logic m_axi_awvalid_o,
    input logic m_axi_wvalid_o,
    input logic m_axi_bready_o
);

  // block ports in reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      assert (!s_apb_pready_o && !irq_o && !m_axi_arvalid_o && !m_axi_rready_o
              && !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_bready_o)
      else $error("block port valid or ready high during reset");
    end
  end

  // both response readies from the first cycle after reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rready_o && m_axi_bready_o)
  else $error("rready or bready low out of reset");

endmodule
