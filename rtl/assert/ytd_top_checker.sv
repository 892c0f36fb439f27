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
    input logic [NUM_STREAMS-1:0] head_closed,  // as the scheduler sees it
    input logic [NUM_CONTEXTS-1:0][2:0] ctx_state,
    input frame_t [NUM_CONTEXTS-1:0] ctx_frame,
    input logic [NUM_CONTEXTS-1:0] ctx_opening,
    input frame_t opening_frame
);

  localparam logic [2:0] CTX_OPEN = 3'd1;
  localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM);

  // QUIET IN RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      in_tready == '0 && acc_tvalid == '0 && res_tready == '0 && acc_reset_req == '1
      && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !pready && !irq);

  // CLOSED HEADS
  // A head's frame is open only while its context is open for that very frame. Every head of a
  // frame that has returned is thus seen closed, also once its context holds frame f + 4.
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head
    context_t head_context;
    frame_t opened_frame;  // of the head's context, if its open is being written
    logic frame_open;

    assign head_context = {stream_t'(stream), head[stream].frame[SLOT_W-1:0]};
    assign opened_frame = opening_frame
        - frame_t'(SLOT_W'(opening_frame[SLOT_W-1:0] - head[stream].frame[SLOT_W-1:0]));
    assign frame_open = (ctx_state[head_context] == CTX_OPEN && ctx_frame[head_context] == head[stream].frame)
        || (ctx_opening[head_context] && opened_frame == head[stream].frame);

    a_head_closed_by_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        head[stream].valid |-> head_closed[stream] == !frame_open)
    else $error("stream %0d head of frame %0d seen %s", stream, head[stream].frame,
                frame_open ? "closed while open" : "open while closed");
  end

endmodule
