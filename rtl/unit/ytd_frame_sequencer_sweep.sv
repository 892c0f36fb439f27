// Deadline and release sweep of the frame sequencer, one context a cycle.
module ytd_frame_sequencer_sweep
  import ytd_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM)
) (
    input logic clk,
    input logic rst_n,

    input time_t                         now,
    input stream_cfg_t [NUM_STREAMS-1:0] stream_cfg,

    // CONTEXT AND STREAM STATE
    input frame_t [NUM_CONTEXTS-1:0] ctx_frame,
    input time_t [NUM_CONTEXTS-1:0] ctx_deadline,
    input logic [NUM_CONTEXTS-1:0][RING_IDX_W-1:0] ctx_record_index,
    input logic [NUM_CONTEXTS-1:0] ctx_recorded,  // record written, waiting for the ring
    input frame_t [NUM_STREAMS-1:0] window_start,
    input logic opening,
    input stream_t opening_stream,
    input logic [CONTEXTS_PER_STREAM-1:0] opening_mask,

    // ACTIONS ON THE CONTEXT OF s3_here
    output logic                       sweep_late,     // close if still open
    output logic                       sweep_passed,   // free if recorded
    output logic                       sweep_release,
    output stream_t                    s3_stream,
    output logic    [NUM_CONTEXTS-1:0] s3_here         // s3_context, one-hot
);

  localparam int unsigned TIME_LOW_W = TIME_W / 2;
  localparam int unsigned TIME_HIGH_W = TIME_W - TIME_LOW_W;

  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  // DEADLINE AND RELEASE SWEEP
  context_t                    sweep_pointer;
  logic                        s1_valid;
  context_t                    s1_context;
  frame_t                      s1_frame;
  time_t                       s1_deadline;
  time_t                       s1_grace;
  ring_idx_t                   s1_record_index;
  ring_idx_t                   s1_ring_read;
  logic                        s2_valid;
  context_t                    s2_context;
  frame_t                      s2_frame;
  /* verilator lint_off UNUSEDSIGNAL */  // only the borrow of the low half goes on
  logic      [ TIME_LOW_W+1:0] s1_low_left;  // low half of now - deadline - grace
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [            1:0] s2_borrow;  // from the low half, 0, -1 or -2
  logic      [TIME_HIGH_W-1:0] s2_now_high;
  logic      [TIME_HIGH_W-1:0] s2_deadline_high;
  logic      [TIME_HIGH_W-1:0] s2_grace_high;
  logic                        s2_passed;
  logic                        s3_valid;
  context_t                    s3_context;
  frame_t                      s3_frame;
  logic                        s3_frame_same;
  logic                        s2_open;
  logic                        s0_open;
  logic                        s1_open;
  logic                        s1_stale;  // context opened since the sweep read it
  logic                        s2_stale;
  logic                        s3_late;
  logic                        s3_passed;
  ring_idx_t                   s1_ring_distance;
  logic      [TIME_HIGH_W-1:0] s2_high_left;
  stream_t                     s2_stream;
  logic                        s3_window_match;

  assign s1_ring_distance = s1_ring_read - s1_record_index;

  // The frame is late once now has reached deadline + grace. The difference is taken in two
  // halves with the borrow registered between them, and now is sampled one cycle earlier than
  // the compare used to be, which can delay a close by one cycle.
  assign s1_low_left = (TIME_LOW_W + 2)'(now[TIME_LOW_W-1:0])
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
      s1_grace <= stream_cfg[sweep_pointer[CONTEXT_W-1:SLOT_W]].grace;
      s1_record_index <= ctx_record_index[sweep_pointer];
      s1_ring_read <= stream_cfg[sweep_pointer[CONTEXT_W-1:SLOT_W]].ring_read;
      s1_stale <= s0_open;

      s2_valid <= s1_valid;
      s2_context <= s1_context;
      s2_frame <= s1_frame;
      s2_borrow <= s1_low_left[TIME_LOW_W+1:TIME_LOW_W];
      s2_now_high <= now[TIME_W-1:TIME_LOW_W];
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
  assign sweep_late = s3_valid && s3_late && s3_frame_same;
  assign sweep_passed = s3_valid && s3_passed && s3_frame_same && s3_window_match;
  assign sweep_release = sweep_passed && ctx_recorded[s3_context];

endmodule
