// Window check of the frame sequencer and the open that it answers.
module ytd_frame_sequencer_window
  import ytd_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM),
    localparam int unsigned FRAME_HIGH_W = FRAME_W - SLOT_W,
    localparam int unsigned SEQ_HIGH_W = FRAME_SEQ_W - SLOT_W
) (
    input logic clk,
    input logic rst_n,

    input time_t                         now,
    input stream_cfg_t [NUM_STREAMS-1:0] stream_cfg,

    // REQUEST AND ANSWER
    input  logic           req_valid,
    input  stream_t        req_stream,
    input  frame_t         req_frame,
    output logic           resp_valid,
    output window_status_e resp_status,
    output time_t          resp_deadline,
    output frame_seq_t     resp_seq,

    // STREAM AND CONTEXT STATE
    input logic [NUM_STREAMS-1:0] started,
    input frame_t [NUM_STREAMS-1:0] next_frame,
    input frame_t [NUM_STREAMS-1:0] window_start,
    input frame_seq_t [NUM_STREAMS-1:0] seq_next,
    input logic [NUM_CONTEXTS-1:0] ctx_open,
    input time_t [NUM_CONTEXTS-1:0] ctx_deadline,

    // OPEN WRITE STAGE
    output logic                                                 opening,
    output stream_t                                              opening_stream,
    output frame_t                                               opening_frame,
    output frame_t                                               opening_frame_next,
    output frame_seq_t                                           opening_seq,
    output logic       [CONTEXTS_PER_STREAM-1:0][SEQ_HIGH_W-1:0] opening_seq_high,
    output logic       [CONTEXTS_PER_STREAM-1:0]                 opening_mask,
    output logic                                                 opening_holding,
    output logic                                                 opening_restart,
    output time_t                                                opening_deadline,
    output logic       [        NUM_STREAMS-1:0]                 stream_opening,
    output logic       [       NUM_CONTEXTS-1:0]                 ctx_opening,
    output frame_t     [        NUM_STREAMS-1:0]                 window_start_seen,
    output logic                                                 w_skipped
);

  localparam logic signed [FRAME_W-1:0] WINDOW_LAST = FRAME_W'(CONTEXTS_PER_STREAM - 1);
  localparam int unsigned DEADLINE_PART_W = 4;
  localparam int unsigned DEADLINE_PARTS = TIME_W / DEADLINE_PART_W;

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

  // OPEN WRITE STAGE
  frame_highs_t opening_next_high;
  logic [SLOT_W-1:0] opening_next_low;
  logic [SLOT_W-1:0] opening_start_low;  // low bits of the new window start, if not holding
  deadline_part_t [DEADLINE_PARTS-1:0] opening_part;  // parts of the deadline, carry in clear
  deadline_part_t [DEADLINE_PARTS-1:1] opening_part_carry;  // and set
  logic [NUM_STREAMS-1:0] stream_requested;  // stream of the request, one-hot

  // An open is answered in the cycle of its request and written into the context and stream
  // state in the next cycle, because its enables come too late for the wide context registers.
  // The window check of a request in that cycle takes its stream's state from the pending open.
  // The late open decision reaches only the four flops of the slot mask. A pending open is a
  // mask that is not zero, and the stream of the request is registered apart from it.
  assign opening = opening_mask != '0;
  assign opening_start_low = opening_restart ? opening_frame[SLOT_W-1:0] : opening_next_low;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_seen
    assign stream_opening[s] = opening && stream_requested[s];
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
  time_t w_budget;
  deadline_part_t [DEADLINE_PARTS-1:0] w_deadline_part;
  deadline_part_t [DEADLINE_PARTS-1:1] w_deadline_part_carry;
  logic [CONTEXTS_PER_STREAM-1:0] w_open_mask;
  logic w_opening;  // the request's context is written in this cycle

  assign w_stream  = req_stream;
  assign w_frame   = req_frame;
  assign w_context = {w_stream, w_frame[SLOT_W-1:0]};
  assign w_opening = opening && opening_stream == w_stream && opening_mask[w_frame[SLOT_W-1:0]];
  assign w_budget  = stream_cfg[w_stream].budget;

  for (genvar part = 0; part < DEADLINE_PARTS; part++) begin : g_deadline_part
    assign w_deadline_part[part] = {1'b0, now[part*DEADLINE_PART_W+:DEADLINE_PART_W]}
        + {1'b0, w_budget[part*DEADLINE_PART_W+:DEADLINE_PART_W]};
    if (part > 0) begin : g_carry
      assign w_deadline_part_carry[part] = {1'b0, now[part*DEADLINE_PART_W+:DEADLINE_PART_W]}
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

  // The request's stream and its neighbour, with the lowest stream bit left out, pick their
  // registered state, and only their two views and that of the pending open see the late request
  // frame. The lowest bit then picks one view. The parts of the state that do not depend on the
  // request are formed per stream ahead of the pick, and kept, because synthesis otherwise moves
  // their adds behind it. Equality compares stand in for a subtract of the request frame, which
  // was too slow in front of the opens.
  typedef struct packed {
    frame_t next;
    frame_highs_t next_high;
    logic holding;
    logic [SLOT_W-1:0] held;
    logic started;
  } stream_state_t;

  (* keep *) stream_state_t [NUM_STREAMS-1:0] stream_state;
  stream_state_t [1:0] pair_state;  // the request's stream and its neighbour, by the lowest bit
  logic [SLOT_W-1:0] w_next_low;
  window_view_t [1:0] pair_view;
  window_view_t picked_view;
  window_view_t opening_view;
  logic [SLOT_W-1:0] opening_start_seen;
  window_view_t w_view;
  logic [NUM_STREAMS-1:0] stream_open;
  logic w_pending;  // the request's stream has an open pending

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_state
    assign stream_state[s] = '{
            next: next_frame[s],
            next_high: {
              next_frame[s][FRAME_W-1:SLOT_W] - 1'b1,
              next_frame[s][FRAME_W-1:SLOT_W] + 1'b1,
              next_frame[s][FRAME_W-1:SLOT_W]
            },
            holding: window_start[s] != next_frame[s],
            held: next_frame[s][SLOT_W-1:0] - window_start[s][SLOT_W-1:0],
            started: started[s]
        };
    assign stream_open[s] = req_valid && (w_stream == stream_t'(s));
  end

  for (genvar half = 0; half < 2; half++) begin : g_pair
    assign pair_state[half] = stream_state[{w_stream[STREAM_W-1:1], 1'(half)}];
    assign pair_view[half] = window_view(
        w_frame,
        pair_state[half].next,
        pair_state[half].next_high,
        pair_state[half].holding,
        pair_state[half].held,
        pair_state[half].started
    );
  end

  assign w_next_low = pair_state[w_stream[0]].next[SLOT_W-1:0];
  assign picked_view = pair_view[w_stream[0]];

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
  assign w_view = w_pending ? opening_view : picked_view;

  assign w_open_mask = w_view.open_mask;
  assign w_skipped = w_view.skip;

  // WINDOW ANSWER
  // The status is encoded and the deadline of a frame that the request opens is picked after
  // the register, because the view comes late and would steer the whole 32-bit context read.
  logic  resp_old;
  logic  resp_ahead;
  logic  resp_closed;
  logic  resp_fresh;
  time_t resp_held_deadline;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
      resp_old <= 1'b0;
      resp_ahead <= 1'b0;
      resp_closed <= 1'b0;
      resp_fresh <= 1'b0;
      resp_held_deadline <= '0;
    end else begin
      resp_valid <= req_valid;
      resp_old <= w_view.old;
      resp_ahead <= w_view.ahead;
      resp_closed <= w_view.held && !ctx_open[w_context] && !w_opening;
      resp_fresh <= w_view.fresh;
      resp_held_deadline <= w_opening ? opening_deadline : ctx_deadline[w_context];
    end
  end

  assign resp_deadline = resp_fresh ? opening_deadline : resp_held_deadline;

  always_comb begin
    if (resp_old) begin
      resp_status = WINDOW_OLD;
    end else if (resp_ahead) begin
      resp_status = WINDOW_AHEAD;
    end else if (resp_closed) begin
      resp_status = WINDOW_CLOSED;
    end else begin
      resp_status = WINDOW_OK;
    end
  end

  // SEQUENCE NUMBERS
  // The stream's sequence number is read in the answer cycle through the registered one-hot
  // stream of the request. It then holds an open written in the request cycle, so no pending open
  // enters, and the pick and the adds stay off the late request frame. The pick is zero without a
  // request. The low bits of the next frame are those of its sequence number.
  frame_seq_t opening_next_seq;  // of the stream's next frame, before this open
  logic [SEQ_HIGH_W-1:0] opening_next_seq_high;
  logic [SEQ_HIGH_W-1:0] opening_next_seq_up;
  logic [SLOT_W-1:0] opening_next_seq_low;
  logic [SLOT_W-1:0] opening_ahead;  // low bits of request frame - next frame
  logic [SLOT_W:0] resp_offset;  // request frame - next frame, -4 to -1 for a held frame

  always_comb begin
    opening_next_seq = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      opening_next_seq = opening_next_seq | (stream_requested[s] ? seq_next[s] : '0);
    end
  end

  assign opening_next_seq_high = opening_next_seq[FRAME_SEQ_W-1:SLOT_W];
  assign opening_next_seq_up = opening_next_seq_high + 1'b1;
  assign opening_next_seq_low = opening_next_seq[SLOT_W-1:0];
  assign opening_ahead = opening_frame[SLOT_W-1:0] - opening_next_seq_low;

  // Frames from the next one on take consecutive numbers, so a slot below the next frame's slot
  // belongs to the following group of four
  for (genvar slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin : g_slot_seq
    if (slot == CONTEXTS_PER_STREAM - 1) begin : g_last
      assign opening_seq_high[slot] = opening_next_seq_high;
    end else begin : g_below
      assign opening_seq_high[slot] =
          (SLOT_W'(slot) < opening_next_seq_low) ? opening_next_seq_up : opening_next_seq_high;
    end
  end

  assign opening_seq = {opening_seq_high[opening_frame[SLOT_W-1:0]], opening_frame[SLOT_W-1:0]};
  assign resp_offset = {!resp_fresh, opening_ahead};
  assign resp_seq = opening_next_seq
      + {{(FRAME_SEQ_W - SLOT_W - 1) {resp_offset[SLOT_W]}}, resp_offset};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_requested <= '0;
      opening_stream <= '0;
      opening_frame <= '0;
      opening_frame_next <= '0;
      opening_next_high <= '0;
      opening_next_low <= '0;
      opening_mask <= '0;
      opening_holding <= 1'b0;
      opening_restart <= 1'b0;
      opening_part <= '0;
      opening_part_carry <= '0;
    end else begin
      stream_requested <= stream_open;
      opening_stream <= w_stream;
      opening_frame <= w_frame;
      opening_frame_next <= w_next;
      opening_next_high <= w_next_high;
      opening_mask <= req_valid ? w_open_mask : '0;
      opening_holding <= w_view.holding;
      opening_restart <= w_view.restart;
      opening_next_low <= w_next_low;
      opening_part <= w_deadline_part;
      opening_part_carry <= w_deadline_part_carry;
    end
  end

  // The open deadline, now + BUDGET, is added in 4-bit parts with both sums of each upper part
  // registered, and the carries pick the parts after the register. The budget comes through the
  // late stream select, and synthesis joins the parts into one carry chain when the picks come
  // first. The carries into the parts are formed by a prefix tree over the registered carry outs,
  // because the answer's deadline goes on into the tracker's late-time subtract in its cycle.
  logic [DEADLINE_PARTS-1:0] carry_generate;  // carry out of parts 0 to p, carry in clear
  logic [DEADLINE_PARTS-1:0] carry_propagate;  // part p passes a carry in

  always_comb begin
    logic [DEADLINE_PARTS-1:0] generate_next;
    logic [DEADLINE_PARTS-1:0] propagate_next;

    carry_generate[0]  = opening_part[0][DEADLINE_PART_W];
    carry_propagate[0] = 1'b0;
    for (int part = 1; part < DEADLINE_PARTS; part++) begin
      carry_generate[part]  = opening_part[part][DEADLINE_PART_W];
      carry_propagate[part] = opening_part_carry[part][DEADLINE_PART_W];
    end
    for (int span = 1; span < DEADLINE_PARTS; span = span * 2) begin
      generate_next  = carry_generate;
      propagate_next = carry_propagate;
      for (int part = span; part < DEADLINE_PARTS; part++) begin
        generate_next[part]  = carry_generate[part] || (carry_propagate[part] && carry_generate[part-span]);
        propagate_next[part] = carry_propagate[part] && carry_propagate[part-span];
      end
      carry_generate  = generate_next;
      carry_propagate = propagate_next;
    end
  end

  always_comb begin
    opening_deadline[DEADLINE_PART_W-1:0] = opening_part[0][DEADLINE_PART_W-1:0];
    for (int part = 1; part < DEADLINE_PARTS; part++) begin
      opening_deadline[part*DEADLINE_PART_W+:DEADLINE_PART_W] =
          carry_generate[part-1] ? opening_part_carry[part][DEADLINE_PART_W-1:0]
                                 : opening_part[part][DEADLINE_PART_W-1:0];
    end
  end

endmodule
