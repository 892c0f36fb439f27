// Assertions on the scheduler's commits and its pipeline.
module ytd_scheduler_checker
  import ytd_pkg::*;
#(
    parameter int unsigned CARRY_STAGES = 6,
    parameter int unsigned DEFICIT_W = WEIGHT_W + 2
) (
    input logic clk,
    input logic rst_n,

    // STATE SEEN BY THE DECISION
    input head_t [ NUM_STREAMS-1:0]                   head,
    input logic  [    NUM_ACCS-1:0][ JOB_COUNT_W-1:0] job_credits,
    input logic  [    NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits,
    input logic  [    NUM_ACCS-1:0]                   queue_room,
    input logic  [    NUM_ACCS-1:0]                   flushing,
    input logic  [    NUM_ACCS-1:0]                   flush_next,
    input logic  [    NUM_ACCS-1:0]                   slot_free,
    input logic  [    NUM_ACCS-1:0]                   acc_enable,
    input frame_seq_t [NUM_STREAMS-1:0]               window_seq,
    input logic  [NUM_CONTEXTS-1:0]                   frame_closed,
    input logic  [ NUM_STREAMS-1:0]                   late_drop,
    input time_t                                      now,
    input time_t                                      now_reset,
    input time_t                                      time_now,
    input logic                                       drop_room,
    input logic  [ NUM_STREAMS-1:0]                   snap_valid,
    input logic  [ NUM_STREAMS-1:0]                   drop_flag,

    // COMMIT
    input logic        commit_valid,
    input logic        commit_drop,
    input acc_t        commit_acc,
    input stream_t     commit_stream,
    input tag_t        commit_tag,
    input cell_t       commit_head_cell,
    input tile_cells_t commit_cells,
    input class_t      commit_class,

    // PIPELINE
    input logic                    read_valid,
    input acc_t                    read_acc,
    input logic                    mark_valid,
    input acc_t                    mark_acc,
    input logic                    leaf_stage_valid,
    input acc_t                    leaf_stage_acc,
    input logic [CARRY_STAGES-1:0] carry_valid,
    input acc_t [CARRY_STAGES-1:0] carry_acc,

    // COMMIT SOURCES AND CLASS DEFICITS
    input logic                                  dispatch,
    input logic                                  drop_go,
    input logic [NUM_CLASSES-1:0][DEFICIT_W-1:0] deficit,
    input logic [NUM_CLASSES-1:0][DEFICIT_W-1:0] deficit_copy,
    input logic [NUM_CLASSES-1:0][DEFICIT_W-1:0] ceiling,
    input logic [NUM_CLASSES-1:0][ WEIGHT_W-1:0] quantum,
    input logic [NUM_CLASSES-1:0]                positive,
    input logic [NUM_CLASSES-1:0]                grown_positive,

    // CLASS TREES
    input logic    [NUM_CLASSES-1:0] winner_valid,
    input stream_t [NUM_CLASSES-1:0] winner_stream,
    input logic    [NUM_CLASSES-1:0] runner_valid,
    input stream_t [NUM_CLASSES-1:0] runner_stream
);

  // STATE ONE CYCLE BEFORE THE COMMIT
  head_t [NUM_STREAMS-1:0] head_before;
  logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] job_credits_before;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits_before;
  logic [NUM_ACCS-1:0] usable_before;
  logic commit_before;
  stream_t stream_before;

  always_ff @(posedge clk) begin
    head_before <= head;
    job_credits_before <= job_credits;
    cell_credits_before <= cell_credits;
    usable_before <= acc_enable & ~flushing & ~flush_next & slot_free & queue_room;
    commit_before <= rst_n && commit_valid;
    stream_before <= commit_stream;
  end

  a_commit_matches_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> head_before[commit_stream].valid
      && head_before[commit_stream].tag == commit_tag
      && head_before[commit_stream].head_cell == commit_head_cell
      && head_before[commit_stream].cells == commit_cells
      && head_before[commit_stream].tile_class == commit_class)
  else $error("commit of stream %0d tag %0d does not match its head", commit_stream, commit_tag);

  a_commit_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_drop |-> job_credits_before[commit_acc] != '0
      && CELL_COUNT_W'(commit_cells) <= cell_credits_before[commit_acc])
  else $error("commit to accelerator %0d without credits", commit_acc);

  a_commit_usable :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_drop |-> usable_before[commit_acc])
  else $error("commit to accelerator %0d while it could not take a tile", commit_acc);

  a_no_repeat_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_before |-> commit_stream != stream_before);

  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(dispatch && drop_go))
  else $error("a drop and a dispatch committed in one cycle");

  a_drop_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && commit_drop |-> drop_room)
  else $error("drop of stream %0d committed without reclaim room", commit_stream);

  // DROP CAUSES
  // A head's cause is kept for the few cycles between the head file and the drop on the bus.
  localparam int unsigned CAUSE_DEPTH = 4;
  localparam int unsigned AGE_W = 5;
  localparam int unsigned DISPATCH_GRACE = 16;  // cycles a head due for a drop may still be sent

  logic [NUM_STREAMS-1:0] cause;

  // Frame of a head closed: its context is not open, or its sequence number lies outside the
  // window, modulo 2^32
  function automatic logic head_closed(int stream, frame_seq_t frame_seq);
    frame_seq_t offset;
    offset = frame_seq - window_seq[stream];
    return frame_closed[stream*CONTEXTS_PER_STREAM+int'(frame_seq[1:0])]
        || offset >= frame_seq_t'(CONTEXTS_PER_STREAM);
  endfunction
  logic [CAUSE_DEPTH-1:0][NUM_STREAMS-1:0] cause_history;
  logic [NUM_STREAMS-1:0] cause_recent;
  logic [NUM_STREAMS-1:0][AGE_W-1:0] cause_age;
  tag_t [NUM_STREAMS-1:0] cause_tag;

  always_comb begin
    cause_recent = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      cause[stream] = head[stream].valid && (head_closed(stream, head[stream].frame_seq)
          || (late_drop[stream] && ($signed(head[stream].late_time - now) < 0)));
    end
    for (int depth = 0; depth < CAUSE_DEPTH; depth++) begin
      cause_recent |= cause_history[depth];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause_history <= '0;
      cause_age <= '0;
    end else begin
      cause_history <= {cause_history[CAUSE_DEPTH-2:0], cause};
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (!cause[stream]) begin
          cause_age[stream] <= '0;
        end else if (cause_age[stream] != '0 && cause_tag[stream] == head[stream].tag) begin
          cause_age[stream] <= cause_age[stream] + AGE_W'(cause_age[stream] != '1);
        end else begin
          cause_age[stream] <= AGE_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      cause_tag[stream] <= head[stream].tag;
    end
  end

  a_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_drop |-> cause_recent[commit_stream])
  else $error("stream %0d dropped while neither late under its policy nor closed", commit_stream);

  a_no_dispatch_of_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_drop |-> 32'(cause_age[commit_stream]) <= DISPATCH_GRACE)
  else $error("stream %0d dispatched a head due for a drop", commit_stream);

  // HEADS READ OPEN
  // A head that the snapshot takes without a drop flag was inside its window, with its context
  // open, in the cycle it was read.
  frame_seq_t [NUM_STREAMS-1:0] offset_read;  // sequence number less the window's
  logic [NUM_STREAMS-1:0] context_open_read;

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      offset_read[stream] <= head[stream].frame_seq - window_seq[stream];
      context_open_read[stream] <=
          !frame_closed[stream*CONTEXTS_PER_STREAM+int'(head[stream].frame_seq[1:0])];
    end
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_read_open
    a_read_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        snap_valid[stream] && !drop_flag[stream]
        |-> offset_read[stream] < frame_seq_t'(CONTEXTS_PER_STREAM) && context_open_read[stream])
    else
      $error(
          "stream %0d head read open %0h after the window start, context open %0d", stream,
          offset_read[stream], context_open_read[stream]
      );
  end

  // DEFICIT BOUNDS
  // The ceiling follows a weight write one cycle late, when the deficit is pulled down to it.
  localparam int FLOOR = -(1 << TILE_CELLS_W);  // below any deficit less one tile

  logic [NUM_CLASSES-1:0][DEFICIT_W-1:0] ceiling_before;
  logic [NUM_CLASSES-1:0] above_ceiling;
  logic [NUM_CLASSES-1:0] below_floor;
  logic [NUM_CLASSES-1:0] sign_true;
  logic [NUM_CLASSES-1:0] grown_true;
  logic started;
  int charged_from;  // deficit of the committed class before its charge

  always_ff @(posedge clk) begin
    ceiling_before <= ceiling;
    started <= rst_n;
  end

  assign charged_from = int'($signed(deficit[commit_class])) + int'(commit_cells);

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      int value;
      value = int'($signed(deficit[class_index]));
      sign_true[class_index] = value > 0;
      grown_true[class_index] = value + int'(quantum[class_index]) > 0;
      above_ceiling[class_index] = value > int'($signed(ceiling_before[class_index]));
      below_floor[class_index] = value <= FLOOR;
    end
  end


  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    a_deficit_ceiling :
    assert property (@(posedge clk) disable iff (!rst_n) started |-> !above_ceiling[class_index])
    else $error("class %0d deficit above its ceiling", class_index);

    a_positive_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        started |-> positive[class_index] == sign_true[class_index])
    else $error("class %0d positive flag does not match its deficit", class_index);

    a_grown_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        started |-> grown_positive[class_index] == grown_true[class_index])
    else $error("class %0d flag after the quantum does not match its deficit", class_index);

    a_deficit_floor :
    assert property (@(posedge clk) disable iff (!rst_n) !below_floor[class_index])
    else $error("class %0d deficit below one tile", class_index);
  end

  // CHARGE ON A POSITIVE DEFICIT
  // The deficit is charged in the cycle before the commit is on the bus, so adding the cells back
  // gives the value after the quantum step.
  a_charge_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && commit_valid && !commit_drop |-> charged_from > 0)
  else
    $error(
        "class %0d charged from a deficit of %0d", $sampled(commit_class), $sampled(charged_from)
    );

  // The local time must track the time base, which counts up by one from reset
  a_time_copy :
  assert property (@(posedge clk) disable iff (!rst_n) time_now == now)
  else $error("local time %0h differs from now %0h", time_now, now);

  // Every reset cycle, a single one too, loads the reset value of the time base
  a_time_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !started |-> time_now == now_reset)
  else $error("local time %0h after reset, expected %0h", time_now, now_reset);

  a_deficit_copy :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> deficit_copy == deficit)
  else $error("deficit copy differs from the deficits");

  // ONE DECISION PER ACCELERATOR
  logic [NUM_ACCS-1:0][3:0] in_pipeline;

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      in_pipeline[acc] = 4'(read_valid && read_acc == acc_t'(acc))
          + 4'(mark_valid && mark_acc == acc_t'(acc))
          + 4'(leaf_stage_valid && leaf_stage_acc == acc_t'(acc));
      for (int stage = 0; stage < CARRY_STAGES; stage++) begin
        in_pipeline[acc] += 4'(carry_valid[stage] && carry_acc[stage] == acc_t'(acc));
      end
    end
  end

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc
    a_one_decision :
    assert property (@(posedge clk) disable iff (!rst_n) in_pipeline[acc] <= 4'd1);
  end

  // HEAD FILE, as the commit stage relies on it
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head_held
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && head[stream].valid && !(commit_valid && (commit_stream == stream_t'(stream)))
        |=> head[stream].valid && (head[stream].tag == $past(
        head[stream].tag
    )))
    else $error("stream %0d head changed without a commit", stream);
  end

  // RUNNER-UP
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_runner
    assert property (@(posedge clk) disable iff (!rst_n)
        runner_valid[class_index] |-> winner_valid[class_index]
        && (runner_stream[class_index] != winner_stream[class_index]))
    else $error("class %0d tree gives a runner-up without a distinct winner", class_index);
  end

  // FLUSH AND DISPATCH
  // A dispatch commits ten cycles after its turn, and the turn needs no flush or notice, so any
  // flush cycle less than ten cycles before the commit fell inside its decision.
  logic [NUM_ACCS-1:0][3:0] since_flush;  // cycles since the last flush or notice, up to 15

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_flush <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (flushing[acc] || flush_next[acc]) begin
          since_flush[acc] <= '0;
        end else if (since_flush[acc] != '1) begin
          since_flush[acc] <= since_flush[acc] + 1'b1;
        end
      end
    end
  end

  a_no_dispatch_across_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_drop |-> since_flush[commit_acc] >= 4'd10)
  else $error("dispatch to accelerator %0d decided across its flush", commit_acc);

endmodule
