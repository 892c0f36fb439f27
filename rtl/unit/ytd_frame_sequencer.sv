// Frame contexts, tile bitmaps, frame close and completion records.
module ytd_frame_sequencer
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

           ytd_cfg_if.unit         cfg,
           ytd_window_if.sequencer window,
           ytd_frame_if.sequencer  frame,
           ytd_status_if.sequencer status,
    output count_vec_t             events
);

  localparam int unsigned BITMAP_WORD_W = 32;
  localparam int unsigned WORDS_PER_FRAME = TILES_PER_FRAME / BITMAP_WORD_W;
  localparam int unsigned BITMAP_ADDR_W = $clog2(NUM_CONTEXTS * WORDS_PER_FRAME);
  localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM);
  localparam int unsigned SEQ_HIGH_W = FRAME_SEQ_W - SLOT_W;
  localparam int unsigned FLIGHT_W = TAG_COUNT_W;
  localparam int unsigned RECORD_FIFO_DEPTH = 16;
  localparam int unsigned STALL_COUNT_W = $clog2(NUM_STREAMS) + 1;

  typedef enum logic [2:0] {
    CTX_FREE = 3'd0,
    CTX_OPEN = 3'd1,
    CTX_CLOSING = 3'd2,
    CTX_WRITING = 3'd3,  // record taken by the record engine, B not yet back
    CTX_RECORDED = 3'd4  // waiting for the ring read index to pass
  } context_state_e;

  typedef logic [TILE_COUNT_W-1:0] tile_count_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  // CONTEXT STATE
  context_state_e [NUM_CONTEXTS-1:0] ctx_state;
  frame_t [NUM_CONTEXTS-1:0] ctx_frame;
  logic [NUM_CONTEXTS-1:0][SEQ_HIGH_W-1:0] ctx_seq_high;  // frame's sequence number, slot bits left out
  time_t [NUM_CONTEXTS-1:0] ctx_deadline;
  tile_count_t [NUM_CONTEXTS-1:0] ctx_expected;
  tile_count_t [NUM_CONTEXTS-1:0] ctx_written;
  logic [NUM_CONTEXTS-1:0][FLIGHT_W-1:0] ctx_in_flight;
  ring_idx_t [NUM_CONTEXTS-1:0] ctx_record_index;
  close_reason_e [NUM_CONTEXTS-1:0] ctx_reason;
  time_t [NUM_CONTEXTS-1:0] ctx_close_time;

  // STREAM STATE
  logic [NUM_STREAMS-1:0] started;
  frame_t [NUM_STREAMS-1:0] next_frame;  // frame after the newest opened
  frame_t [NUM_STREAMS-1:0] window_start;  // oldest held, next_frame when none held
  frame_t [NUM_STREAMS-1:0] record_frame;  // oldest frame without a record
  frame_seq_t [NUM_STREAMS-1:0] seq_next;  // sequence number of next_frame
  frame_seq_t [NUM_STREAMS-1:0] seq_start;  // and of window_start
  ring_idx_t [NUM_STREAMS-1:0] ring_issue;
  ring_idx_t [NUM_STREAMS-1:0] ring_write;

  // STATE FLAGS
  logic [NUM_CONTEXTS-1:0] ctx_open;
  logic [NUM_CONTEXTS-1:0] ctx_recorded;

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_state
    assign ctx_open[c] = ctx_state[c] == CTX_OPEN;
    assign ctx_recorded[c] = ctx_state[c] == CTX_RECORDED;
  end

  // WINDOW CHECK AND OPEN
  logic opening;
  stream_t opening_stream;
  frame_t opening_frame;
  frame_t opening_frame_next;
  frame_seq_t opening_seq;  // sequence number of the request frame
  logic [CONTEXTS_PER_STREAM-1:0][SEQ_HIGH_W-1:0] opening_seq_high;
  logic [CONTEXTS_PER_STREAM-1:0] opening_mask;
  logic opening_holding;
  logic opening_restart;
  time_t opening_deadline;
  logic [NUM_STREAMS-1:0] stream_opening;
  logic [NUM_CONTEXTS-1:0] ctx_opening;
  frame_t [NUM_STREAMS-1:0] window_start_seen;  // as the status shows it, with the open
  logic w_skipped;

  ytd_frame_sequencer_window u_window (
      .clk               (clk),
      .rst_n             (rst_n),
      .now               (cfg.now),
      .stream_cfg        (cfg.stream_cfg),
      .req_valid         (window.req_valid),
      .req_stream        (window.req_stream),
      .req_frame         (window.req_frame),
      .resp_valid        (window.resp_valid),
      .resp_status       (window.resp_status),
      .resp_deadline     (window.resp_deadline),
      .resp_seq          (window.resp_seq),
      .started           (started),
      .next_frame        (next_frame),
      .window_start      (window_start),
      .seq_next          (seq_next),
      .ctx_open          (ctx_open),
      .ctx_deadline      (ctx_deadline),
      .opening           (opening),
      .opening_stream    (opening_stream),
      .opening_frame     (opening_frame),
      .opening_frame_next(opening_frame_next),
      .opening_seq       (opening_seq),
      .opening_seq_high  (opening_seq_high),
      .opening_mask      (opening_mask),
      .opening_holding   (opening_holding),
      .opening_restart   (opening_restart),
      .opening_deadline  (opening_deadline),
      .stream_opening    (stream_opening),
      .ctx_opening       (ctx_opening),
      .window_start_seen (window_start_seen),
      .w_skipped         (w_skipped)
  );

  // FRAME CHECKS, TILE OUTCOMES AND BITMAPS
  logic [NUM_CONTEXTS-1:0] check_counted;
  logic [NUM_CONTEXTS-1:0] d1_here;
  logic d2_valid;
  logic d2_full;
  logic [NUM_CONTEXTS-1:0] d2_here;
  logic ram_write;
  logic [BITMAP_ADDR_W-1:0] ram_write_addr;
  logic [BITMAP_WORD_W-1:0] ram_write_data;
  logic [NUM_CONTEXTS-1:0][WORDS_PER_FRAME-1:0] word_valid;  // bitmap word written since open

  ytd_frame_sequencer_outcome u_outcome (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_valid       (frame.check_valid),
      .check_ready       (frame.check_ready),
      .check_stream      (frame.check_stream),
      .check_seq         (frame.check_seq),
      .check_resp_valid  (frame.check_resp_valid),
      .check_resp_ok     (frame.check_resp_ok),
      .check_resp_context(frame.check_resp_context),
      .done_valid        (frame.done_valid),
      .done_ready        (frame.done_ready),
      .done_context      (frame.done_context),
      .done_tile_index   (frame.done_tile_index),
      .done_written      (frame.done_written),
      .ctx_open          (ctx_open),
      .ctx_seq_high      (ctx_seq_high),
      .ctx_expected      (ctx_expected),
      .ctx_written       (ctx_written),
      .opening           (opening),
      .opening_stream    (opening_stream),
      .opening_mask      (opening_mask),
      .opening_seq_high  (opening_seq_high),
      .ctx_opening       (ctx_opening),
      .check_counted     (check_counted),
      .d1_here           (d1_here),
      .d2_valid          (d2_valid),
      .d2_full           (d2_full),
      .d2_here           (d2_here),
      .ram_write         (ram_write),
      .ram_write_addr    (ram_write_addr),
      .ram_write_data    (ram_write_data),
      .word_valid        (word_valid)
  );

  // DEADLINE AND RELEASE SWEEP
  logic sweep_late;
  logic sweep_passed;
  logic sweep_release;
  stream_t s3_stream;
  logic [NUM_CONTEXTS-1:0] s3_here;

  ytd_frame_sequencer_sweep u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (cfg.now),
      .stream_cfg      (cfg.stream_cfg),
      .ctx_frame       (ctx_frame),
      .ctx_deadline    (ctx_deadline),
      .ctx_record_index(ctx_record_index),
      .ctx_recorded    (ctx_recorded),
      .window_start    (window_start),
      .opening         (opening),
      .opening_stream  (opening_stream),
      .opening_mask    (opening_mask),
      .sweep_late      (sweep_late),
      .sweep_passed    (sweep_passed),
      .sweep_release   (sweep_release),
      .s3_stream       (s3_stream),
      .s3_here         (s3_here)
  );

  // COMPLETION RECORDS
  logic     [NUM_CONTEXTS-1:0] ctx_quiet;
  logic                        rec_start;
  stream_t                     rec_stream;
  context_t                    rec_context;
  context_t                    done_record_context;
  stream_t                     done_record_stream;
  logic     [ NUM_STREAMS-1:0] record_stall;

  // A count that lands in this cycle, of a written tile or of a check accepted in the cycle
  // of the close, keeps the context from its record for this cycle.
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_quiet
    assign ctx_quiet[c] = ctx_state[c] == CTX_CLOSING && ctx_in_flight[c] == '0 &&
        !(d2_valid && d2_here[c]) && !check_counted[c];
  end

  ytd_frame_sequencer_records #(
      .RECORD_FIFO_DEPTH(RECORD_FIFO_DEPTH)
  ) u_records (
      .clk              (clk),
      .rst_n            (rst_n),
      .stream_cfg       (cfg.stream_cfg),
      .record_frame     (record_frame),
      .next_frame       (next_frame),
      .ring_issue       (ring_issue),
      .ctx_quiet        (ctx_quiet),
      .ctx_expected     (ctx_expected),
      .ctx_written      (ctx_written),
      .ctx_reason       (ctx_reason),
      .ctx_close_time   (ctx_close_time),
      .word_valid       (word_valid),
      .bitmap_write     (ram_write),
      .bitmap_write_addr(ram_write_addr),
      .bitmap_write_data(ram_write_data),
      .rec_start        (rec_start),
      .rec_stream       (rec_stream),
      .rec_context      (rec_context),
      .record_valid     (frame.record_valid),
      .record_ready     (frame.record_ready),
      .record_addr      (frame.record_addr),
      .record_data      (frame.record_data),
      .record_done      (frame.record_done),
      .done_context     (done_record_context),
      .record_stall     (record_stall)
  );

  assign done_record_stream = done_record_context[CONTEXT_W-1:SLOT_W];

  // CONTEXT UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_state <= {NUM_CONTEXTS{CTX_FREE}};
      ctx_frame <= '0;
      ctx_seq_high <= '0;
      ctx_deadline <= '0;
      ctx_expected <= '0;
      ctx_written <= '0;
      ctx_in_flight <= '0;
      ctx_record_index <= '0;
      ctx_reason <= {NUM_CONTEXTS{CLOSE_COMPLETE}};
      ctx_close_time <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        automatic logic [SLOT_W-1:0] slot = SLOT_W'(c);
        automatic stream_t stream = stream_t'(c >> SLOT_W);
        automatic logic check_here = check_counted[c];
        automatic logic done_here = d1_here[c];

        // open
        if (ctx_opening[c]) begin
          ctx_state[c] <= CTX_OPEN;
          ctx_frame[c] <= opening_frame - frame_t'(SLOT_W'(opening_frame[SLOT_W-1:0] - slot));
          ctx_seq_high[c] <= opening_seq_high[slot];
          ctx_deadline[c] <= opening_deadline;
          ctx_expected[c] <= cfg.stream_cfg[stream].expected_tiles;
          ctx_written[c] <= '0;
          ctx_in_flight[c] <= '0;
        end

        // writes in flight and written tiles
        if (check_here && !done_here) begin
          ctx_in_flight[c] <= ctx_in_flight[c] + 1'b1;
        end else if (done_here && !check_here) begin
          ctx_in_flight[c] <= ctx_in_flight[c] - 1'b1;
        end
        // A written tile is counted a cycle after its bit test, because the test ends late on the
        // RAM data and would have to enable every context's count.
        if (d2_valid && d2_here[c]) begin
          ctx_written[c] <= ctx_written[c] + 1'b1;
        end

        // close
        if (d2_valid && d2_full && d2_here[c] && ctx_state[c] == CTX_OPEN) begin
          ctx_state[c] <= CTX_CLOSING;
          ctx_reason[c] <= CLOSE_COMPLETE;
          ctx_close_time[c] <= cfg.now;
        end else if (sweep_late && s3_here[c] && ctx_state[c] == CTX_OPEN) begin
          ctx_state[c] <= CTX_CLOSING;
          ctx_reason[c] <= CLOSE_DEADLINE;
          ctx_close_time[c] <= cfg.now;
        end

        // record and release
        if (rec_start && rec_context == context_t'(c)) begin
          ctx_state[c] <= CTX_WRITING;
          ctx_record_index[c] <= ring_issue[stream];
        end
        if (frame.record_done && done_record_context == context_t'(c)) begin
          ctx_state[c] <= CTX_RECORDED;
        end
        if (sweep_passed && s3_here[c] && ctx_state[c] == CTX_RECORDED) begin
          ctx_state[c] <= CTX_FREE;
        end
      end
    end
  end

  // STREAM UPDATE
  // A stream starts when its open is written, one cycle after the request, because the open
  // decision comes too late for the enables. The window check reads the pending open in that
  // cycle. The enable of the request cycle is kept for the start.
  logic [NUM_STREAMS-1:0] stream_enabled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_enabled <= '0;
      started <= '0;
      next_frame <= '0;
      window_start <= '0;
      record_frame <= '0;
      seq_next <= '0;
      seq_start <= '0;
      ring_issue <= '0;
      ring_write <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        stream_enabled[s] <= cfg.stream_cfg[s].enable;
        started[s] <= cfg.stream_cfg[s].enable &&
            (started[s] || (stream_opening[s] && stream_enabled[s]));

        if (stream_opening[s]) begin
          next_frame[s] <= opening_frame_next;
          seq_next[s]   <= opening_seq + 1'b1;
        end

        // A stream that holds nothing starts its window at the first frame opened
        if (stream_opening[s] && !opening_holding) begin
          window_start[s] <= opening_restart ? opening_frame : next_frame[s];
          record_frame[s] <= opening_restart ? opening_frame : next_frame[s];
          seq_start[s] <= opening_restart ? opening_seq : seq_next[s];
        end else if (sweep_release && s3_stream == stream_t'(s)) begin
          window_start[s] <= window_start[s] + 1'b1;
          seq_start[s] <= seq_start[s] + 1'b1;
        end

        if (rec_start && rec_stream == stream_t'(s)) begin
          record_frame[s] <= record_frame[s] + 1'b1;
          ring_issue[s]   <= ring_issue[s] + 1'b1;
        end
        if (frame.record_done && done_record_stream == stream_t'(s)) begin
          ring_write[s] <= ring_write[s] + 1'b1;
        end
      end
    end
  end

  // STATUS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.irq_set <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        status.irq_set[s] <= frame.record_done && done_record_stream == stream_t'(s);
      end
    end
  end

  // The status shows a pending open as written, so that it changes in the cycle after the request
  assign status.ring_write   = ring_write;
  assign status.window_start = window_start_seen;

  // The window's sequence number is the register, with no pending open in it. An open that the
  // view would show is of a stream that held nothing, whose heads all lie below seq_next and so
  // below the new start, and its frame has no head yet. A release moves the start in the edge
  // that frees its context, and that context cannot open in the next cycle.
  assign status.window_seq   = seq_start;

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_busy
    assign status.context_busy[c/CONTEXTS_PER_STREAM][c%CONTEXTS_PER_STREAM] =
        ctx_state[c] != CTX_FREE || ctx_opening[c];
    assign status.frame_closed[c] = ctx_state[c] != CTX_OPEN && !ctx_opening[c];
  end

  // EVENTS
  logic [STALL_COUNT_W-1:0] stall_count;

  always_comb begin
    stall_count = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stall_count = stall_count + STALL_COUNT_W'(record_stall[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[CNT_RECORDS] <= COUNT_STEP_W'(frame.record_done);
      events[CNT_RING_STALL] <= COUNT_STEP_W'(stall_count);
      events[CNT_FRAMES_SKIPPED] <= COUNT_STEP_W'(window.req_valid && w_skipped);
    end
  end

endmodule
