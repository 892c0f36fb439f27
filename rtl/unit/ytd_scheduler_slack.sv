// Scheduler head snapshot, eligibility and slack, ahead of the class min-trees.
module ytd_scheduler_slack
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input time_t                         now_reset,     // reset value of the time base
    input head_t      [ NUM_STREAMS-1:0] head,
    input frame_seq_t [ NUM_STREAMS-1:0] window_seq,    // sequence number of the oldest frame held
    input logic       [NUM_CONTEXTS-1:0] frame_closed,
    input logic       [ NUM_STREAMS-1:0] late_drop,
    input logic       [ NUM_STREAMS-1:0] taken,         // head leaving with the commit on the bus

    input logic                         mark_valid,
    input logic      [  NUM_MODELS-1:0] mark_affinity,
    input logic      [CELL_COUNT_W-1:0] mark_cells,
    input estimate_t [ NUM_STREAMS-1:0] mark_estimate,

    output logic [NUM_STREAMS-1:0] drop_flag,  // late under the drop policy, or frame closing
    output logic [NUM_STREAMS-1:0] snap_late,
    output logic [NUM_STREAMS-1:0] snap_late_drop,
    output tag_t [NUM_STREAMS-1:0] snap_tag,

    output logic        [NUM_CLASSES-1:0][NUM_STREAMS-1:0] leaf_valid,
    output logic        [NUM_STREAMS-1:0]                  leaf_saturated,
    output logic        [NUM_STREAMS-1:0][     TIME_W-1:0] leaf_key,
    output tag_t        [NUM_STREAMS-1:0]                  leaf_tag,
    output tile_cells_t [NUM_STREAMS-1:0]                  leaf_cells
);

  // HEAD SNAPSHOT
  // Every decision and the drop scan read the heads from here, one cycle after the head file.
  logic [NUM_STREAMS-1:0] head_late;
  logic [NUM_STREAMS-1:0] head_closed;
  logic [NUM_STREAMS-1:0] snap_valid;
  model_t [NUM_STREAMS-1:0] snap_model;
  tile_cells_t [NUM_STREAMS-1:0] snap_cells;
  class_t [NUM_STREAMS-1:0] snap_class;
  localparam int unsigned REMAIN_HALF_W = TIME_W / 2;

  // deadline - now in halves, the upper one for both borrows of the lower
  logic [NUM_STREAMS-1:0][REMAIN_HALF_W:0] snap_remain_low;  // with its borrow
  logic [NUM_STREAMS-1:0][REMAIN_HALF_W-1:0] snap_remain_high;
  logic [NUM_STREAMS-1:0][REMAIN_HALF_W-1:0] snap_remain_high_less;  // less one

  // Local time
  // The unit counts the time itself, from the time base's reset value, so the count equals now in
  // every cycle and the subtractions below start at a flop. The count is held twice, one copy for
  // the incrementer and one for the subtractions, so that neither load slows the other. It is
  // split in halves like the subtractions, with the carry into the upper half registered a cycle
  // ahead. A copy loaded from now in every cycle left 79.4 ps to spare in the unit run, and a
  // single counted copy 32.7 ps.
  // The reset value comes in on its own port and not from now, because now shows its reset value
  // only from the second reset cycle on and rst_n may be low for a single cycle.
  time_t time_count;
  (* keep *) time_t time_now;
  time_t time_next;
  logic time_carry;  // lower half all ones

  assign time_next = {
    time_count[TIME_W-1:REMAIN_HALF_W] + REMAIN_HALF_W'(time_carry),
    time_count[REMAIN_HALF_W-1:0] + 1'b1
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_count <= now_reset;
      time_now   <= now_reset;
      time_carry <= now_reset[REMAIN_HALF_W-1:0] == '1;
    end else begin
      time_count <= time_next;
      time_now   <= time_next;
      time_carry <= time_count[REMAIN_HALF_W-1:0] == {{(REMAIN_HALF_W - 1) {1'b1}}, 1'b0};
    end
  end

  // Late and closed heads
  // A head's frame is closed when its context is not open, or when its sequence number lies
  // outside the stream's window. The window test keeps a head closed once its frame has
  // returned, also after its context has been opened again for a later frame of any number.
  localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM);
  localparam int unsigned SEQ_HIGH_W = FRAME_SEQ_W - SLOT_W;

  // The sequence number is in the window when seq - start, modulo 2^32, is below the window
  // size. The high parts must then be equal, or one above when the low part wraps. Bit i of
  // start + 1 is start[i] flipped by the carry into it, and with every bit below matching, that
  // carry is the bit below's own flip and start bit, so the compare needs no carry chain. With
  // the 32-bit subtraction in its place the unit missed the clock by 200.3 ps.
  function automatic logic in_window(frame_seq_t seq, frame_seq_t start);
    logic [SEQ_HIGH_W-1:0] start_high;
    logic [SEQ_HIGH_W-1:0] flip;
    logic [SEQ_HIGH_W-1:0] step_match;  // bit of start_high + 1 matched, given the bits below
    start_high = start[FRAME_SEQ_W-1:SLOT_W];
    flip = seq[FRAME_SEQ_W-1:SLOT_W] ^ start_high;
    step_match[0] = flip[0];
    for (int bit_index = 1; bit_index < SEQ_HIGH_W; bit_index++) begin
      step_match[bit_index] = flip[bit_index] == (flip[bit_index-1] && start_high[bit_index-1]);
    end
    return (seq[SLOT_W-1:0] >= start[SLOT_W-1:0]) ? (flip == '0) : (step_match == '1);
  endfunction

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head_state
    time_t late_difference;
    logic [CONTEXTS_PER_STREAM-1:0] stream_closed;

    assign late_difference = head[stream].late_time - time_now;
    assign head_late[stream] = late_difference[TIME_W-1];

    assign stream_closed = frame_closed[stream*CONTEXTS_PER_STREAM+:CONTEXTS_PER_STREAM];
    assign head_closed[stream] = stream_closed[head[stream].frame_seq[SLOT_W-1:0]]
        || !in_window(head[stream].frame_seq, window_seq[stream]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_valid <= '0;
      drop_flag  <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        snap_valid[stream] <= head[stream].valid && !taken[stream];
        drop_flag[stream] <= head[stream].valid && !taken[stream]
            && (head_closed[stream] || (head_late[stream] && late_drop[stream]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      snap_late[stream] <= head_late[stream];
      snap_late_drop[stream] <= head_late[stream] && late_drop[stream];
      snap_tag[stream] <= head[stream].tag;
      snap_model[stream] <= head[stream].model;
      snap_cells[stream] <= head[stream].cells;
      snap_class[stream] <= head[stream].tile_class;
      snap_remain_low[stream] <= {1'b0, head[stream].deadline[REMAIN_HALF_W-1:0]}
          - {1'b0, time_now[REMAIN_HALF_W-1:0]};
      snap_remain_high[stream] <= head[stream].deadline[TIME_W-1:REMAIN_HALF_W]
          - time_now[TIME_W-1:REMAIN_HALF_W];
      snap_remain_high_less[stream] <= head[stream].deadline[TIME_W-1:REMAIN_HALF_W]
          + ~time_now[TIME_W-1:REMAIN_HALF_W];
    end
  end

  // ELIGIBILITY AND SLACK
  // The estimate is subtracted in three parts, the middle and top parts for both borrows, and the
  // borrows then pick the parts. The parts are kept whole, so the stage holds a 12-bit chain by
  // construction. Without the keep the unit missed the clock by 110.6 ps.
  localparam int unsigned PART_W = ESTIMATE_W / 2;
  localparam int unsigned TOP_W = TIME_W - ESTIMATE_W;

  typedef struct packed {
    logic [PART_W:0] low;  // with its borrow
    logic [PART_W:0] middle;
    logic [PART_W:0] middle_less;  // less one
    logic [TOP_W-1:0] top;
    logic [TOP_W-1:0] top_less;
  } slack_parts_t;

  (* keep *) slack_parts_t [NUM_STREAMS-1:0] slack_parts;
  logic [NUM_STREAMS-1:0] saturated;
  logic [NUM_STREAMS-1:0][TIME_W-1:0] slack;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_slack
    logic [TIME_W-1:0] remain;
    estimate_t estimate;

    assign remain = {
      snap_remain_low[stream][REMAIN_HALF_W]
            ? snap_remain_high_less[stream] : snap_remain_high[stream],
      snap_remain_low[stream][REMAIN_HALF_W-1:0]
    };
    assign estimate = mark_estimate[stream];
    assign slack_parts[stream] = '{
            low: {1'b0, remain[PART_W-1:0]} - {1'b0, estimate[PART_W-1:0]},
            middle: {1'b0, remain[ESTIMATE_W-1:PART_W]} - {1'b0, estimate[ESTIMATE_W-1:PART_W]},
            middle_less: {
            1'b0
            ,
            remain[ESTIMATE_W-1:PART_W]
            } + {
            1'b1
            ,
            ~estimate[ESTIMATE_W-1:PART_W]
            },
            top: remain[TIME_W-1:ESTIMATE_W],
            top_less: remain[TIME_W-1:ESTIMATE_W] - 1'b1
        };
  end

  // Only the low end can overflow, because the estimate is unsigned
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_join
    slack_parts_t parts;
    logic middle_borrow;

    assign parts = slack_parts[stream];
    assign middle_borrow = parts.low[PART_W] ? parts.middle_less[PART_W] : parts.middle[PART_W];
    assign saturated[stream] = middle_borrow && (parts.top == {1'b1, {(TOP_W - 1) {1'b0}}});
    assign slack[stream] = {
      middle_borrow ? parts.top_less : parts.top,
      parts.low[PART_W] ? parts.middle_less[PART_W-1:0] : parts.middle[PART_W-1:0],
      parts.low[PART_W-1:0]
    };
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_valid <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          leaf_valid[class_index][stream] <= mark_valid && snap_valid[stream] && !drop_flag[stream]
              && mark_affinity[snap_model[stream]]
              && (CELL_COUNT_W'(snap_cells[stream]) <= mark_cells)
              && (snap_class[stream] == class_t'(class_index));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      leaf_saturated[stream] <= saturated[stream];
      leaf_key[stream] <= slack[stream];
      leaf_tag[stream] <= snap_tag[stream];
      leaf_cells[stream] <= snap_cells[stream];
    end
  end

endmodule
