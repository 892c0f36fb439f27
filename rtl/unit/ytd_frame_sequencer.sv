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
  localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_FRAME);
  localparam int unsigned BIT_IDX_W = $clog2(BITMAP_WORD_W);
  localparam int unsigned BITMAP_DEPTH = NUM_CONTEXTS * WORDS_PER_FRAME;
  localparam int unsigned BITMAP_ADDR_W = $clog2(BITMAP_DEPTH);
  localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM);
  localparam int unsigned FLIGHT_W = TAG_COUNT_W;
  localparam int unsigned RECORD_FIFO_DEPTH = 16;
  localparam int unsigned STALL_COUNT_W = $clog2(NUM_STREAMS) + 1;
  localparam logic signed [FRAME_W-1:0] WINDOW_LAST = FRAME_W'(CONTEXTS_PER_STREAM - 1);
  localparam int unsigned TIME_LOW_W = TIME_W / 2;
  localparam int unsigned TIME_HIGH_W = TIME_W - TIME_LOW_W;

  typedef enum logic [2:0] {
    CTX_FREE = 3'd0,
    CTX_OPEN = 3'd1,
    CTX_CLOSING = 3'd2,
    CTX_WRITING = 3'd3,  // record taken by the record engine, B not yet back
    CTX_RECORDED = 3'd4  // waiting for the ring read index to pass
  } context_state_e;

  typedef logic [BITMAP_WORD_W-1:0] bitmap_word_t;
  typedef logic [TILE_COUNT_W-1:0] tile_count_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  // CONTEXT STATE
  context_state_e [NUM_CONTEXTS-1:0] ctx_state;
  frame_t [NUM_CONTEXTS-1:0] ctx_frame;
  time_t [NUM_CONTEXTS-1:0] ctx_deadline;
  tile_count_t [NUM_CONTEXTS-1:0] ctx_expected;
  tile_count_t [NUM_CONTEXTS-1:0] ctx_written;
  logic [NUM_CONTEXTS-1:0][FLIGHT_W-1:0] ctx_in_flight;
  ring_idx_t [NUM_CONTEXTS-1:0] ctx_record_index;
  close_reason_e [NUM_CONTEXTS-1:0] ctx_reason;
  time_t [NUM_CONTEXTS-1:0] ctx_close_time;
  logic [NUM_CONTEXTS-1:0][WORDS_PER_FRAME-1:0] word_valid;  // bitmap word written since open

  // STREAM STATE
  logic [NUM_STREAMS-1:0] started;
  frame_t [NUM_STREAMS-1:0] next_frame;  // frame after the newest opened
  frame_t [NUM_STREAMS-1:0] window_start;  // oldest held, next_frame when none held
  frame_t [NUM_STREAMS-1:0] record_frame;  // oldest frame without a record
  ring_idx_t [NUM_STREAMS-1:0] ring_issue;
  ring_idx_t [NUM_STREAMS-1:0] ring_write;

  // WINDOW CHECK
  stream_t w_stream;
  frame_t w_frame;
  context_t w_context;
  logic w_holding;
  logic signed [FRAME_W-1:0] w_from_oldest;
  logic signed [FRAME_W-1:0] w_from_next;
  window_status_e w_status;
  logic [CONTEXTS_PER_STREAM-1:0] w_open_mask;
  logic w_restart;
  logic w_skipped;
  time_t w_open_deadline;
  logic w_open;

  assign w_stream = window.req_stream;
  assign w_frame = window.req_frame;
  assign w_context = {w_stream, w_frame[SLOT_W-1:0]};
  assign w_holding = window_start[w_stream] != next_frame[w_stream];
  assign w_from_oldest = w_frame - window_start[w_stream];
  assign w_from_next = w_frame - next_frame[w_stream];
  assign w_open_deadline = cfg.now + cfg.stream_cfg[w_stream].budget;

  always_comb begin
    w_status = WINDOW_OK;
    w_restart = 1'b0;
    w_skipped = 1'b0;
    w_open_mask = '0;

    if (w_holding) begin
      if (w_from_oldest < 0) begin
        w_status = WINDOW_OLD;
      end else if (w_from_oldest > WINDOW_LAST) begin
        w_status = WINDOW_AHEAD;
      end else if (w_from_next >= 0) begin
        for (int slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin
          w_open_mask[slot] = SLOT_W'(slot - next_frame[w_stream]) <= w_from_next[SLOT_W-1:0];
        end
      end else if (ctx_state[w_context] != CTX_OPEN) begin
        w_status = WINDOW_CLOSED;
      end
    end else if (!started[w_stream]) begin
      w_restart = 1'b1;
    end else if (w_from_next < 0) begin
      w_status = WINDOW_OLD;
    end else if (w_from_next <= WINDOW_LAST) begin
      for (int slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin
        w_open_mask[slot] = SLOT_W'(slot - next_frame[w_stream]) <= w_from_next[SLOT_W-1:0];
      end
    end else begin
      w_restart = 1'b1;
      w_skipped = 1'b1;
    end

    if (w_restart) begin
      w_open_mask[w_frame[SLOT_W-1:0]] = 1'b1;
    end
  end

  assign w_open = window.req_valid && (w_open_mask != '0);

  // PREFIX SUBTRACTOR
  // Synthesis builds a ripple-carry subtractor here, which is too slow in front of the opens
  function automatic frame_t frame_minus(frame_t a, frame_t b);
    frame_t half_sum;
    frame_t carry_generate;
    frame_t carry_propagate;

    half_sum = a ^ ~b;
    carry_generate = a & ~b;
    carry_propagate = half_sum;
    carry_generate[0] = carry_generate[0] | carry_propagate[0];
    for (int distance = 1; distance < FRAME_W; distance = distance * 2) begin
      for (int bit_index = FRAME_W - 1; bit_index >= distance; bit_index--) begin
        carry_generate[bit_index] = carry_generate[bit_index]
            | (carry_propagate[bit_index] & carry_generate[bit_index-distance]);
        carry_propagate[bit_index] = carry_propagate[bit_index]
            & carry_propagate[bit_index-distance];
      end
    end
    return half_sum ^ {carry_generate[FRAME_W-2:0], 1'b1};
  endfunction

  // OPENS PER CONTEXT
  // The open mask is worked out for every stream in parallel and picked by the request's stream
  // at each context, because the mask taken through the stream mux above is too late to enable
  // the wide context registers.
  logic [NUM_STREAMS-1:0][CONTEXTS_PER_STREAM-1:0] stream_open_mask;
  logic [NUM_STREAMS-1:0] stream_open;
  logic [NUM_STREAMS-1:0] stream_holding;
  logic [NUM_STREAMS-1:0] stream_restart;
  logic [NUM_CONTEXTS-1:0] ctx_open;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_open
    logic signed [FRAME_W-1:0] from_oldest;
    logic signed [FRAME_W-1:0] from_next;
    logic holding;
    logic restart;

    assign holding = window_start[s] != next_frame[s];
    assign from_oldest = frame_minus(w_frame, window_start[s]);
    assign from_next = frame_minus(w_frame, next_frame[s]);
    assign stream_holding[s] = holding;
    assign stream_restart[s] = restart;

    always_comb begin
      stream_open_mask[s] = '0;
      restart = 1'b0;
      if (holding) begin
        if (from_oldest >= 0 && from_oldest <= WINDOW_LAST && from_next >= 0) begin
          for (int slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin
            stream_open_mask[s][slot] = SLOT_W'(slot - next_frame[s]) <= from_next[SLOT_W-1:0];
          end
        end
      end else if (!started[s] || from_next > WINDOW_LAST) begin
        restart = 1'b1;
      end else if (from_next >= 0) begin
        for (int slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin
          stream_open_mask[s][slot] = SLOT_W'(slot - next_frame[s]) <= from_next[SLOT_W-1:0];
        end
      end
      if (restart) begin
        stream_open_mask[s][w_frame[SLOT_W-1:0]] = 1'b1;
      end
    end

    assign stream_open[s] = window.req_valid && (w_stream == stream_t'(s));

    for (genvar slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin : g_slot
      assign ctx_open[s*CONTEXTS_PER_STREAM+slot] = stream_open[s] && stream_open_mask[s][slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window.resp_valid <= 1'b0;
      window.resp_status <= WINDOW_OK;
      window.resp_context <= '0;
      window.resp_deadline <= '0;
    end else begin
      window.resp_valid <= window.req_valid;
      window.resp_status <= w_status;
      window.resp_context <= w_context;
      window.resp_deadline <= w_open_mask[w_frame[SLOT_W-1:0]] ? w_open_deadline
                                                                 : ctx_deadline[w_context];
    end
  end

  // RESULT FRAME CHECK
  context_t c_context;
  logic     c_ok;

  assign frame.check_ready = 1'b1;
  assign c_context = {frame.check_stream, frame.check_frame[SLOT_W-1:0]};
  assign c_ok = frame.check_valid && ctx_state[c_context] == CTX_OPEN &&
      ctx_frame[c_context] == frame.check_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame.check_resp_valid <= 1'b0;
      frame.check_resp_ok <= 1'b0;
      frame.check_resp_context <= '0;
    end else begin
      frame.check_resp_valid <= frame.check_valid;
      frame.check_resp_ok <= c_ok;
      frame.check_resp_context <= c_context;
    end
  end

  // BITMAP RAM
  logic                             ram_write;
  logic         [BITMAP_ADDR_W-1:0] ram_write_addr;
  bitmap_word_t                     ram_write_data;
  logic                             ram_read;
  logic         [BITMAP_ADDR_W-1:0] ram_read_addr;
  bitmap_word_t                     ram_read_data;

  ytd_ram_1r1w #(
      .DEPTH(BITMAP_DEPTH),
      .WIDTH(BITMAP_WORD_W)
  ) u_bitmap (
      .clk       (clk),
      .write     (ram_write),
      .write_addr(ram_write_addr),
      .write_data(ram_write_data),
      .read      (ram_read),
      .read_addr (ram_read_addr),
      .read_data (ram_read_data)
  );

  // TILE OUTCOME, READ STAGE
  logic                        done_fire;
  logic                        d1_valid;
  context_t                    d1_context;
  logic     [  WORD_IDX_W-1:0] d1_word;
  logic     [   BIT_IDX_W-1:0] d1_bit;
  logic                        d1_written;
  logic                        d1_word_valid;
  logic                        d1_forward;
  logic     [NUM_CONTEXTS-1:0] d1_here;  // context of a valid outcome, one-hot
  context_t                    done_context;
  logic     [  WORD_IDX_W-1:0] done_word;
  logic                        done_open;

  assign frame.done_ready = 1'b1;
  assign done_fire = frame.done_valid;
  assign done_context = frame.done_context;
  assign done_word = frame.done_tile_index[TILE_IDX_W-1:BIT_IDX_W];
  assign ram_read = done_fire;
  assign ram_read_addr = {done_context, done_word};

  // The word valid bit and the forward match are looked up a cycle early. An open in this cycle
  // clears the valid bit, and a bitmap write in this cycle is taken over by the forward path.
  assign done_open = w_open && w_stream == done_context[CONTEXT_W-1:SLOT_W] &&
      w_open_mask[done_context[SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d1_context <= '0;
      d1_word <= '0;
      d1_bit <= '0;
      d1_written <= 1'b0;
      d1_word_valid <= 1'b0;
      d1_here <= '0;
    end else begin
      d1_valid <= done_fire;
      d1_context <= done_context;
      d1_word <= done_word;
      d1_bit <= frame.done_tile_index[BIT_IDX_W-1:0];
      d1_written <= frame.done_written;
      d1_word_valid <= word_valid[done_context][done_word] && !done_open;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        d1_here[c] <= done_fire && done_context == context_t'(c);
      end
    end
  end

  // TILE OUTCOME, MODIFY AND WRITE STAGE
  bitmap_word_t                     forward_data;
  logic         [BITMAP_ADDR_W-1:0] d1_addr;
  bitmap_word_t                     d1_old_word;
  bitmap_word_t                     d1_mask;
  logic                             d1_set;
  logic                             d2_valid;
  logic                             d2_full;  // tile count reached with this tile
  logic         [ NUM_CONTEXTS-1:0] d2_here;  // context of the tile, one-hot
  logic                             d1_open;
  logic                             d1_counted;  // previous tile of this context not yet counted

  assign d1_addr = {d1_context, d1_word};
  assign d1_open = w_open && w_stream == d1_context[CONTEXT_W-1:SLOT_W] &&
      w_open_mask[d1_context[SLOT_W-1:0]];
  assign d1_mask = bitmap_word_t'(1) << d1_bit;
  assign d1_counted = d2_valid && ((d2_here & d1_here) != '0);

  // The RAM returns the old word when the previous cycle wrote the same address
  always_comb begin
    if (d1_forward) begin
      d1_old_word = forward_data;
    end else if (d1_word_valid) begin
      d1_old_word = ram_read_data;
    end else begin
      d1_old_word = '0;
    end
  end

  assign d1_set = d1_valid && d1_written && ((d1_old_word & d1_mask) == '0);
  assign ram_write = d1_set;
  assign ram_write_addr = d1_addr;
  assign ram_write_data = d1_old_word | d1_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_forward <= 1'b0;
      forward_data <= '0;
      d2_valid <= 1'b0;
      d2_full <= 1'b0;
      d2_here <= '0;
    end else begin
      d1_forward <= d1_set && d1_addr == {done_context, done_word};
      forward_data <= ram_write_data;
      d2_valid <= d1_set;
      if (d1_counted) begin
        d2_full <= ctx_written[d1_context] + TILE_COUNT_W'(2) == ctx_expected[d1_context]
            && !d1_open;
      end else begin
        d2_full <= ctx_written[d1_context] + 1'b1 == ctx_expected[d1_context] && !d1_open;
      end
      d2_here <= d1_here;
    end
  end

  // DEADLINE AND RELEASE SWEEP
  context_t                     sweep_pointer;
  logic                         s1_valid;
  context_t                     s1_context;
  frame_t                       s1_frame;
  time_t                        s1_deadline;
  time_t                        s1_grace;
  ring_idx_t                    s1_record_index;
  ring_idx_t                    s1_ring_read;
  logic                         s2_valid;
  context_t                     s2_context;
  frame_t                       s2_frame;
  /* verilator lint_off UNUSEDSIGNAL */  // only the borrow of the low half goes on
  logic      [  TIME_LOW_W+1:0] s1_low_left;  // low half of now - deadline - grace
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [             1:0] s2_borrow;  // from the low half, 0, -1 or -2
  logic      [ TIME_HIGH_W-1:0] s2_now_high;
  logic      [ TIME_HIGH_W-1:0] s2_deadline_high;
  logic      [ TIME_HIGH_W-1:0] s2_grace_high;
  logic                         s2_passed;
  logic                         s3_valid;
  context_t                     s3_context;
  frame_t                       s3_frame;
  logic                         s3_frame_same;
  logic                         s2_open;
  logic                         s0_open;
  logic                         s1_open;
  logic                         s1_stale;  // context opened since the sweep read it
  logic                         s2_stale;
  logic                         s3_late;
  logic                         s3_passed;
  ring_idx_t                    s1_ring_distance;
  logic      [ TIME_HIGH_W-1:0] s2_high_left;
  stream_t                      s2_stream;
  stream_t                      s3_stream;
  logic                         sweep_release;
  logic                         s3_window_match;
  logic      [NUM_CONTEXTS-1:0] s3_here;  // s3_context, one-hot

  assign s1_ring_distance = s1_ring_read - s1_record_index;

  // The frame is late once now has reached deadline + grace. The difference is taken in two
  // halves with the borrow registered between them, and now is sampled one cycle earlier than
  // the compare used to be, which can delay a close by one cycle.
  assign s1_low_left = (TIME_LOW_W + 2)'(cfg.now[TIME_LOW_W-1:0])
      - (TIME_LOW_W + 2)'(s1_deadline[TIME_LOW_W-1:0]) - (TIME_LOW_W + 2)'(s1_grace[TIME_LOW_W-1:0]);
  assign s2_high_left = s2_now_high - s2_deadline_high - s2_grace_high
      + {{(TIME_HIGH_W - 2) {s2_borrow[1]}}, s2_borrow};
  assign s2_stream = s2_context[CONTEXT_W-1:SLOT_W];
  assign s3_stream = s3_context[CONTEXT_W-1:SLOT_W];
  assign s0_open = w_open && w_stream == sweep_pointer[CONTEXT_W-1:SLOT_W] &&
      w_open_mask[sweep_pointer[SLOT_W-1:0]];
  assign s1_open = w_open && w_stream == s1_context[CONTEXT_W-1:SLOT_W] &&
      w_open_mask[s1_context[SLOT_W-1:0]];
  assign s2_open = w_open && w_stream == s2_context[CONTEXT_W-1:SLOT_W] &&
      w_open_mask[s2_context[SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_pointer <= '0;
      s1_valid <= 1'b0;
      s1_context <= '0;
      s1_frame <= '0;
      s1_deadline <= '0;
      s1_grace <= '0;
      s1_record_index <= '0;
      s1_ring_read <= '0;
      s2_valid <= 1'b0;
      s2_context <= '0;
      s2_frame <= '0;
      s2_borrow <= '0;
      s2_now_high <= '0;
      s2_deadline_high <= '0;
      s2_grace_high <= '0;
      s2_passed <= 1'b0;
      s1_stale <= 1'b0;
      s2_stale <= 1'b0;
      s3_valid <= 1'b0;
      s3_context <= '0;
      s3_frame <= '0;
      s3_frame_same <= 1'b0;
      s3_window_match <= 1'b0;
      s3_here <= '0;
      s3_late <= 1'b0;
      s3_passed <= 1'b0;
    end else begin
      sweep_pointer <= sweep_pointer + 1'b1;

      s1_valid <= 1'b1;
      s1_context <= sweep_pointer;
      s1_frame <= ctx_frame[sweep_pointer];
      s1_deadline <= ctx_deadline[sweep_pointer];
      s1_grace <= cfg.stream_cfg[sweep_pointer[CONTEXT_W-1:SLOT_W]].grace;
      s1_record_index <= ctx_record_index[sweep_pointer];
      s1_ring_read <= cfg.stream_cfg[sweep_pointer[CONTEXT_W-1:SLOT_W]].ring_read;
      s1_stale <= s0_open;

      s2_valid <= s1_valid;
      s2_context <= s1_context;
      s2_frame <= s1_frame;
      s2_borrow <= s1_low_left[TIME_LOW_W+1:TIME_LOW_W];
      s2_now_high <= cfg.now[TIME_W-1:TIME_LOW_W];
      s2_deadline_high <= s1_deadline[TIME_W-1:TIME_LOW_W];
      s2_grace_high <= s1_grace[TIME_W-1:TIME_LOW_W];
      s2_passed <= !s1_ring_distance[RING_IDX_W-1] && (s1_ring_distance != '0);
      s2_stale <= s1_stale || s1_open;

      s3_valid <= s2_valid;
      s3_context <= s2_context;
      s3_frame <= s2_frame;
      s3_frame_same <= ctx_frame[s2_context] == s2_frame && !s2_open && !s2_stale;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        s3_here[c] <= s2_context == context_t'(c);
      end
      s3_late   <= !s2_high_left[TIME_HIGH_W-1];
      s3_passed <= s2_passed;

      // A release in this cycle moves the stream's oldest frame on by one
      if (sweep_release && s3_stream == s2_stream) begin
        s3_window_match <= s3_frame + 1'b1 == s2_frame;
      end else begin
        s3_window_match <= window_start[s2_stream] == s2_frame;
      end
    end
  end

  // The context is checked again at the action, because the sweep reads it three cycles earlier.
  // Its frame and the stream's oldest frame are compared a cycle ahead, and an open at any time
  // since the read counts as another frame, because a reopened context can hold the same frame
  // number with a new deadline. The context updates test their own state against the one-hot
  // context, without a read mux.
  assign sweep_release = s3_valid && s3_passed && ctx_state[s3_context] == CTX_RECORDED &&
      s3_frame_same && s3_window_match;

  // COMPLETION RECORDS
  logic     [NUM_CONTEXTS-1:0] ctx_quiet;
  logic                        rec_start;
  stream_t                     rec_stream;
  context_t                    rec_context;
  context_t                    done_record_context;
  stream_t                     done_record_stream;
  logic     [ NUM_STREAMS-1:0] record_stall;

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_quiet
    assign ctx_quiet[c] = ctx_state[c] == CTX_CLOSING && ctx_in_flight[c] == '0 &&
        !(d2_valid && d2_here[c]);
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
      .ctx_frame        (ctx_frame),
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
        automatic logic check_here = c_ok && c_context == context_t'(c);
        automatic logic done_here = d1_here[c];

        // open
        if (ctx_open[c]) begin
          ctx_state[c] <= CTX_OPEN;
          ctx_frame[c] <= w_frame - frame_t'(SLOT_W'(w_frame[SLOT_W-1:0] - slot));
          ctx_deadline[c] <= w_open_deadline;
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
        end else if (s3_valid && s3_late && s3_frame_same && s3_here[c] && ctx_state[c] == CTX_OPEN)
        begin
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
        if (s3_valid && s3_passed && s3_frame_same && s3_window_match && s3_here[c] &&
            ctx_state[c] == CTX_RECORDED) begin
          ctx_state[c] <= CTX_FREE;
        end
      end
    end
  end

  // BITMAP WORD VALID FLAGS
  // A written tile marks its word without waiting for the bit test on the RAM data, because a
  // bit that is already set means that the word was written since the open.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (ctx_open[c]) begin
          word_valid[c] <= '0;
        end
        if (d1_here[c] && d1_written) begin
          word_valid[c][d1_word] <= 1'b1;
        end
      end
    end
  end

  // STREAM UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
      next_frame <= '0;
      window_start <= '0;
      record_frame <= '0;
      ring_issue <= '0;
      ring_write <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        automatic logic open_here = stream_open[s] && (stream_open_mask[s] != '0);

        started[s] <= cfg.stream_cfg[s].enable && (started[s] || open_here);

        if (open_here) begin
          next_frame[s] <= w_frame + 1'b1;
        end

        // A stream that holds nothing starts its window at the first frame opened
        if (open_here && !stream_holding[s]) begin
          window_start[s] <= stream_restart[s] ? w_frame : next_frame[s];
          record_frame[s] <= stream_restart[s] ? w_frame : next_frame[s];
        end else if (sweep_release && s3_stream == stream_t'(s)) begin
          window_start[s] <= window_start[s] + 1'b1;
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

  assign status.ring_write   = ring_write;
  assign status.window_start = window_start;

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_busy
    assign status.context_busy[c/CONTEXTS_PER_STREAM][c%CONTEXTS_PER_STREAM] =
        ctx_state[c] != CTX_FREE;
    assign status.frame_closed[c] = ctx_state[c] != CTX_FREE && ctx_state[c] != CTX_OPEN;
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
