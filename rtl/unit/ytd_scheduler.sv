// Scheduler: one decision per cycle, class by deficit round robin, least slack within the class.
module ytd_scheduler
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ytd_cfg_if.unit             cfg,
    ytd_head_if.scheduler       head,
    ytd_acc_status_if.scheduler acc_status,
    ytd_status_if.scheduler     status,
    ytd_commit_if.scheduler     commit,

    output count_vec_t events
);

  localparam int unsigned TREE_STAGES = STREAM_W;
  localparam int unsigned CARRY_STAGES = TREE_STAGES + 1;  // tree, then winner fetch
  localparam int unsigned DEFICIT_W = WEIGHT_W + 2;
  localparam int unsigned SURPLUS = 128;  // cells a positive deficit may hold above its quantum

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // HEADS LEAVING WITH THE COMMIT ON THE BUS
  logic [NUM_STREAMS-1:0] taken;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_taken
    assign taken[stream] = commit.valid && (commit.stream == stream_t'(stream));
  end

  // HEAD SNAPSHOT
  // Every decision and the drop scan read the heads from here, one cycle after the head file.
  logic [NUM_STREAMS-1:0] late_drop;
  logic [NUM_STREAMS-1:0] head_late;
  logic [NUM_STREAMS-1:0] head_closed;
  logic [NUM_STREAMS-1:0] snap_valid;
  logic [NUM_STREAMS-1:0] drop_flag;  // late under the drop policy, or frame closing
  logic [NUM_STREAMS-1:0] snap_late;
  logic [NUM_STREAMS-1:0] snap_late_drop;
  tag_t [NUM_STREAMS-1:0] snap_tag;
  model_t [NUM_STREAMS-1:0] snap_model;
  tile_cells_t [NUM_STREAMS-1:0] snap_cells;
  class_t [NUM_STREAMS-1:0] snap_class;
  logic [NUM_STREAMS-1:0][TIME_W-1:0] snap_remain;  // deadline - now

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head_state
    assign late_drop[stream]   = cfg.stream_cfg[stream].late_drop;
    assign head_late[stream]   = $signed(head.head[stream].late_time - cfg.now) < 0;
    assign head_closed[stream] = status.frame_closed[head.head[stream].frame_context];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_valid <= '0;
      drop_flag  <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        snap_valid[stream] <= head.head[stream].valid && !taken[stream];
        drop_flag[stream] <= head.head[stream].valid && !taken[stream]
            && (head_closed[stream] || (head_late[stream] && late_drop[stream]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      snap_late[stream] <= head_late[stream];
      snap_late_drop[stream] <= head_late[stream] && late_drop[stream];
      snap_tag[stream] <= head.head[stream].tag;
      snap_model[stream] <= head.head[stream].model;
      snap_cells[stream] <= head.head[stream].cells;
      snap_class[stream] <= head.head[stream].tile_class;
      snap_remain[stream] <= head.head[stream].deadline - cfg.now;
    end
  end

  // ACCELERATOR SELECT
  logic [NUM_ACCS-1:0] ready;
  logic [NUM_ACCS-1:0] busy;  // decision in the pipeline
  logic [NUM_ACCS-1:0] acc_enable;
  logic [ACC_W-1:0] pointer;
  logic select;
  acc_t select_acc;
  logic finish;
  acc_t finish_acc;

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_ready
    assign acc_enable[acc] = cfg.acc_cfg[acc].enable;
    assign ready[acc] = acc_enable[acc] && !acc_status.flushing[acc]
        && (acc_status.job_credits[acc] != '0) && acc_status.slot_free[acc]
        && acc_status.queue_room[acc] && !busy[acc];
  end

  always_comb begin
    select_acc = '0;
    for (int offset = NUM_ACCS - 1; offset >= 0; offset--) begin
      acc_t acc;
      acc = pointer + ACC_W'(offset);
      if (ready[acc]) begin
        select_acc = acc;
      end
    end
  end

  assign select = (ready != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
      busy <= '0;
    end else begin
      if (select) begin
        pointer <= select_acc + 1'b1;
        busy[select_acc] <= 1'b1;
      end
      if (finish) begin
        busy[finish_acc] <= 1'b0;
      end
    end
  end

  // CONFIGURATION READ
  // The estimate is selected by the head's model here, from the same head file cycle as the
  // snapshot, so that the slack stage holds a single subtraction.
  logic read_valid;
  acc_t read_acc;
  logic mark_valid;
  acc_t mark_acc;
  logic [NUM_MODELS-1:0] mark_affinity;
  logic [CELL_COUNT_W-1:0] mark_cells;
  estimate_t [NUM_STREAMS-1:0] mark_estimate;  // each head's model on the accelerator

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      mark_valid <= 1'b0;
    end else begin
      read_valid <= select;
      mark_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_acc <= select_acc;
    mark_acc <= read_acc;
    mark_affinity <= cfg.acc_cfg[read_acc].affinity;
    mark_cells <= cfg.acc_cfg[read_acc].cells;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      mark_estimate[stream] <= cfg.acc_cfg[read_acc].estimate[head.head[stream].model];
    end
  end

  // ELIGIBILITY AND SLACK
  logic leaf_stage_valid;
  acc_t leaf_stage_acc;
  logic [NUM_CLASSES-1:0][NUM_STREAMS-1:0] leaf_valid;
  logic [NUM_STREAMS-1:0][TIME_W-1:0] leaf_key;
  tag_t [NUM_STREAMS-1:0] leaf_tag;
  logic [NUM_STREAMS-1:0][TIME_W:0] slack_wide;
  logic [NUM_STREAMS-1:0][TIME_W-1:0] slack;

  // Only the low end can overflow, because the estimate is unsigned.
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_slack
    assign slack_wide[stream] = {snap_remain[stream][TIME_W-1], snap_remain[stream]}
        - (TIME_W + 1)'(mark_estimate[stream]);
    assign slack[stream] = (slack_wide[stream][TIME_W] != slack_wide[stream][TIME_W-1])
        ? {1'b1, {(TIME_W - 1) {1'b0}}} : slack_wide[stream][TIME_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_stage_valid <= 1'b0;
      leaf_valid <= '0;
    end else begin
      leaf_stage_valid <= mark_valid;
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
    leaf_stage_acc <= mark_acc;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      leaf_key[stream] <= slack[stream];
      leaf_tag[stream] <= snap_tag[stream];
    end
  end

  // CLASS MIN-TREES
  // Each tree also gives the runner-up, which a decision takes when an earlier decision still in
  // the pipeline took the winner.
  logic [NUM_CLASSES-1:0] winner_valid;
  stream_t [NUM_CLASSES-1:0] winner_stream;
  tag_t [NUM_CLASSES-1:0] winner_tag;
  logic [NUM_CLASSES-1:0] runner_valid;
  stream_t [NUM_CLASSES-1:0] runner_stream;
  tag_t [NUM_CLASSES-1:0] runner_tag;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_tree
    ytd_scheduler_min_tree u_tree (
        .clk          (clk),
        .rst_n        (rst_n),
        .leaf_valid   (leaf_valid[class_index]),
        .leaf_key     (leaf_key),
        .leaf_tag     (leaf_tag),
        .winner_valid (winner_valid[class_index]),
        .winner_stream(winner_stream[class_index]),
        .winner_tag   (winner_tag[class_index]),
        .runner_valid (runner_valid[class_index]),
        .runner_stream(runner_stream[class_index]),
        .runner_tag   (runner_tag[class_index])
    );
  end

  // decision and accelerator carried beside the trees and the winner fetch
  logic [CARRY_STAGES-1:0] carry_valid;
  acc_t [CARRY_STAGES-1:0] carry_acc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_valid <= '0;
    end else begin
      carry_valid <= {carry_valid[CARRY_STAGES-2:0], leaf_stage_valid};
    end
  end

  always_ff @(posedge clk) begin
    carry_acc <= {carry_acc[CARRY_STAGES-2:0], leaf_stage_acc};
  end

  // WINNER FETCH
  // The tile fields of both candidates of each class are read here, so the commit muxes
  // registers only.
  typedef struct packed {
    logic current;  // still at the head of its stream
    stream_t stream;
    tag_t tag;
    tile_cells_t cells;
    cell_t head_cell;
    logic late;
  } candidate_t;

  // Each candidate is checked against the head file of this cycle and the commit on the bus.
  logic [NUM_STREAMS-1:0] open_head;  // head valid, not taken and not to be dropped

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_open
    assign open_head[stream] = head.head[stream].valid && !taken[stream] && !drop_flag[stream];
  end

  logic [NUM_CLASSES-1:0] winner_open;
  logic [NUM_CLASSES-1:0] runner_open;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_open_class
    assign winner_open[class_index] = winner_valid[class_index]
        && open_head[winner_stream[class_index]]
        && (head.head[winner_stream[class_index]].tag == winner_tag[class_index]);
    assign runner_open[class_index] = runner_valid[class_index]
        && open_head[runner_stream[class_index]]
        && (head.head[runner_stream[class_index]].tag == runner_tag[class_index]);
  end

  logic [NUM_CLASSES-1:0] class_winner;
  candidate_t [NUM_CLASSES-1:0] class_first;
  candidate_t [NUM_CLASSES-1:0] class_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_winner <= '0;
      class_first  <= '0;
      class_second <= '0;
    end else begin
      class_winner <= winner_valid;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_first[class_index] <= '{
            current: winner_open[class_index],
            stream: winner_stream[class_index],
            tag: winner_tag[class_index],
            cells: head.head[winner_stream[class_index]].cells,
            head_cell: head.head[winner_stream[class_index]].head_cell,
            late: snap_late[winner_stream[class_index]]
        };
        class_second[class_index] <= '{
            current: runner_open[class_index],
            stream: runner_stream[class_index],
            tag: runner_tag[class_index],
            cells: head.head[runner_stream[class_index]].cells,
            head_cell: head.head[runner_stream[class_index]].head_cell,
            late: snap_late[runner_stream[class_index]]
        };
      end
    end
  end

  // QUEUED CLASSES
  // A stream keeps the class of its last head through a refill, so a backlogged class is not
  // seen as idle for the cycles in which its head is reloaded.
  class_t [NUM_STREAMS-1:0] stream_class;
  logic   [NUM_CLASSES-1:0] queued_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_class <= '0;
      queued_class <= '0;
    end else begin
      queued_class <= '0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (head.head[stream].valid) begin
          stream_class[stream] <= head.head[stream].tile_class;
        end
        if (head.queued[stream]) begin
          queued_class[head.head[stream].valid ? head.head[stream].tile_class
                                               : stream_class[stream]] <= 1'b1;
        end
      end
    end
  end

  // CLASS QUANTA
  // The sums of the quantum with itself and with the ceiling are held in registers, so each
  // deficit update adds at most three terms.
  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] quantum;
  logic [NUM_CLASSES-1:0][WEIGHT_W:0] quantum_twice;
  deficit_t [NUM_CLASSES-1:0] ceiling;  // quantum + SURPLUS
  logic [NUM_CLASSES-1:0][DEFICIT_W:0] ceiling_grown;  // ceiling + quantum

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quantum <= '0;
      quantum_twice <= '0;
      ceiling <= '0;
      ceiling_grown <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        quantum[class_index] <= cfg.class_cfg[class_index].weight;
        quantum_twice[class_index] <= {cfg.class_cfg[class_index].weight, 1'b0};
        ceiling[class_index] <= DEFICIT_W'(cfg.class_cfg[class_index].weight) + DEFICIT_W'(SURPLUS);
        ceiling_grown[class_index] <= (DEFICIT_W + 1)'({cfg.class_cfg[class_index].weight, 1'b0})
            + (DEFICIT_W + 1)'(SURPLUS);
      end
    end
  end

  // CLASS PICK
  // The deficit carries its two sign flags as state, so the round robin reads flops only and the
  // adders run beside it on the way to the next value.
  typedef logic signed [DEFICIT_W+1:0] wide_t;

  typedef struct packed {
    deficit_t value;
    logic positive;
    logic grown_positive;  // positive once the quantum is added
  } balance_t;

  function automatic balance_t balance(input wide_t value, input wide_t grown_value);
    balance = '{
        value: value[DEFICIT_W-1:0],
        positive: value > 0,
        grown_positive: grown_value > 0
    };
  endfunction

  logic check_valid;
  acc_t check_acc;
  deficit_t [NUM_CLASSES-1:0] deficit;
  logic [NUM_CLASSES-1:0] positive;
  logic [NUM_CLASSES-1:0] grown_positive;
  class_t last_class;
  logic [NUM_CLASSES-1:0] found;
  logic [NUM_CLASSES-1:0] backlog;
  balance_t [NUM_CLASSES-1:0] cleared;
  balance_t [NUM_CLASSES-1:0] keep;
  balance_t [NUM_CLASSES-1:0][1:0] keep_charged;  // by candidate, winner first
  balance_t [NUM_CLASSES-1:0] grown;
  balance_t [NUM_CLASSES-1:0][1:0] grown_charged;
  logic [NUM_CLASSES-1:0] candidates;
  logic [NUM_CLASSES-1:0] grow;
  logic adding;
  logic served_found;
  class_t served;
  class_t candidate;

  assign check_valid = carry_valid[CARRY_STAGES-1];
  assign check_acc = carry_acc[CARRY_STAGES-1];
  // A class whose winner and runner-up were both taken by earlier commits still counts as having an
  // eligible head, so the stale pair costs the turn and does not trigger the quantum additions.
  assign found = check_valid ? class_winner : '0;
  assign backlog = queued_class | found;

  // Next values
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      wide_t current;
      wide_t quantity;
      wide_t twice;
      wide_t limit;
      wide_t limit_grown;
      wide_t cells[2];
      logic above_surplus;
      logic above_ceiling;

      current = wide_t'(deficit[class_index]);
      quantity = wide_t'(quantum[class_index]);
      twice = wide_t'(quantum_twice[class_index]);
      limit = wide_t'(ceiling[class_index]);
      limit_grown = wide_t'(ceiling_grown[class_index]);
      cells[0] = wide_t'(class_first[class_index].cells);
      cells[1] = wide_t'(class_second[class_index].cells);
      above_surplus = current > wide_t'(SURPLUS);
      above_ceiling = current > limit;

      cleared[class_index] = positive[class_index] ? balance('0, quantity) :
          balance(current, current + quantity);
      keep[class_index] = above_ceiling ? balance(limit, limit_grown) :
          balance(current, current + quantity);
      grown[class_index] = above_surplus ? balance(limit, limit_grown) :
          balance(current + quantity, current + twice);
      for (int pick = 0; pick < 2; pick++) begin
        keep_charged[class_index][pick] = above_ceiling ?
            balance(limit - cells[pick], limit_grown - cells[pick]) :
            balance(current - cells[pick], current - cells[pick] + quantity);
        grown_charged[class_index][pick] = above_surplus ?
            balance(limit - cells[pick], limit_grown - cells[pick]) :
            balance(current + quantity - cells[pick], current + twice - cells[pick]);
      end
    end
  end

  // Round robin after the class served last
  always_comb begin
    adding = check_valid && ((found & positive) == '0);
    grow = adding ? backlog : '0;
    candidates = adding ? (found & grown_positive) : (found & positive);

    served_found = 1'b0;
    served = '0;
    for (int offset = NUM_CLASSES; offset >= 1; offset--) begin
      candidate = last_class + class_t'(offset);
      if (candidates[candidate]) begin
        served_found = 1'b1;
        served = candidate;
      end
    end
  end

  // DROP SCAN
  // Streams after the last drop are scanned first, so no stream holds the drop path.
  logic [NUM_STREAMS-1:0] drop_after;  // streams above the last one dropped
  logic [NUM_STREAMS-1:0] drop_upper;
  logic drop_any;
  stream_t drop_first;
  stream_t drop_first_upper;
  logic drop_pick_valid;
  stream_t drop_pick_stream;
  logic drop_late;
  logic drop_go;

  assign drop_upper = drop_flag & drop_after;
  assign drop_any   = drop_flag != '0;

  always_comb begin
    drop_first = '0;
    drop_first_upper = '0;
    for (int stream = NUM_STREAMS - 1; stream >= 0; stream--) begin
      if (drop_flag[stream]) begin
        drop_first = stream_t'(stream);
      end
      if (drop_upper[stream]) begin
        drop_first_upper = stream_t'(stream);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_pick_valid <= 1'b0;
    end else begin
      drop_pick_valid <= drop_any;
    end
  end

  always_ff @(posedge clk) begin
    drop_pick_stream <= (drop_upper != '0) ? drop_first_upper : drop_first;
  end

  // The picked stream is checked against the snapshot of this cycle, and the head must still hold
  // the tile that the snapshot flagged. The reclaim queue may fill with the drop on the bus, so
  // drops go out one cycle apart.
  assign drop_late = snap_late_drop[drop_pick_stream];
  assign drop_go = drop_pick_valid && drop_flag[drop_pick_stream]
      && head.head[drop_pick_stream].valid
      && (head.head[drop_pick_stream].tag == snap_tag[drop_pick_stream])
      && !taken[drop_pick_stream] && head.drop_room && !(commit.valid && commit.drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_after <= '0;
    end else if (drop_go) begin
      drop_after <= {NUM_STREAMS{1'b1}} << drop_pick_stream << 1;
    end
  end

  // COMMIT
  logic acc_usable;
  logic [NUM_CLASSES-1:0] first_usable;
  logic [NUM_CLASSES-1:0] second_usable;
  logic [NUM_CLASSES-1:0] use_second;
  candidate_t [NUM_CLASSES-1:0] class_pick;
  logic [NUM_CLASSES-1:0] class_usable;
  logic dispatch;

  assign acc_usable = (acc_status.job_credits[check_acc] != '0) && acc_status.slot_free[check_acc]
      && !acc_status.flushing[check_acc] && acc_enable[check_acc]
      && acc_status.queue_room[check_acc];

  // A head that held its tag at the winner fetch holds it here unless the commit on the bus takes
  // it, because the head file changes a valid head only at a dequeue. So only that commit and the
  // drop flags are checked again, which keeps the head file mux off the deficit path.
  // The runner-up is taken only when the winner is gone, and the chosen one must fit the credits.
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_usable
    assign first_usable[class_index] = class_first[class_index].current
        && !(commit.valid && (commit.stream == class_first[class_index].stream))
        && !drop_flag[class_first[class_index].stream];
    assign second_usable[class_index] = class_second[class_index].current
        && !(commit.valid && (commit.stream == class_second[class_index].stream))
        && !drop_flag[class_second[class_index].stream];
    assign use_second[class_index] = !first_usable[class_index] && second_usable[class_index];
    assign class_pick[class_index] = use_second[class_index] ? class_second[class_index]
        : class_first[class_index];
    assign class_usable[class_index] = (first_usable[class_index] || second_usable[class_index])
        && (CELL_COUNT_W'(class_pick[class_index].cells) <= acc_status.cell_credits[check_acc]);
  end

  assign dispatch = served_found && class_usable[served] && acc_usable && !drop_go;

  assign finish = check_valid;
  assign finish_acc = check_acc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit.valid <= 1'b0;
      commit.drop  <= 1'b0;
    end else begin
      commit.valid <= drop_go || dispatch;
      commit.drop  <= drop_go;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_go) begin
      commit.late <= snap_late[drop_pick_stream];
      commit.acc <= check_acc;
      commit.stream <= drop_pick_stream;
      commit.tag <= snap_tag[drop_pick_stream];
      commit.head_cell <= head.head[drop_pick_stream].head_cell;
      commit.cells <= head.head[drop_pick_stream].cells;
      commit.tile_class <= head.head[drop_pick_stream].tile_class;
    end else begin
      commit.late <= class_pick[served].late;
      commit.acc <= check_acc;
      commit.stream <= class_pick[served].stream;
      commit.tag <= class_pick[served].tag;
      commit.head_cell <= class_pick[served].head_cell;
      commit.cells <= class_pick[served].cells;
      commit.tile_class <= served;
    end
  end

  // DEFICITS
  // Every decision without an eligible class of positive deficit adds the quanta, also one that
  // finds no eligible head or then fails its re-validation. Small quanta would otherwise
  // recover only on the turns of the few accelerators that can take the class.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit <= '0;
      positive <= '0;
      grown_positive <= '0;
      last_class <= class_t'(NUM_CLASSES - 1);
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        balance_t next;
        if (!backlog[class_index]) begin
          next = cleared[class_index];
        end else if (dispatch && (served == class_t'(class_index))) begin
          next = grow[class_index] ? grown_charged[class_index][use_second[class_index]]
              : keep_charged[class_index][use_second[class_index]];
        end else begin
          next = grow[class_index] ? grown[class_index] : keep[class_index];
        end
        deficit[class_index] <= next.value;
        positive[class_index] <= next.positive;
        grown_positive[class_index] <= next.grown_positive;
      end
      if (dispatch) begin
        last_class <= served;
      end
    end
  end

  // EVENTS
  logic commit_late_drop;

  always_ff @(posedge clk) begin
    commit_late_drop <= drop_late;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      if (commit.valid && commit.drop) begin
        events[CNT_LATE_DROP] <= COUNT_STEP_W'(commit_late_drop);
      end else if (commit.valid) begin
        events[CNT_DISPATCH_TILES+32'(commit.tile_class)] <= COUNT_STEP_W'(1);
        events[CNT_DISPATCH_CELLS+32'(commit.tile_class)] <= COUNT_STEP_W'(commit.cells);
        events[CNT_ACC_TILES+32'(commit.acc)] <= COUNT_STEP_W'(1);
        events[CNT_LATE_DISPATCH] <= COUNT_STEP_W'(commit.late);
      end
    end
  end

  // The slack comes from the deadline alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_STREAMS-1:0][TIME_W-1:0] unused_admit_time;
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_unused
    assign unused_admit_time[stream] = head.head[stream].admit_time;
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
