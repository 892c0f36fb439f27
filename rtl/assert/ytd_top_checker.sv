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
    input logic irq,
    input head_t [NUM_STREAMS-1:0] head,
    input logic [NUM_CONTEXTS-1:0][2:0] ctx_state
);

  // QUIET IN RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      in_tready == '0 && acc_tvalid == '0 && res_tready == '0 && acc_reset_req == '1
      && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !pready && !irq);

  // HEADS HOLD THEIR CONTEXT
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head
    a_head_context_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        head[stream].valid |-> ctx_state[head[stream].frame_context] != 3'd0);
  end

endmodule
