// APB, interrupt and configuration-lock assertions of the register block.
module ytd_regs_checker
  import ytd_pkg::*;
#(
    localparam int unsigned SUM_W = TILE_COUNT_W + 3
) (
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic irq,

    input logic [NUM_STREAMS-1:0] irq_set,
    input logic [NUM_STREAMS-1:0] irq_status,
    input logic [NUM_STREAMS-1:0] irq_enable,
    input logic [NUM_ACCS-1:0] flush_request,
    input time_t now,
    input stream_cfg_t [NUM_STREAMS-1:0] stream_q,
    input level_cfg_t [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_q,
    input logic [NUM_STREAMS-1:0][NUM_LEVELS-1:0][SUM_W-1:0] level_total
);

  // A reset cycle still shows the values from before the reset, because a single reset cycle clears
  // nothing until its end. Checks against the past therefore skip the first cycle after reset.
  logic after_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_reset <= 1'b1;
    end else begin
      after_reset <= 1'b0;
    end
  end

  // APB
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("pready held past the end of the access");

  // An access held across reset takes the first cycle after it as its setup phase
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready && !after_reset |=> pready || !(psel && penable))
  else $error("pready later than the third cycle of the access");

  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr without pready");

  // INTERRUPTS
  assert property (@(posedge clk) disable iff (!rst_n)
      !after_reset |-> irq == $past(|(irq_status & irq_enable)))
  else $error("irq does not follow the enabled status");

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    assert property (@(posedge clk) disable iff (!rst_n) irq_set[stream] |=> irq_status[stream])
    else $error("stream %0d interrupt set lost", stream);

    // CONFIGURATION OF AN ENABLED STREAM
    assert property (@(posedge clk) disable iff (!rst_n) !after_reset && $past(
        stream_q[stream].enable
    ) |-> stream_q[stream].budget == $past(
        stream_q[stream].budget
    ) && stream_q[stream].grace == $past(
        stream_q[stream].grace
    ) && stream_q[stream].max_payload == $past(
        stream_q[stream].max_payload
    ) && stream_q[stream].max_halo == $past(
        stream_q[stream].max_halo
    ) && stream_q[stream].ring_base == $past(
        stream_q[stream].ring_base
    ) && stream_q[stream].ring_log2 == $past(
        stream_q[stream].ring_log2
    ) && stream_q[stream].last_level == $past(
        stream_q[stream].last_level
    ) && stream_q[stream].bytes_per_pixel == $past(
        stream_q[stream].bytes_per_pixel
    ) && level_q[stream] == $past(
        level_q[stream]
    ))
    else $error("stream %0d configuration changed while enabled", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        stream_q[stream].enable |->
        level_total[stream][stream_q[stream].last_level] <= SUM_W'(TILES_PER_FRAME))
    else $error("stream %0d enabled with more tiles than a frame bitmap holds", stream);
  end

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc
    assert property (@(posedge clk) disable iff (!rst_n) flush_request[acc] |=> !flush_request[acc])
    else $error("accelerator %0d flush request longer than one cycle", acc);
  end

  // TIME BASE
  assert property (@(posedge clk) disable iff (!rst_n) !after_reset |-> now == $past(now) + 1'b1)
  else $error("time base skipped");

  assert property (@(posedge clk) disable iff (!rst_n) after_reset |-> now == '0)
  else $error("time base %0h in the first cycle after reset", now);

endmodule
