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
  localparam int unsigned RECORD_FIFO_W = $clog2(RECORD_FIFO_DEPTH);
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned STALL_COUNT_W = $clog2(NUM_STREAMS) + 1;
  localparam logic signed [FRAME_W-1:0] WINDOW_LAST = FRAME_W'(CONTEXTS_PER_STREAM - 1);
  localparam int unsigned TIME_LOW_W = TIME_W / 2;
  localparam int unsigned TIME_HIGH_W = TIME_W - TIME_LOW_W;
  localparam int unsigned ADDR_LOW_W = AXI_ADDR_W / 2;

  typedef enum logic [2:0] {
    CTX_FREE = 3'd0,
    CTX_OPEN = 3'd1,
    CTX_CLOSING = 3'd2,
    CTX_WRITING = 3'd3,  // record taken by the record engine, B not yet back
    CTX_RECORDED = 3'd4  // waiting for the ring read index to pass
  } context_state_e;

  typedef enum logic [1:0] {
    REC_IDLE = 2'd0,
    REC_READ = 2'd1,
    REC_SEND = 2'd2
  } record_state_e;

  typedef logic [BITMAP_WORD_W-1:0] bitmap_word_t;
  typedef logic [TILE_COUNT_W-1:0] tile_count_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  typedef struct packed {
    logic [127:0]      zero;        // 255:128
    time_t             close_time;  // 127:96
    logic [20:0]       spare_75;    // 95:75
    tile_count_t       expected;    // 74:64
    logic [4:0]        spare_59;    // 63:59
    tile_count_t       missing;     // 58:48
    logic [4:0]        spare_43;    // 47:43
    tile_count_t       written;     // 42:32
    logic [6:0]        spare_25;    // 31:25
    close_reason_e     reason;      // 24
    logic [SLOT_W-1:0] buffer;      // 23:22
    logic              spare_21;    // 21
    stream_t           stream;      // 20:16
    frame_t            frame;       // 15:0
  } record_header_t;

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
  logic                      done_fire;
  logic                      d1_valid;
  context_t                  d1_context;
  logic     [WORD_IDX_W-1:0] d1_word;
  logic     [ BIT_IDX_W-1:0] d1_bit;
  logic                      d1_written;
  logic                      d1_word_valid;
  logic                      d1_forward;
  context_t                  done_context;
  logic     [WORD_IDX_W-1:0] done_word;
  logic                      done_open;

  assign frame.done_ready = 1'b1;
  assign done_fire = frame.done_valid;
  assign done_context = frame.done_context;
  assign done_word = frame.done_tile_index[TILE_IDX_W-1:BIT_IDX_W];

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
    end else begin
      d1_valid <= done_fire;
      d1_context <= done_context;
      d1_word <= done_word;
      d1_bit <= frame.done_tile_index[BIT_IDX_W-1:0];
      d1_written <= frame.done_written;
      d1_word_valid <= word_valid[done_context][done_word] && !done_open;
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

  assign d1_addr = {d1_context, d1_word};
  assign d1_open = w_open && w_stream == d1_context[CONTEXT_W-1:SLOT_W] &&
      w_open_mask[d1_context[SLOT_W-1:0]];
  assign d1_mask = bitmap_word_t'(1) << d1_bit;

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
      d2_full <= ctx_written[d1_context] + 1'b1 == ctx_expected[d1_context] && !d1_open;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        d2_here[c] <= d1_context == context_t'(c);
      end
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
    end
  end

  // The context is checked again at the action, because the sweep reads it three cycles earlier.
  // Its frame is compared a cycle ahead, and an open at any time since the read counts as another
  // frame, because a reopened context can hold the same frame number with a new deadline. The
  // context updates test their own state against the one-hot context, without a read mux.
  assign s3_window_match = window_start[s3_stream] == s3_frame;
  assign sweep_release = s3_valid && s3_passed && ctx_state[s3_context] == CTX_RECORDED &&
      s3_frame_same && s3_window_match;

  // RECORD CANDIDATES
  logic [NUM_STREAMS-1:0] record_waiting;
  logic [NUM_STREAMS-1:0] record_room;
  logic [NUM_STREAMS-1:0] record_ready;
  logic [NUM_STREAMS-1:0] record_stall;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      automatic context_t  candidate = {stream_t'(s), record_frame[s][SLOT_W-1:0]};
      automatic ring_idx_t used = ring_issue[s] - cfg.stream_cfg[s].ring_read;
      record_waiting[s] = record_frame[s] != next_frame[s] &&
          ctx_state[candidate] == CTX_CLOSING && ctx_in_flight[candidate] == '0;
      record_room[s] = {1'b0, used} < (17'(1) << cfg.stream_cfg[s].ring_log2);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_ready <= '0;
      record_stall <= '0;
    end else begin
      record_ready <= record_waiting & record_room;
      record_stall <= record_waiting & ~record_room;
    end
  end

  // RECORD ENGINE
  record_state_e                                           rec_state;
  stream_t                                                 rec_last_stream;
  logic                                                    rec_choice_valid;
  stream_t                                                 rec_choice;
  logic                                                    rec_pick_valid;
  stream_t                                                 rec_pick;
  logic                                                    rec_fetch_valid;
  stream_t                                                 rec_fetch_stream;
  context_t                                                rec_fetch_context;
  record_header_t                                          rec_fetch_header;
  addr_t                                                   rec_fetch_base;
  ring_idx_t                                               rec_fetch_slot;
  logic                                                    rec_start;
  context_t                                                rec_pick_context;
  ring_idx_t                                               rec_slot_mask;
  context_t                                                rec_context;
  logic           [       WORD_IDX_W:0]                    rec_issued;
  logic           [       WORD_IDX_W:0]                    rec_received;
  logic                                                    rec_read_fire;
  logic                                                    rec_data_valid;
  logic           [     WORD_IDX_W-1:0]                    rec_data_word;
  logic           [WORDS_PER_FRAME-1:0][BITMAP_WORD_W-1:0] rec_missing;
  record_header_t                                          rec_header;
  addr_t                                                   rec_base;
  addr_t                                                   rec_offset;
  addr_t                                                   rec_addr;
  logic           [       ADDR_LOW_W:0]                    rec_addr_low;  // with its carry
  bitmap_word_t                                            rec_expect_mask;
  bitmap_word_t                                            rec_word;
  logic           [    RECORD_FIFO_W:0]                    rec_fifo_count;
  logic                                                    rec_fifo_full;
  logic                                                    rec_take;
  tile_count_t                                             rec_expected;

  // round robin after the stream served last
  always_comb begin
    rec_choice_valid = 1'b0;
    rec_choice = '0;
    for (int step = NUM_STREAMS; step >= 1; step--) begin
      automatic stream_t candidate = rec_last_stream + stream_t'(step);
      if (record_ready[candidate]) begin
        rec_choice_valid = 1'b1;
        rec_choice = candidate;
      end
    end
  end

  // The choice is registered, and the fields of its context are registered in the next cycle.
  // Both stay valid because only this engine takes a context out of closing, and the engine is
  // busy for more than 32 cycles after every start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_pick_valid <= 1'b0;
      rec_pick <= '0;
      rec_pick_context <= '0;
      rec_fetch_valid <= 1'b0;
    end else begin
      rec_pick_valid <= rec_choice_valid && rec_state == REC_IDLE && !rec_pick_valid &&
          !rec_fetch_valid;
      rec_pick <= rec_choice;
      rec_pick_context <= {rec_choice, record_frame[rec_choice][SLOT_W-1:0]};
      rec_fetch_valid <= rec_pick_valid && rec_state == REC_IDLE;
    end
  end

  // FIELDS OF THE PICKED CONTEXT
  assign rec_slot_mask = ring_idx_t'((17'(1) << cfg.stream_cfg[rec_pick].ring_log2) - 1'b1);

  always_ff @(posedge clk) begin
    if (rec_pick_valid) begin
      rec_fetch_stream <= rec_pick;
      rec_fetch_context <= rec_pick_context;
      rec_fetch_base <= cfg.stream_cfg[rec_pick].ring_base;
      rec_fetch_slot <= ring_issue[rec_pick] & rec_slot_mask;
      rec_fetch_header <= '{
          close_time: ctx_close_time[rec_pick_context],
          expected: ctx_expected[rec_pick_context],
          written: ctx_written[rec_pick_context],
          reason: ctx_reason[rec_pick_context],
          buffer: ctx_frame[rec_pick_context][SLOT_W-1:0],
          stream: rec_pick,
          frame: ctx_frame[rec_pick_context],
          default: '0
      };
    end
  end

  assign rec_start = rec_state == REC_IDLE && rec_fetch_valid;
  assign rec_read_fire = rec_state == REC_READ && !done_fire &&
      rec_issued != (WORD_IDX_W + 1)'(WORDS_PER_FRAME);
  assign rec_fifo_full = rec_fifo_count == (RECORD_FIFO_W + 1)'(RECORD_FIFO_DEPTH);
  assign rec_take = frame.record_valid && frame.record_ready;

  assign ram_read = done_fire || rec_read_fire;
  assign ram_read_addr = done_fire ? {frame.done_context, frame.done_tile_index[TILE_IDX_W-1:BIT_IDX_W]}
                                   : {rec_context, rec_issued[WORD_IDX_W-1:0]};

  // missing = expected and not written
  always_comb begin
    if ({1'b0, rec_data_word} < rec_expected[TILE_COUNT_W-1:BIT_IDX_W]) begin
      rec_expect_mask = '1;
    end else if ({1'b0, rec_data_word} == rec_expected[TILE_COUNT_W-1:BIT_IDX_W]) begin
      rec_expect_mask = (bitmap_word_t'(1) << rec_expected[BIT_IDX_W-1:0]) - 1'b1;
    end else begin
      rec_expect_mask = '0;
    end
  end

  assign rec_word = word_valid[rec_context][rec_data_word] ? ram_read_data : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_state <= REC_IDLE;
      rec_last_stream <= '0;
      rec_context <= '0;
      rec_issued <= '0;
      rec_received <= '0;
      rec_data_valid <= 1'b0;
      rec_data_word <= '0;
      rec_missing <= '0;
      rec_header <= '0;
      rec_base <= '0;
      rec_offset <= '0;
      rec_addr <= '0;
      rec_addr_low <= '0;
      rec_expected <= '0;
      frame.record_valid <= 1'b0;
    end else begin
      rec_data_valid <= rec_read_fire;
      rec_data_word <= rec_issued[WORD_IDX_W-1:0];

      // The address is added in two halves over two cycles, which the bitmap reads cover by far
      rec_addr_low <= (ADDR_LOW_W + 1)'(rec_base[ADDR_LOW_W-1:0])
          + (ADDR_LOW_W + 1)'(rec_offset[ADDR_LOW_W-1:0]);
      rec_addr <= {
        rec_base[AXI_ADDR_W-1:ADDR_LOW_W] + rec_offset[AXI_ADDR_W-1:ADDR_LOW_W]
            + (AXI_ADDR_W - ADDR_LOW_W)'(rec_addr_low[ADDR_LOW_W]),
        rec_addr_low[ADDR_LOW_W-1:0]
      };

      if (rec_data_valid) begin
        rec_missing[rec_data_word] <= ~rec_word & rec_expect_mask;
        rec_received <= rec_received + 1'b1;
      end

      unique case (rec_state)
        REC_IDLE: begin
          if (rec_start) begin
            rec_state <= REC_READ;
            rec_last_stream <= rec_fetch_stream;
            rec_context <= rec_fetch_context;
            rec_issued <= '0;
            rec_received <= '0;
            rec_expected <= rec_fetch_header.expected;
            rec_base <= rec_fetch_base;
            rec_offset <= {(AXI_ADDR_W - RING_IDX_W)'(0), rec_fetch_slot} << RECORD_SHIFT;
            rec_header <= rec_fetch_header;
            rec_header.missing <= rec_fetch_header.expected - rec_fetch_header.written;
          end
        end
        REC_READ: begin
          if (rec_read_fire) begin
            rec_issued <= rec_issued + 1'b1;
          end
          if (rec_received == (WORD_IDX_W + 1)'(WORDS_PER_FRAME) && !rec_fifo_full) begin
            rec_state <= REC_SEND;
            frame.record_valid <= 1'b1;
          end
        end
        REC_SEND: begin
          if (rec_take) begin
            rec_state <= REC_IDLE;
            frame.record_valid <= 1'b0;
          end
        end
        default: rec_state <= REC_IDLE;
      endcase
    end
  end

  assign frame.record_addr = rec_addr;
  assign frame.record_data[0] = rec_header;
  for (genvar beat = 1; beat < RECORD_BEATS; beat++) begin : g_record_beat
    assign frame.record_data[beat] =
        rec_missing[(beat-1)*(AXI_DATA_W/BITMAP_WORD_W)+:(AXI_DATA_W/BITMAP_WORD_W)];
  end

  // OUTSTANDING RECORDS
  context_t [RECORD_FIFO_DEPTH-1:0] rec_fifo;
  logic     [    RECORD_FIFO_W-1:0] rec_fifo_head;
  logic     [    RECORD_FIFO_W-1:0] rec_fifo_tail;
  context_t                         done_record_context;
  stream_t                          done_record_stream;

  assign done_record_context = rec_fifo[rec_fifo_head];
  assign done_record_stream  = done_record_context[CONTEXT_W-1:SLOT_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_fifo <= '0;
      rec_fifo_head <= '0;
      rec_fifo_tail <= '0;
      rec_fifo_count <= '0;
    end else begin
      if (rec_take) begin
        rec_fifo[rec_fifo_tail] <= rec_context;
        rec_fifo_tail <= rec_fifo_tail + 1'b1;
      end
      if (frame.record_done) begin
        rec_fifo_head <= rec_fifo_head + 1'b1;
      end
      rec_fifo_count <= rec_fifo_count + (RECORD_FIFO_W + 1)'(rec_take) -
          (RECORD_FIFO_W + 1)'(frame.record_done);
    end
  end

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
      word_valid <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        automatic logic [SLOT_W-1:0] slot = SLOT_W'(c);
        automatic stream_t stream = stream_t'(c >> SLOT_W);
        automatic logic check_here = c_ok && c_context == context_t'(c);
        automatic logic done_here = d1_valid && d1_context == context_t'(c);

        // open
        if (w_open && w_stream == stream && w_open_mask[slot]) begin
          ctx_state[c] <= CTX_OPEN;
          ctx_frame[c] <= w_frame - frame_t'(SLOT_W'(w_frame[SLOT_W-1:0] - slot));
          ctx_deadline[c] <= w_open_deadline;
          ctx_expected[c] <= cfg.stream_cfg[stream].expected_tiles;
          ctx_written[c] <= '0;
          ctx_in_flight[c] <= '0;
          word_valid[c] <= '0;
        end

        // writes in flight and written tiles
        if (check_here || done_here) begin
          ctx_in_flight[c] <= ctx_in_flight[c] + FLIGHT_W'(check_here) - FLIGHT_W'(done_here);
        end
        if (done_here && d1_set) begin
          ctx_written[c] <= ctx_written[c] + 1'b1;
          word_valid[c][d1_word] <= 1'b1;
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
        if (rec_start && rec_fetch_context == context_t'(c)) begin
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
        automatic logic open_here = w_open && w_stream == stream_t'(s);

        started[s] <= cfg.stream_cfg[s].enable && (started[s] || open_here);

        if (open_here) begin
          next_frame[s] <= w_frame + 1'b1;
        end

        // A stream that holds nothing starts its window at the first frame opened
        if (open_here && !w_holding) begin
          window_start[s] <= w_restart ? w_frame : next_frame[s];
          record_frame[s] <= w_restart ? w_frame : next_frame[s];
        end else if (sweep_release && s3_stream == stream_t'(s)) begin
          window_start[s] <= window_start[s] + 1'b1;
        end

        if (rec_start && rec_fetch_stream == stream_t'(s)) begin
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
