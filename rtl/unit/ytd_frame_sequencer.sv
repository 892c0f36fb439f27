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
  localparam int unsigned FRAME_HIGH_W = FRAME_W - SLOT_W;
  localparam int unsigned DEADLINE_PART_W = 4;
  localparam int unsigned DEADLINE_PARTS = TIME_W / DEADLINE_PART_W;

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
  typedef logic [2:0][FRAME_HIGH_W-1:0] frame_highs_t;  // high bits of a frame, plus one, minus one

  // Window check of the request against one stream
  typedef struct packed {
    logic [CONTEXTS_PER_STREAM-1:0] open_mask;
    logic holding;
    logic restart;
    logic fresh;  // the request opens its own frame
    logic old;
    logic ahead;
    logic held;  // frame held already, closed unless its context is open
    logic skip;
  } window_view_t;
  typedef logic [DEADLINE_PART_W:0] deadline_part_t;  // part of a sum, with its carry on top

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

  // OPEN WRITE STAGE
  logic opening;  // open answered in the previous cycle, written in this one
  stream_t opening_stream;
  frame_t opening_frame;
  frame_t opening_frame_next;
  frame_highs_t opening_next_high;
  logic [CONTEXTS_PER_STREAM-1:0][FRAME_HIGH_W-1:0] opening_slot_high;  // frame of each slot
  logic [SLOT_W-1:0] opening_start_low;  // low bits of the new window start, if not holding
  logic [CONTEXTS_PER_STREAM-1:0] opening_mask;
  logic opening_holding;
  logic opening_restart;
  time_t opening_deadline;
  deadline_part_t [DEADLINE_PARTS-1:0] opening_part;  // parts of the deadline, carry in clear
  deadline_part_t [DEADLINE_PARTS-1:1] opening_part_carry;  // and set
  logic [NUM_STREAMS-1:0] stream_opening;  // opening_stream, one-hot
  logic [NUM_CONTEXTS-1:0] ctx_opening;
  frame_t [NUM_STREAMS-1:0] window_start_seen;  // as the status shows it, with the open

  // An open is answered in the cycle of its request and written into the context and stream
  // state in the next cycle, because its enables come too late for the wide context registers.
  // The window check of a request in that cycle takes its stream's state from the pending open.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_seen
    assign window_start_seen[s] = (stream_opening[s] && !opening_holding)
        ? (opening_restart ? opening_frame : next_frame[s]) : window_start[s];

    for (genvar slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin : g_slot
      assign ctx_opening[s*CONTEXTS_PER_STREAM+slot] = stream_opening[s] && opening_mask[slot];
    end
  end

  // WINDOW CHECK
  stream_t w_stream;
  frame_t w_frame;
  context_t w_context;
  window_status_e w_status;
  logic [CONTEXTS_PER_STREAM-1:0] w_open_mask;
  logic w_skipped;
  time_t w_budget;
  deadline_part_t [DEADLINE_PARTS-1:0] w_deadline_part;
  deadline_part_t [DEADLINE_PARTS-1:1] w_deadline_part_carry;
  logic w_open;
  logic w_opening;  // the request's context is written in this cycle

  assign w_stream  = window.req_stream;
  assign w_frame   = window.req_frame;
  assign w_context = {w_stream, w_frame[SLOT_W-1:0]};
  assign w_opening = opening && opening_stream == w_stream && opening_mask[w_frame[SLOT_W-1:0]];
  assign w_budget  = cfg.stream_cfg[w_stream].budget;

  for (genvar part = 0; part < DEADLINE_PARTS; part++) begin : g_deadline_part
    assign w_deadline_part[part] = {1'b0, cfg.now[part*DEADLINE_PART_W+:DEADLINE_PART_W]}
        + {1'b0, w_budget[part*DEADLINE_PART_W+:DEADLINE_PART_W]};
    if (part > 0) begin : g_carry
      assign w_deadline_part_carry[part] = {1'b0, cfg.now[part*DEADLINE_PART_W+:DEADLINE_PART_W]}
          + {1'b0, w_budget[part*DEADLINE_PART_W+:DEADLINE_PART_W]} + 1'b1;
    end
  end

  // WINDOW VIEWS
  // The window start enters only through the held count, which is 1 to 4 while a stream holds.
  localparam int unsigned BELOW_LEAVES = FRAME_W / 2;

  logic [FRAME_HIGH_W-1:0] w_frame_high;
  logic [SLOT_W-1:0] w_frame_low;

  // Unsigned a < b as a tree of less and equal flags, two bits at a leaf
  function automatic logic frame_below(logic [FRAME_W-2:0] a, logic [FRAME_W-2:0] b);
    logic [  BELOW_LEAVES-1:0] below;
    logic [  BELOW_LEAVES-1:0] equal;
    logic [2*BELOW_LEAVES-1:0] a_wide;
    logic [2*BELOW_LEAVES-1:0] b_wide;

    a_wide = (2 * BELOW_LEAVES)'(a);
    b_wide = (2 * BELOW_LEAVES)'(b);
    for (int leaf = 0; leaf < BELOW_LEAVES; leaf++) begin
      below[leaf] = a_wide[2*leaf+:2] < b_wide[2*leaf+:2];
      equal[leaf] = a_wide[2*leaf+:2] == b_wide[2*leaf+:2];
    end
    for (int span = 1; span < BELOW_LEAVES; span = span * 2) begin
      for (int leaf = 0; leaf + span < BELOW_LEAVES; leaf = leaf + 2 * span) begin
        below[leaf] = below[leaf+span] || (equal[leaf+span] && below[leaf]);
        equal[leaf] = equal[leaf+span] && equal[leaf];
      end
    end
    return below[0];
  endfunction

  // Request frame less base is negative
  function automatic logic frame_behind(frame_t request, frame_t base);
    return request[FRAME_W-1] ^ base[FRAME_W-1] ^
        frame_below(request[FRAME_W-2:0], base[FRAME_W-2:0]);
  endfunction

  assign w_frame_high = w_frame[FRAME_W-1:SLOT_W];
  assign w_frame_low  = w_frame[SLOT_W-1:0];

  // Next frame after an open of w_frame, and its high bits with the same plus one and minus one
  frame_t w_next;
  frame_highs_t w_next_high;
  logic w_low_last;  // w_frame + 1 carries into the high bits

  assign w_next = w_frame + 1'b1;
  assign w_low_last = w_frame_low == '1;
  assign w_next_high[0] = w_frame_high + FRAME_HIGH_W'(w_low_last);
  assign w_next_high[1] = w_frame_high + FRAME_HIGH_W'(w_low_last) + 1'b1;
  assign w_next_high[2] = w_low_last ? w_frame_high : w_frame_high - 1'b1;

  // Window check of w_frame against a stream's next frame, its high bits plus one and minus one,
  // whether it holds frames, how many (0 for four) and whether it has started
  function automatic window_view_t window_view(frame_t request, frame_t next,
                                               frame_highs_t next_high, logic holding,
                                               logic [SLOT_W-1:0] held, logic started_now);
    window_view_t view;
    logic [SLOT_W-1:0] next_low;
    logic [SLOT_W-1:0] request_low;
    logic [SLOT_W-1:0] ahead;  // low bits of request - next
    logic [2:0] same;  // request high bits equal to next_high in all but the top bit
    logic [2:0] same_top;  // and in the top bit
    logic low_above;  // request low bits not below those of next
    logic near;  // request - next is 0 to 3
    logic near_back;  // -4 to -1
    logic near_top;  // 2^15 - 4 to 2^15 - 1, where adding the held count wraps
    logic behind;  // negative
    logic [SLOT_W:0] back;  // next - request, for near_back and near_top
    logic [SLOT_W:0] held_count;
    logic room;  // the window still holds the request frame
    logic opens;  // slots from next to the request frame open
    logic in_window;  // request - window start is 0 to 3
    logic old_held;  // request - window start is negative

    next_low = next[SLOT_W-1:0];
    request_low = request[SLOT_W-1:0];
    ahead = request_low - next_low;
    low_above = request_low >= next_low;
    for (int offset = 0; offset < 3; offset++) begin
      same[offset] = request[FRAME_W-2:SLOT_W] == next_high[offset][FRAME_HIGH_W-2:0];
      same_top[offset] = request[FRAME_W-1] == next_high[offset][FRAME_HIGH_W-1];
    end
    near = low_above ? same[0] && same_top[0] : same[1] && same_top[1];
    near_back = low_above ? same[2] && same_top[2] : same[0] && same_top[0];
    near_top = low_above ? same[2] && !same_top[2] : same[0] && !same_top[0];
    behind = frame_behind(request, next);

    // Held counts and distances back run 1 to 4, with 4 written as 0 in the low bits
    back = {next_low == request_low, SLOT_W'(next_low - request_low)};
    held_count = {held == '0, held};
    room = (held != '0) && ({1'b0, ahead} + {1'b0, held} <= (SLOT_W + 1)'(WINDOW_LAST));

    opens = holding ? near && room : started_now && near;
    view.holding = holding;
    view.restart = !holding && (!started_now || (!near && !behind));
    view.fresh = opens || view.restart;
    for (int slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin
      view.open_mask[slot] = opens && (SLOT_W'(slot - next_low) <= ahead);
    end
    if (view.restart) begin
      view.open_mask[request_low] = 1'b1;
    end

    // Status from the oldest held frame, where request - window start is request - next + held
    old_held   = near_back ? back > held_count : (near_top ? back <= held_count : behind);
    in_window  = (near && room) || (near_back && back <= held_count);
    view.old   = holding ? old_held : started_now && behind;
    view.ahead = holding && !old_held && !in_window;
    view.held  = holding && near_back && back <= held_count;
    view.skip  = !holding && started_now && !near && !behind;
    return view;
  endfunction

  // Every stream checks the request against its registered state, and the pending open is
  // checked once more for its own stream. The request's stream then picks one view. Equality
  // compares stand in for a subtract of the late request frame, which was too slow in front of
  // the opens.
  window_view_t [NUM_STREAMS-1:0] stream_view;
  window_view_t opening_view;
  logic [SLOT_W-1:0] opening_start_seen;
  window_view_t w_view;
  logic [NUM_STREAMS-1:0] stream_open;
  logic w_pending;  // the request's stream has an open pending

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_view
    assign stream_view[s] = window_view(
        w_frame,
        next_frame[s],
        {
          next_frame[s][FRAME_W-1:SLOT_W] - 1'b1,
          next_frame[s][FRAME_W-1:SLOT_W] + 1'b1,
          next_frame[s][FRAME_W-1:SLOT_W]
        },
        window_start[s] != next_frame[s],
        next_frame[s][SLOT_W-1:0] - window_start[s][SLOT_W-1:0],
        started[s]
    );
    assign stream_open[s] = window.req_valid && (w_stream == stream_t'(s));
  end

  // A pending open leaves its stream holding at least the frame that it opens. A stream that held
  // frames keeps its window start, which a release may move in the meantime.
  assign opening_start_seen = opening_holding ? window_start[opening_stream][SLOT_W-1:0]
                                              : opening_start_low;
  assign opening_view = window_view(
      w_frame,
      opening_frame_next,
      opening_next_high,
      1'b1,
      opening_frame_next[SLOT_W-1:0] - opening_start_seen,
      1'b1
  );
  assign w_pending = opening && (opening_stream == w_stream);
  assign w_view = w_pending ? opening_view : stream_view[w_stream];

  assign w_open_mask = w_view.open_mask;
  assign w_open = window.req_valid && (w_open_mask != '0);
  assign w_skipped = w_view.skip;

  always_comb begin
    if (w_view.old) begin
      w_status = WINDOW_OLD;
    end else if (w_view.ahead) begin
      w_status = WINDOW_AHEAD;
    end else if (w_view.held && ctx_state[w_context] != CTX_OPEN && !w_opening) begin
      w_status = WINDOW_CLOSED;
    end else begin
      w_status = WINDOW_OK;
    end
  end

  // WINDOW ANSWER
  // The deadline of a frame that the request opens is picked after the register, because the
  // pick comes late from the open logic and would steer the whole 32-bit context read.
  logic  resp_fresh;
  time_t resp_held_deadline;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window.resp_valid <= 1'b0;
      window.resp_status <= WINDOW_OK;
      window.resp_context <= '0;
      resp_fresh <= 1'b0;
      resp_held_deadline <= '0;
    end else begin
      window.resp_valid <= window.req_valid;
      window.resp_status <= w_status;
      window.resp_context <= w_context;
      resp_fresh <= w_view.fresh;
      resp_held_deadline <= w_opening ? opening_deadline : ctx_deadline[w_context];
    end
  end

  assign window.resp_deadline = resp_fresh ? opening_deadline : resp_held_deadline;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opening <= 1'b0;
      stream_opening <= '0;
      opening_stream <= '0;
      opening_frame <= '0;
      opening_frame_next <= '0;
      opening_next_high <= '0;
      opening_slot_high <= '0;
      opening_start_low <= '0;
      opening_mask <= '0;
      opening_holding <= 1'b0;
      opening_restart <= 1'b0;
      opening_part <= '0;
      opening_part_carry <= '0;
    end else begin
      opening <= w_open;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        stream_opening[s] <= stream_open[s] && w_open;
      end
      opening_stream <= w_stream;
      opening_frame <= w_frame;
      opening_frame_next <= w_next;
      opening_next_high <= w_next_high;
      for (int slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin
        opening_slot_high[slot] <= (w_frame_low < SLOT_W'(slot)) ? w_frame_high - 1'b1 : w_frame_high;
      end
      opening_mask <= w_open_mask;
      opening_holding <= w_view.holding;
      opening_restart <= w_view.restart;
      opening_start_low <= w_view.restart ? w_frame_low : next_frame[w_stream][SLOT_W-1:0];
      opening_part <= w_deadline_part;
      opening_part_carry <= w_deadline_part_carry;
    end
  end

  // The open deadline, now + BUDGET, is added in bytes with both sums of each upper byte
  // registered, and the carries pick the bytes after the register. The budget comes through the
  // late stream select, and synthesis joins the bytes into one carry chain when the picks come
  // first.
  always_comb begin
    logic carry;
    carry = opening_part[0][DEADLINE_PART_W];
    opening_deadline[DEADLINE_PART_W-1:0] = opening_part[0][DEADLINE_PART_W-1:0];
    for (int part = 1; part < DEADLINE_PARTS; part++) begin
      opening_deadline[part*DEADLINE_PART_W+:DEADLINE_PART_W] =
          carry ? opening_part_carry[part][DEADLINE_PART_W-1:0]
                : opening_part[part][DEADLINE_PART_W-1:0];
      carry = carry ? opening_part_carry[part][DEADLINE_PART_W]
                    : opening_part[part][DEADLINE_PART_W];
    end
  end

  // RESULT FRAME CHECK
  context_t c_context;
  logic c_ok;
  logic [NUM_CONTEXTS-1:0] c_here;  // check of an open context and its frame, one-hot

  assign frame.check_ready = 1'b1;
  assign c_context = {frame.check_stream, frame.check_frame[SLOT_W-1:0]};

  // Each context compares its own frame, because a read of the frame through the context mux
  // comes too late for the count of writes in flight. A context whose open is being written
  // takes the check as open.
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_check
    assign c_here[c] = frame.check_valid && c_context == context_t'(c) && (
        (ctx_state[c] == CTX_OPEN
         && ctx_frame[c][FRAME_W-1:SLOT_W] == frame.check_frame[FRAME_W-1:SLOT_W])
        || (ctx_opening[c]
            && opening_slot_high[c%CONTEXTS_PER_STREAM] == frame.check_frame[FRAME_W-1:SLOT_W]));
  end

  assign c_ok = c_here != '0;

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
  assign done_open = opening && opening_stream == done_context[CONTEXT_W-1:SLOT_W] &&
      opening_mask[done_context[SLOT_W-1:0]];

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
  assign d1_open = opening && opening_stream == d1_context[CONTEXT_W-1:SLOT_W] &&
      opening_mask[d1_context[SLOT_W-1:0]];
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
  assign s0_open = opening && opening_stream == sweep_pointer[CONTEXT_W-1:SLOT_W] &&
      opening_mask[sweep_pointer[SLOT_W-1:0]];
  assign s1_open = opening && opening_stream == s1_context[CONTEXT_W-1:SLOT_W] &&
      opening_mask[s1_context[SLOT_W-1:0]];
  assign s2_open = opening && opening_stream == s2_context[CONTEXT_W-1:SLOT_W] &&
      opening_mask[s2_context[SLOT_W-1:0]];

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
        automatic logic check_here = c_here[c];
        automatic logic done_here = d1_here[c];

        // open
        if (ctx_opening[c]) begin
          ctx_state[c] <= CTX_OPEN;
          ctx_frame[c] <= opening_frame - frame_t'(SLOT_W'(opening_frame[SLOT_W-1:0] - slot));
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
        if (ctx_opening[c]) begin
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
        automatic logic open_here = stream_open[s] && w_open;

        started[s] <= cfg.stream_cfg[s].enable && (started[s] || open_here);

        if (stream_opening[s]) begin
          next_frame[s] <= opening_frame_next;
        end

        // A stream that holds nothing starts its window at the first frame opened
        if (stream_opening[s] && !opening_holding) begin
          window_start[s] <= opening_restart ? opening_frame : next_frame[s];
          record_frame[s] <= opening_restart ? opening_frame : next_frame[s];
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

  // The status shows a pending open as written, so that it changes in the cycle after the request
  assign status.ring_write   = ring_write;
  assign status.window_start = window_start_seen;

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_busy
    assign status.context_busy[c/CONTEXTS_PER_STREAM][c%CONTEXTS_PER_STREAM] =
        ctx_state[c] != CTX_FREE || ctx_opening[c];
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
