// Handshake, window, bitmap and record assertions of the frame sequencer.
module ytd_frame_sequencer_checker
  import ytd_pkg::*;
#(
    localparam int unsigned STATE_W    = 3,
    localparam int unsigned FLIGHT_W   = TAG_COUNT_W,
    localparam int unsigned SEQ_HIGH_W = FRAME_SEQ_W - $clog2(CONTEXTS_PER_STREAM)
) (
    input logic clk,
    input logic rst_n,

    input logic           window_req_valid,
    input stream_t        window_req_stream,
    input frame_t         window_req_frame,
    input logic           window_resp_valid,
    input logic     [2:0] window_resp_status,
    input frame_seq_t     window_resp_seq,
    input logic           window_resp_fresh,

    input logic     check_valid,
    input logic     check_resp_valid,
    input logic     check_resp_ok,
    input context_t check_resp_context,

    input logic record_valid,
    input logic record_ready,
    input addr_t record_addr,
    input logic [RECORD_BEATS-1:0][AXI_DATA_W-1:0] record_data,
    input logic record_done,
    input logic [NUM_STREAMS-1:0] irq_set,

    input logic [NUM_CONTEXTS-1:0][STATE_W-1:0] ctx_state,
    input frame_t [NUM_CONTEXTS-1:0] ctx_frame,
    input logic [NUM_CONTEXTS-1:0][FLIGHT_W-1:0] ctx_in_flight,
    input frame_t [NUM_STREAMS-1:0] next_frame,
    input frame_t [NUM_STREAMS-1:0] window_start,
    input frame_t [NUM_STREAMS-1:0] record_frame,
    input frame_seq_t [NUM_STREAMS-1:0] seq_next,
    input frame_seq_t [NUM_STREAMS-1:0] seq_start,
    input logic [NUM_CONTEXTS-1:0][SEQ_HIGH_W-1:0] ctx_seq_high,
    input logic w_open,
    input logic [CONTEXTS_PER_STREAM-1:0] w_open_mask,
    input logic [NUM_CONTEXTS-1:0] ctx_opening,
    input logic [NUM_CONTEXTS-1:0] check_counted,
    input logic [NUM_CONTEXTS-1:0] ctx_quiet,
    input logic d1_valid,
    input context_t d1_context,
    input logic sweep_release,
    input context_t s3_context,
    input logic rec_start,
    input stream_t rec_stream,
    input context_t rec_context,

    input time_t now,
    input stream_cfg_t [NUM_STREAMS-1:0] stream_cfg,
    input time_t [NUM_CONTEXTS-1:0] ctx_deadline,
    input close_reason_e [NUM_CONTEXTS-1:0] ctx_reason,
    input time_t [NUM_CONTEXTS-1:0] ctx_close_time,
    input logic opening,
    input stream_t opening_stream,
    input logic opening_holding,
    input logic [NUM_CONTEXTS-1:0][TILES_PER_FRAME/32-1:0] word_valid
);

  localparam logic [STATE_W-1:0] CTX_FREE = 3'd0;
  localparam logic [STATE_W-1:0] CTX_OPEN = 3'd1;
  localparam logic [STATE_W-1:0] CTX_CLOSING = 3'd2;
  localparam int unsigned SWEEP_GRACE_AGE = 4;  // cycles from the sweep's read of grace to the close
  localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM);

  // A reset cycle still shows the values from before it, so no check compares with it
  logic after_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_reset <= 1'b1;
    end else begin
      after_reset <= 1'b0;
    end
  end

  // BITMAP WORD FLAGS
  assert property (@(posedge clk) !rst_n |=> word_valid == '0)
  else $error("bitmap word flags not cleared by the reset");

  // WINDOW CHECK
  assert property (@(posedge clk) disable iff (!rst_n)
      !after_reset |-> window_resp_valid == $past(window_req_valid))
  else $error("window answer not in the cycle after the request");

  // An open is written into its context in the cycle after the answer
  assert property (@(posedge clk) disable iff (!rst_n)
      window_resp_valid && window_resp_status == WINDOW_OK |=>
      ctx_state[$past(
      {window_req_stream, window_req_frame[SLOT_W-1:0]}, 2
  )] != CTX_FREE && ctx_frame[$past(
      {window_req_stream, window_req_frame[SLOT_W-1:0]}, 2
  )] == $past(
      window_req_frame, 2
  ))
  else $error("window admitted a frame that its context does not hold");

  for (genvar slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin : g_open_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        w_open && w_open_mask[slot] |-> ctx_state[{window_req_stream, SLOT_W'(slot)}] == CTX_FREE
        && !ctx_opening[{window_req_stream, SLOT_W'(slot)}])
    else $error("opened a context that is still held");
  end

  // SEQUENCE NUMBERS
  // The number given to an admitted frame is the one that its context holds from the open on
  assert property (@(posedge clk) disable iff (!rst_n)
      window_resp_valid && window_resp_status == WINDOW_OK |=>
      ctx_seq_high[$past(
      {window_req_stream, window_req_frame[SLOT_W-1:0]}, 2
  )] == $past(
      window_resp_seq[FRAME_SEQ_W-1:SLOT_W]
  ) && $past(
      window_resp_seq[SLOT_W-1:0]
  ) == $past(
      window_req_frame[SLOT_W-1:0], 2
  ))
  else $error("window answer's sequence number differs from the one its context was given");

  assert property (@(posedge clk) disable iff (!rst_n)
      window_resp_valid && window_resp_status == WINDOW_OK && !window_resp_fresh |->
      window_resp_seq == {ctx_seq_high[$past(
      {window_req_stream, window_req_frame[SLOT_W-1:0]}
  )], $past(
      window_req_frame[SLOT_W-1:0]
  )})
  else $error("window answer for a held frame differs from its context's sequence number");

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream_seq
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_next[stream][SLOT_W-1:0] == next_frame[stream][SLOT_W-1:0] &&
        seq_start[stream][SLOT_W-1:0] == window_start[stream][SLOT_W-1:0])
    else $error("stream %0d sequence numbers left the residues of their frames", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        frame_seq_t'(seq_next[stream] - seq_start[stream]) ==
        FRAME_SEQ_W'(frame_t'(next_frame[stream] - window_start[stream])))
    else $error("stream %0d sequence numbers hold another window than its frames", stream);

    // Never back, and by four at most in a cycle
    assert property (@(posedge clk) disable iff (!rst_n)
        !after_reset |-> frame_seq_t'(seq_next[stream] - $past(
        seq_next[stream]
    )) <= frame_seq_t'(CONTEXTS_PER_STREAM) && frame_seq_t'(seq_start[stream] - $past(
        seq_start[stream]
    )) <= frame_seq_t'(CONTEXTS_PER_STREAM))
    else $error("stream %0d sequence number went back", stream);
  end

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_context_seq
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_state[c] != CTX_FREE |->
        frame_seq_t'({ctx_seq_high[c], SLOT_W'(c % CONTEXTS_PER_STREAM)} - seq_start[c/CONTEXTS_PER_STREAM]) ==
        FRAME_SEQ_W'(frame_t'(ctx_frame[c] - window_start[c/CONTEXTS_PER_STREAM])))
    else $error("context %0d sequence number lies elsewhere in the window than its frame", c);
  end

  // The status shows the registered window sequence number. That holds only while a context that
  // a release frees stays closed in the next cycle, when the number has moved past its frame.
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_release |=> !ctx_opening[$past(
      s3_context
  )])
  else $error("context opened in the cycle after its release");

  // A context holds a frame of its own slot
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_context_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_state[c] != CTX_FREE |-> ctx_frame[c][SLOT_W-1:0] == SLOT_W'(c % CONTEXTS_PER_STREAM))
    else $error("context holds a frame of another slot");
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_t'(next_frame[stream] - window_start[stream]) <= frame_t'(CONTEXTS_PER_STREAM))
    else $error("stream %0d holds more than its contexts", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        frame_t'(record_frame[stream] - window_start[stream]) <=
        frame_t'(next_frame[stream] - window_start[stream]))
    else $error("stream %0d record pointer left its window", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        window_start[stream] != next_frame[stream] |->
        ctx_state[{stream_t'(stream), window_start[stream][SLOT_W-1:0]}] != CTX_FREE &&
        ctx_frame[{stream_t'(stream), window_start[stream][SLOT_W-1:0]}] == window_start[stream])
    else $error("stream %0d oldest held frame has no context", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        irq_set[stream] && !after_reset |-> $past(record_done))
    else $error("stream %0d interrupt without a record", stream);
  end

  // The open writes the window start only for a stream that held nothing at its request, so no
  // release of the stream meets it. A release that did would be lost under the open's start.
  assert property (@(posedge clk) disable iff (!rst_n)
      opening && !opening_holding |-> !(sweep_release && s3_context[CONTEXT_W-1:SLOT_W] == opening_stream))
  else $error("stream %0d open restarted its window in the cycle of a release", opening_stream);

  // Contexts return in frame order
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_release |->
      ctx_frame[s3_context] == window_start[s3_context[CONTEXT_W-1:SLOT_W]])
  else $error("context returned ahead of an older frame of its stream");

  // DEADLINE CLOSE
  // A deadline close must be due on the deadline that the context holds when it closes. A context
  // reopened after the sweep read it has a new deadline, and closing it on the old one fails here.
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_deadline_close
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        ctx_state[c]
    ) == CTX_OPEN && ctx_state[c] == CTX_CLOSING && ctx_reason[c] == CLOSE_DEADLINE |-> $signed(
        time_t'($past(
            now
        ) - $past(
            ctx_deadline[c]
        ) - $past(
            stream_cfg[c/CONTEXTS_PER_STREAM].grace, SWEEP_GRACE_AGE
        ))
    ) >= 0)
    else $error("context %0d closed before its deadline and grace had passed", c);
  end

  // A frame closes once. The sweep's close three cycles after its read must not overwrite the
  // reason and close time of a context that the last tile closed in the meantime.
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_close_once
    assert property (@(posedge clk) disable iff (!rst_n)
        !after_reset && $past(ctx_state[c]) != CTX_FREE && $past(ctx_state[c]) != CTX_OPEN
        |-> $stable(ctx_reason[c]) && $stable(ctx_close_time[c]))
    else $error("context %0d closed again after its close", c);
  end

  // RESULT FRAME CHECK
  assert property (@(posedge clk) disable iff (!rst_n)
      !after_reset |-> check_resp_valid == $past(check_valid))
  else $error("frame check not answered in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      check_resp_ok |-> check_resp_valid && check_counted == (NUM_CONTEXTS'(1) << check_resp_context))
  else $error("frame check passed without counting its write");

  assert property (@(posedge clk) disable iff (!rst_n) check_resp_ok |=> ctx_in_flight[$past(
      check_resp_context
  )] != '0)
  else $error("frame check passed without a write in flight");

  // WRITES IN FLIGHT
  assert property (@(posedge clk) disable iff (!rst_n)
      d1_valid |-> ctx_state[d1_context] != CTX_FREE && ctx_in_flight[d1_context] != '0)
  else $error("tile outcome for a context with no write in flight");

  // RECORDS
  // A record is fetched over several cycles after its context is seen quiet, so a quiet context
  // must stay so until its record starts: no check counted late, no tile outcome, no open.
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_quiet
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_quiet[c] && !(rec_start && rec_context == context_t'(c)) |=> ctx_quiet[c])
    else $error("context %0d took a write or left closing before its record", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        check_counted[c] |-> ctx_state[c] != CTX_FREE && !ctx_quiet[c])
    else $error("context %0d counted a check while free or quiet", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_start |-> ctx_state[{rec_stream, record_frame[rec_stream][SLOT_W-1:0]}] == CTX_CLOSING &&
      ctx_in_flight[{rec_stream, record_frame[rec_stream][SLOT_W-1:0]}] == '0 &&
      ctx_frame[{rec_stream, record_frame[rec_stream][SLOT_W-1:0]}] == record_frame[rec_stream])
  else $error("record started for a frame that is not the oldest closed one");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_start |-> rec_context == {rec_stream, record_frame[rec_stream][SLOT_W-1:0]})
  else $error("record started for another context than its stream's oldest");

  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record_ready |=> record_valid && $stable(
      record_addr
  ) && $stable(
      record_data
  ))
  else $error("record dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> $countones(
      record_data[RECORD_BEATS-1:1]
  ) == int'(record_data[0][58:48]))
  else $error("missing bitmap disagrees with the missing count");

  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> record_data[0][AXI_DATA_W-1:128] == '0 && record_addr[7:0] == '0)
  else $error("record header reserved bits or slot alignment wrong");


endmodule
