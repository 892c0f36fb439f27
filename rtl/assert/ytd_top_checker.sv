// Port-level reset rule of the top.
module ytd_top_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] in_tready,
    input logic [NUM_ACCS-1:0] acc_tvalid,
    input logic [NUM_ACCS-1:0] res_tready,
    input logic [NUM_ACCS-1:0] acc_reset_req,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic pready,
    input logic irq
);

  // QUIET IN RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      in_tready == '0 && acc_tvalid == '0 && res_tready == '0 && acc_reset_req == '1
      && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !pready && !irq);

endmodule
