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
  localparam int unsigned REMAIN_HALF_W = TIME_W / 2;

  // deadline - now in halves, the upper one for both borrows of the lower
  logic [NUM_STREAMS-1:0][REMAIN_HALF_W:0] snap_remain_low;  // with its borrow
  logic [NUM_STREAMS-1:0][REMAIN_HALF_W-1:0] snap_remain_high;
  logic [NUM_STREAMS-1:0][REMAIN_HALF_W-1:0] snap_remain_high_less;  // less one

  // Local time
  // The copy is loaded from the port one cycle ahead and equals cfg.now in every cycle, because the
  // time base counts up by one from reset. The subtractions below then start at a flop, and the
  // port drives one incrementer, split in halves like the subtractions.
  time_t time_now;
  (* keep *) logic time_carry;  // lower half all ones

  assign time_carry = &cfg.now[REMAIN_HALF_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_now <= cfg.now;
    end else begin
      time_now[REMAIN_HALF_W-1:0] <= cfg.now[REMAIN_HALF_W-1:0] + 1'b1;
      time_now[TIME_W-1:REMAIN_HALF_W] <= cfg.now[TIME_W-1:REMAIN_HALF_W] + time_carry;
    end
  end

  // Late test
  // The sign of late_time - now is found from four slices of a quarter each, every slice for both
  // borrows in, and the borrows then pick along the slices. The slices are kept whole so that
  // synthesis cannot fold them back into one 32-bit ripple chain.
  localparam int unsigned LATE_SLICES = 4;
  localparam int unsigned SLICE_W = TIME_W / LATE_SLICES;

  (* keep *) logic [NUM_STREAMS-1:0][LATE_SLICES-1:0] late_out;  // borrow or sign, no borrow in
  (* keep *) logic [NUM_STREAMS-1:0][LATE_SLICES-1:0] late_out_less;  // with a borrow in

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head_state
    for (genvar slice = 0; slice < LATE_SLICES; slice++) begin : g_slice
      logic [SLICE_W-1:0] late_part;
      logic [SLICE_W-1:0] now_part;
      logic [SLICE_W:0] difference;
      logic [SLICE_W:0] difference_less;

      assign late_part = head.head[stream].late_time[slice*SLICE_W+:SLICE_W];
      assign now_part = time_now[slice*SLICE_W+:SLICE_W];
      assign difference = {1'b0, late_part} - {1'b0, now_part};
      assign difference_less = {1'b0, late_part} + {1'b1, ~now_part};

      // the top slice gives the sign, the others their borrow
      if (slice == LATE_SLICES - 1) begin : g_sign
        assign late_out[stream][slice] = difference[SLICE_W-1];
        assign late_out_less[stream][slice] = difference_less[SLICE_W-1];
      end else begin : g_borrow
        assign late_out[stream][slice] = difference[SLICE_W];
        assign late_out_less[stream][slice] = difference_less[SLICE_W];
      end
    end

    always_comb begin
      logic borrow;
      borrow = 1'b0;
      for (int slice = 0; slice < LATE_SLICES; slice++) begin
        borrow = borrow ? late_out_less[stream][slice] : late_out[stream][slice];
      end
      head_late[stream] = borrow;
    end

    assign late_drop[stream] = cfg.stream_cfg[stream].late_drop;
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
      snap_remain_low[stream] <= {1'b0, head.head[stream].deadline[REMAIN_HALF_W-1:0]}
          - {1'b0, time_now[REMAIN_HALF_W-1:0]};
      snap_remain_high[stream] <= head.head[stream].deadline[TIME_W-1:REMAIN_HALF_W]
          - time_now[TIME_W-1:REMAIN_HALF_W];
      snap_remain_high_less[stream] <= head.head[stream].deadline[TIME_W-1:REMAIN_HALF_W]
          + ~time_now[TIME_W-1:REMAIN_HALF_W];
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

  logic [NUM_ACCS-1:0] turn_open;  // turn conditions other than a decision in the pipeline

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_ready
    assign acc_enable[acc] = cfg.acc_cfg[acc].enable;
    assign turn_open[acc] = acc_enable[acc] && !acc_status.flushing[acc]
        && (acc_status.job_credits[acc] != '0) && acc_status.slot_free[acc]
        && acc_status.queue_room[acc];
    assign ready[acc] = turn_open[acc] && !busy[acc];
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
  // The estimate is subtracted in three parts, the middle and top parts for both borrows, and the
  // borrows then pick the parts. Synthesis builds each sum for the clock it sees, which is relaxed
  // when another unit misses it, so the parts are kept whole and the stage holds a 12-bit chain by
  // construction.
  localparam int unsigned PART_W = ESTIMATE_W / 2;
  localparam int unsigned TOP_W = TIME_W - ESTIMATE_W;

  typedef struct packed {
    logic [PART_W:0] low;  // with its borrow
    logic [PART_W:0] middle;
    logic [PART_W:0] middle_less;  // less one
    logic [TOP_W-1:0] top;
    logic [TOP_W-1:0] top_less;
  } slack_parts_t;

  logic leaf_stage_valid;
  acc_t leaf_stage_acc;
  logic [NUM_CLASSES-1:0][NUM_STREAMS-1:0] leaf_valid;
  logic [NUM_STREAMS-1:0] leaf_saturated;
  logic [NUM_STREAMS-1:0][TIME_W-1:0] leaf_key;
  tag_t [NUM_STREAMS-1:0] leaf_tag;
  tile_cells_t [NUM_STREAMS-1:0] leaf_cells;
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
        middle_less: {1'b0, remain[ESTIMATE_W-1:PART_W]} + {1'b1, ~estimate[ESTIMATE_W-1:PART_W]},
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
      leaf_saturated[stream] <= saturated[stream];
      leaf_key[stream] <= slack[stream];
      leaf_tag[stream] <= snap_tag[stream];
      leaf_cells[stream] <= snap_cells[stream];
    end
  end

  // CLASS MIN-TREES
  // Each tree also gives the runner-up, which a decision takes when an earlier decision still in
  // the pipeline took the winner. The trees carry the stream number alone, which keeps the select
  // fan-out of every tree node small. The tags and cells of the leaves pass beside them in one
  // line shared by the classes. The roots look up the cells of their inputs, and the tags are
  // picked one-hot after the roots.
  logic [NUM_CLASSES-1:0] winner_valid;
  stream_t [NUM_CLASSES-1:0] winner_stream;
  tag_t [NUM_CLASSES-1:0] winner_tag;
  tile_cells_t [NUM_CLASSES-1:0] winner_cells;
  logic [NUM_CLASSES-1:0] runner_valid;
  stream_t [NUM_CLASSES-1:0] runner_stream;
  logic [NUM_CLASSES-1:0][NUM_STREAMS-1:0] winner_select;
  logic [NUM_CLASSES-1:0][NUM_STREAMS-1:0] runner_select;
  tag_t [NUM_CLASSES-1:0] runner_tag;
  tile_cells_t [NUM_CLASSES-1:0] runner_cells;
  tag_t [TREE_STAGES-1:0][NUM_STREAMS-1:0] tree_tag;
  tile_cells_t [TREE_STAGES-2:0][NUM_STREAMS-1:0] tree_cells;  // up to the root stage

  always_ff @(posedge clk) begin
    tree_tag[0] <= leaf_tag;
    tree_cells[0] <= leaf_cells;
    for (int stage = 1; stage < TREE_STAGES; stage++) begin
      tree_tag[stage] <= tree_tag[stage-1];
      if (stage < TREE_STAGES - 1) begin
        tree_cells[stage] <= tree_cells[stage-1];
      end
    end
  end

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_tree
    ytd_scheduler_min_tree u_tree (
        .clk           (clk),
        .rst_n         (rst_n),
        .leaf_valid    (leaf_valid[class_index]),
        .leaf_saturated(leaf_saturated),
        .leaf_key      (leaf_key),
        .winner_valid  (winner_valid[class_index]),
        .winner_stream (winner_stream[class_index]),
        .root_cells    (tree_cells[TREE_STAGES-2]),
        .winner_select (winner_select[class_index]),
        .winner_cells  (winner_cells[class_index]),
        .runner_valid  (runner_valid[class_index]),
        .runner_stream (runner_stream[class_index]),
        .runner_select (runner_select[class_index]),
        .runner_cells  (runner_cells[class_index])
    );
  end

  // one-hot tag picks
  always_comb begin
    winner_tag = '0;
    runner_tag = '0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (winner_select[class_index][stream]) begin
          winner_tag[class_index] |= tree_tag[TREE_STAGES-1][stream];
        end
        if (runner_select[class_index][stream]) begin
          runner_tag[class_index] |= tree_tag[TREE_STAGES-1][stream];
        end
      end
    end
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

  // CLASS QUANTA
  // The weights pass two registers. The charge terms of a decision are summed from the first in
  // the winner fetch and meet the deficits with the second, so both see the same weight.
  // The flags after the quantum are read by the next update, which adds the weight now in the first
  // register. They are formed from that next quantum, not from the one being added, because a
  // weight write would otherwise leave a flag stale for one decision.
  typedef logic signed [DEFICIT_W+1:0] wide_t;

  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] quantum_ahead;
  wide_t [NUM_CLASSES-1:0] ceiling_ahead;  // quantum + SURPLUS
  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] quantum;
  wide_t [NUM_CLASSES-1:0] quantum_less;  // quantum - 1
  wide_t [NUM_CLASSES-1:0] next_less;  // next quantum - 1
  wide_t [NUM_CLASSES-1:0] pair_less;  // quantum + next quantum - 1
  deficit_t [NUM_CLASSES-1:0] ceiling;
  logic [NUM_CLASSES-1:0] next_positive;  // next quantum above zero

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quantum_ahead <= '0;
      ceiling_ahead <= '0;
      quantum <= '0;
      quantum_less <= '1;
      next_less <= '1;
      pair_less <= '1;
      ceiling <= '0;
      next_positive <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        quantum_ahead[class_index] <= cfg.class_cfg[class_index].weight;
        ceiling_ahead[class_index] <= wide_t'(cfg.class_cfg[class_index].weight) + wide_t'(SURPLUS);
        quantum[class_index] <= quantum_ahead[class_index];
        quantum_less[class_index] <= wide_t'(quantum_ahead[class_index]) - wide_t'(1);
        next_less[class_index] <= wide_t'(cfg.class_cfg[class_index].weight) - wide_t'(1);
        pair_less[class_index] <= wide_t'(quantum_ahead[class_index])
            + wide_t'(cfg.class_cfg[class_index].weight) - wide_t'(1);
        ceiling[class_index] <= deficit_t'(ceiling_ahead[class_index]);
        next_positive[class_index] <= cfg.class_cfg[class_index].weight != '0;
      end
    end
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

  // CHARGE TERMS
  // Everything a dispatch adds to a deficit besides the deficit itself is summed here, from the
  // cells carried through the tree, so each sum in the deficit update has two terms. A term less
  // one gives the sign of "above zero" without a zero detect. The cells match the head file
  // whenever the candidate is still current, which is the only case in which they are used.
  typedef struct packed {
    wide_t cells;
    wide_t quantum_net;  // quantum - cells
    wide_t quantum_net_less;  // quantum - cells - 1
    wide_t next_net_less;  // next quantum - cells - 1
    wide_t pair_net_less;  // quantum + next quantum - cells - 1
    wide_t ceiling_net;  // ceiling - cells
    logic ceiling_net_positive;  // ceiling - cells > 0
    logic ceiling_grown_net_positive;  // ceiling + next quantum - cells > 0
  } charge_t;

  localparam int unsigned SPLIT_W = (DEFICIT_W + 2) / 2;

  // Carry-select sum, so each deficit sum holds a chain of half the width
  function automatic wide_t add_split(input wide_t left, input wide_t right, input logic carry);
    logic [SPLIT_W:0] low;
    logic [DEFICIT_W+1-SPLIT_W:0] high;
    logic [DEFICIT_W+1-SPLIT_W:0] high_carried;
    low = {1'b0, left[SPLIT_W-1:0]} + {1'b0, right[SPLIT_W-1:0]} + (SPLIT_W + 1)'(carry);
    high = left[DEFICIT_W+1:SPLIT_W] + right[DEFICIT_W+1:SPLIT_W];
    high_carried = left[DEFICIT_W+1:SPLIT_W] + right[DEFICIT_W+1:SPLIT_W] + 1'b1;
    add_split = {low[SPLIT_W] ? high_carried : high, low[SPLIT_W-1:0]};
  endfunction

  function automatic logic negative(input wide_t left, input wide_t right);
    negative = add_split(left, right, 1'b0)[DEFICIT_W+1];
  endfunction

  // The next quantum is the weight on the configuration bus in this cycle, so the terms with it
  // add three operands. Their sum and carry rows are formed first to keep one carry chain.
  function automatic wide_t add_three(input wide_t first, input wide_t second, input wide_t third);
    wide_t sum_row;
    wide_t carry_row;
    sum_row = first ^ second ^ third;
    carry_row = ((first & second) | (first & third) | (second & third)) << 1;
    add_three = add_split(sum_row, carry_row, 1'b0);
  endfunction

  function automatic charge_t charge(input tile_cells_t tile_cells, input wide_t quantity,
                                     input wide_t next_quantity, input wide_t limit);
    wide_t cells;
    wide_t inverse;  // -cells - 1
    cells = wide_t'({1'b0, tile_cells});
    inverse = ~cells;
    charge = '{
        cells: cells,
        quantum_net: add_split(quantity, inverse, 1'b1),
        quantum_net_less: add_split(quantity, inverse, 1'b0),
        next_net_less: add_split(next_quantity, inverse, 1'b0),
        pair_net_less: add_three(quantity, next_quantity, inverse),
        ceiling_net: add_split(limit, inverse, 1'b1),
        ceiling_net_positive: !negative(limit, inverse),
        ceiling_grown_net_positive: !add_three(limit, next_quantity, inverse)[DEFICIT_W+1]
    };
  endfunction

  charge_t [NUM_CLASSES-1:0][1:0] class_charge;  // by candidate, winner first

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      class_charge[class_index][0] <= charge(
          winner_cells[class_index], wide_t'(quantum_ahead[class_index]),
          wide_t'(cfg.class_cfg[class_index].weight), ceiling_ahead[class_index]);
      class_charge[class_index][1] <= charge(
          runner_cells[class_index], wide_t'(quantum_ahead[class_index]),
          wide_t'(cfg.class_cfg[class_index].weight), ceiling_ahead[class_index]);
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

  // CLASS PICK
  // The deficit carries its two sign flags as state, so the round robin reads flops only and the
  // adders run beside it on the way to the next value.
  typedef struct packed {
    deficit_t value;
    logic positive;
    logic grown_positive;  // positive once the quantum is added
  } balance_t;

  logic check_valid;
  acc_t check_acc;
  deficit_t [NUM_CLASSES-1:0] deficit;
  (* keep *) deficit_t [NUM_CLASSES-1:0] deficit_copy;  // for the sign sums only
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
  logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] passed;  // by class, the classes ahead of it in the turn
  logic [NUM_CLASSES-1:0] serve;  // one-hot of the class served
  class_t served;

  assign check_valid = carry_valid[CARRY_STAGES-1];
  assign check_acc = carry_acc[CARRY_STAGES-1];
  // A class whose winner and runner-up were both taken by earlier commits still counts as having an
  // eligible head, so the stale pair costs the turn and does not trigger the quantum additions.
  assign found = check_valid ? class_winner : '0;
  assign backlog = queued_class | found;

  // Candidate sums
  // Each sum is kept whole, so that synthesis does not fold the choice between the winner and the
  // runner-up into the operands of one adder, which would put the late candidate checks ahead of
  // the carry chain. The sums that give only a sign read a copy of the deficits, which keeps the
  // load on the deficit flops to the sums of the next value.
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] charged_sum;  // deficit - cells
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] charged_less_sum;  // deficit - cells - 1
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] added_charged_sum;  // deficit + quantum - cells
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] added_charged_less_sum;
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] next_charged_less_sum;  // deficit + next quantum - cells - 1
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] pair_charged_less_sum;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_sums
    for (genvar pick = 0; pick < 2; pick++) begin : g_pick
      wide_t current;
      wide_t current_copy;
      wide_t cells_inverse;  // -cells - 1

      assign current = wide_t'(deficit[class_index]);
      assign current_copy = wide_t'(deficit_copy[class_index]);
      assign cells_inverse = ~class_charge[class_index][pick].cells;
      assign charged_sum[class_index][pick] = add_split(current, cells_inverse, 1'b1);
      assign charged_less_sum[class_index][pick] = add_split(current_copy, cells_inverse, 1'b0);
      assign added_charged_sum[class_index][pick] =
          add_split(current, class_charge[class_index][pick].quantum_net, 1'b0);
      assign added_charged_less_sum[class_index][pick] =
          add_split(current_copy, class_charge[class_index][pick].quantum_net_less, 1'b0);
      assign next_charged_less_sum[class_index][pick] =
          add_split(current_copy, class_charge[class_index][pick].next_net_less, 1'b0);
      assign pair_charged_less_sum[class_index][pick] =
          add_split(current_copy, class_charge[class_index][pick].pair_net_less, 1'b0);
    end
  end

  // Next values
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      wide_t current;
      wide_t current_copy;
      wide_t limit;
      logic above_surplus;
      logic above_ceiling;
      logic current_positive;
      logic added_positive;  // current + quantum > 0
      logic next_added_positive;  // current + next quantum > 0
      balance_t bound;

      current = wide_t'(deficit[class_index]);
      current_copy = wide_t'(deficit_copy[class_index]);
      limit = wide_t'(ceiling[class_index]);
      above_surplus = current > wide_t'(SURPLUS);
      above_ceiling = add_split(limit, ~current, 1'b1) < 0;
      current_positive = current_copy > 0;
      added_positive = !negative(current_copy, quantum_less[class_index]);
      next_added_positive = !negative(current_copy, next_less[class_index]);
      bound = '{value: limit[DEFICIT_W-1:0], positive: 1'b1, grown_positive: 1'b1};

      cleared[class_index] = positive[class_index]
          ? '{value: '0, positive: 1'b0, grown_positive: next_positive[class_index]}
          : '{value: deficit[class_index], positive: 1'b0, grown_positive: next_added_positive};
      keep[class_index] = above_ceiling ? bound : '{
          value: deficit[class_index],
          positive: current_positive,
          grown_positive: next_added_positive
      };
      grown[class_index] = above_surplus ? bound : '{
          value: deficit_t'(add_split(current, wide_t'(quantum[class_index]), 1'b0)),
          positive: added_positive,
          grown_positive: !negative(current_copy, pair_less[class_index])
      };
      for (int pick = 0; pick < 2; pick++) begin
        balance_t ceiling_charged;
        ceiling_charged = '{
            value: class_charge[class_index][pick].ceiling_net[DEFICIT_W-1:0],
            positive: class_charge[class_index][pick].ceiling_net_positive,
            grown_positive: class_charge[class_index][pick].ceiling_grown_net_positive
        };
        keep_charged[class_index][pick] = above_ceiling ? ceiling_charged : '{
            value: deficit_t'(charged_sum[class_index][pick]),
            positive: !charged_less_sum[class_index][pick][DEFICIT_W+1],
            grown_positive: !next_charged_less_sum[class_index][pick][DEFICIT_W+1]
        };
        grown_charged[class_index][pick] = above_surplus ? ceiling_charged : '{
            value: deficit_t'(added_charged_sum[class_index][pick]),
            positive: !added_charged_less_sum[class_index][pick][DEFICIT_W+1],
            grown_positive: !pair_charged_less_sum[class_index][pick][DEFICIT_W+1]
        };
      end
    end
  end

  // Round robin after the class served last
  // The classes ahead of each class in the turn come from last_class alone, so a class is served
  // by a mask test on the candidates, and the deficit update needs no encoded class number.
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int other = 0; other < NUM_CLASSES; other++) begin
        passed[class_index][other] = class_t'(other - 32'(last_class) - 1)
            < class_t'(class_index - 32'(last_class) - 1);
      end
    end
  end

  always_comb begin
    adding = check_valid && ((found & positive) == '0);
    grow = adding ? backlog : '0;
    candidates = adding ? (found & grown_positive) : (found & positive);

    served = '0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      serve[class_index] = candidates[class_index] && ((passed[class_index] & candidates) == '0);
      if (serve[class_index]) begin
        served = class_t'(class_index);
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
  logic [NUM_STREAMS-1:0] drop_pick_mask;  // one-hot of the picked stream
  logic [NUM_STREAMS-1:0] drop_ready;  // flagged, same tile as in the snapshot, not taken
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
    drop_pick_mask <= NUM_STREAMS'(1) << ((drop_upper != '0) ? drop_first_upper : drop_first);
  end

  // The picked stream is checked against the snapshot of this cycle, and the head must still hold
  // the tile that the snapshot flagged. The reclaim queue may fill with the drop on the bus, so
  // drops go out one cycle apart. Every stream is checked and the one-hot pick selects, which keeps
  // the stream decode off the dispatch path.
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_drop_ready
    assign drop_ready[stream] = drop_flag[stream] && head.head[stream].valid
        && (head.head[stream].tag == snap_tag[stream]) && !taken[stream];
  end

  assign drop_late = snap_late_drop[drop_pick_stream];
  assign drop_go = drop_pick_valid && ((drop_pick_mask & drop_ready) != '0) && head.drop_room
      && !(commit.valid && commit.drop);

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
  logic [NUM_CLASSES-1:0] dispatch_class;
  logic [CELL_COUNT_W-1:0] check_credits;

  // The cell credits are taken one cycle ahead, so the compare runs beside the candidate checks.
  // The accelerator has no other decision in flight, so only a credit return or a flush changes
  // them in that cycle. A return only adds, and a flush blocks the dispatch at the check.
  // The accelerator is also held one-hot, so the turn conditions of the check stage are picked by
  // an AND-OR and the accelerator number does not fan out into the dispatch path.
  logic [NUM_ACCS-1:0] check_select;

  always_ff @(posedge clk) begin
    check_credits <= acc_status.cell_credits[carry_acc[CARRY_STAGES-2]];
    check_select <= NUM_ACCS'(1) << carry_acc[CARRY_STAGES-2];
  end

  assign acc_usable = (check_select & turn_open) != '0;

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
    assign class_usable[class_index] = first_usable[class_index]
        ? (CELL_COUNT_W'(class_first[class_index].cells) <= check_credits)
        : second_usable[class_index]
        && (CELL_COUNT_W'(class_second[class_index].cells) <= check_credits);
  end

  assign dispatch_class = serve & class_usable & {NUM_CLASSES{acc_usable && !drop_go}};
  assign dispatch = dispatch_class != '0;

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
      deficit_copy <= '0;
      positive <= '0;
      grown_positive <= '0;
      last_class <= class_t'(NUM_CLASSES - 1);
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        balance_t charged;
        balance_t idle;
        balance_t next;

        // A dispatched class is always backlogged, so the dispatch is the last select
        charged = grow[class_index] ? grown_charged[class_index][use_second[class_index]]
            : keep_charged[class_index][use_second[class_index]];
        if (!backlog[class_index]) begin
          idle = cleared[class_index];
        end else begin
          idle = grow[class_index] ? grown[class_index] : keep[class_index];
        end
        next = dispatch_class[class_index] ? charged : idle;
        deficit[class_index] <= next.value;
        deficit_copy[class_index] <= next.value;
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
