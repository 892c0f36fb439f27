// Port-level reset rule and head frame state of the top.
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
    input logic [NUM_CONTEXTS-1:0] ctx_opening,
    input logic grant_valid,
    input tag_t grant_tag,
    input stream_t grant_stream,
    input logic [$clog2(CONTEXTS_PER_STREAM)-1:0] grant_slot  // low bits of the grant's frame
);

  localparam logic [2:0] CTX_OPEN = 3'd1;
  localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM);

  // QUIET IN RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      in_tready == '0 && acc_tvalid == '0 && res_tready == '0 && acc_reset_req == '1
      && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !pready && !irq);

  // CLOSED HEADS
  // A head's frame is open only while its context is open for the very open that admitted it.
  // The model counts the opens of each context and keeps, per tag, the count of the open that
  // its grant found, so that neither frame numbers nor sequence numbers enter the check. Every
  // head of a frame that has returned is thus seen closed, also once its context holds a later
  // frame or the same frame number again.
  int unsigned context_opens[NUM_CONTEXTS];
  int unsigned tag_open_count[NUM_TAGS];
  context_t tag_context[NUM_TAGS];
  context_t grant_context;

  assign grant_context = {grant_stream, grant_slot};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        context_opens[c] <= 0;
      end
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (ctx_opening[c]) begin
          context_opens[c] <= context_opens[c] + 1;
        end
      end
      if (grant_valid) begin
        tag_context[grant_tag] <= grant_context;
        tag_open_count[grant_tag] <= context_opens[grant_context]
            + (ctx_opening[grant_context] ? 1 : 0);
      end
    end
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head
    context_t head_context;
    logic frame_open;

    assign head_context = {stream_t'(stream), head[stream].frame_seq[SLOT_W-1:0]};
    assign frame_open = ctx_state[head_context] == CTX_OPEN && !ctx_opening[head_context]
        && context_opens[head_context] == tag_open_count[head[stream].tag];

    a_head_context :
    assert property (@(posedge clk) disable iff (!rst_n)
        head[stream].valid |-> tag_context[head[stream].tag] == head_context)
    else $error("stream %0d head of tag %0d names context %0d, its grant %0d", stream,
                head[stream].tag, head_context, tag_context[head[stream].tag]);

    a_head_closed_by_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        head[stream].valid |-> head_closed[stream] == !frame_open)
    else $error("stream %0d head of tag %0d seen %s", stream, head[stream].tag,
                frame_open ? "closed while open" : "open while closed");
  end

endmodule
