// Scheduler: one decision per cycle, class by deficit round robin, least slack within the class.
module ytd_scheduler
  import ytd_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input time_t now_reset, // reset value of cfg.now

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

  // HEADS LEAVING WITH THE COMMIT ON THE BUS
  logic [NUM_STREAMS-1:0] taken;

  // HEAD SNAPSHOT, ELIGIBILITY AND SLACK
  logic [NUM_STREAMS-1:0] late_drop;
  logic [NUM_STREAMS-1:0] drop_flag;  // late under the drop policy, or frame closing
  logic [NUM_STREAMS-1:0] snap_late;
  logic [NUM_STREAMS-1:0] snap_late_drop;
  tag_t [NUM_STREAMS-1:0] snap_tag;
  logic mark_valid;
  logic [NUM_MODELS-1:0] mark_affinity;
  logic [CELL_COUNT_W-1:0] mark_cells;
  estimate_t [NUM_STREAMS-1:0] mark_estimate;  // each head's model on the accelerator
  logic [NUM_CLASSES-1:0][NUM_STREAMS-1:0] leaf_valid;
  logic [NUM_STREAMS-1:0] leaf_saturated;
  logic [NUM_STREAMS-1:0][TIME_W-1:0] leaf_key;
  tag_t [NUM_STREAMS-1:0] leaf_tag;
  tile_cells_t [NUM_STREAMS-1:0] leaf_cells;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_late_drop
    assign late_drop[stream] = cfg.stream_cfg[stream].late_drop;
  end

  ytd_scheduler_slack u_slack (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_reset     (now_reset),
      .head          (head.head),
      .window_seq    (status.window_seq),
      .frame_closed  (status.frame_closed),
      .late_drop     (late_drop),
      .taken         (taken),
      .mark_valid    (mark_valid),
      .mark_affinity (mark_affinity),
      .mark_cells    (mark_cells),
      .mark_estimate (mark_estimate),
      .drop_flag     (drop_flag),
      .snap_late     (snap_late),
      .snap_late_drop(snap_late_drop),
      .snap_tag      (snap_tag),
      .leaf_valid    (leaf_valid),
      .leaf_saturated(leaf_saturated),
      .leaf_key      (leaf_key),
      .leaf_tag      (leaf_tag),
      .leaf_cells    (leaf_cells)
  );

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

  // The check stage reads these one cycle before its commit is on the bus, so a flush that
  // starts in the next cycle closes the turn as well.
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_ready
    assign acc_enable[acc] = cfg.acc_cfg[acc].enable;
    assign turn_open[acc] = acc_enable[acc] && !acc_status.flushing[acc]
        && !acc_status.flush_next[acc] && (acc_status.job_credits[acc] != '0)
        && acc_status.slot_free[acc] && acc_status.queue_room[acc];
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

  // FLUSH SINCE THE TURN
  // A flush that starts and ends while the decision is in the pipeline leaves the turn conditions
  // open again by the check, so the check also reads whether a flush began since the turn.
  logic [NUM_ACCS-1:0] flush_since_turn;
  logic [NUM_ACCS-1:0] check_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_since_turn <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (select && (select_acc == acc_t'(acc))) begin
          flush_since_turn[acc] <= 1'b0;
        end else if (acc_status.flushing[acc] || acc_status.flush_next[acc]) begin
          flush_since_turn[acc] <= 1'b1;
        end
      end
    end
  end

  assign check_open = turn_open & ~flush_since_turn;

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
  acc_t mark_acc;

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

  // Decision beside the leaf stage
  logic leaf_stage_valid;
  acc_t leaf_stage_acc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_stage_valid <= 1'b0;
    end else begin
      leaf_stage_valid <= mark_valid;
    end
  end

  always_ff @(posedge clk) begin
    leaf_stage_acc <= mark_acc;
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
    tree_tag[0]   <= leaf_tag;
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

  // CLASS PICK AND DEFICITS
  logic check_valid;
  acc_t check_acc;
  logic [NUM_CLASSES-1:0] serve;  // one-hot of the class served
  class_t served;
  logic dispatch;
  logic [NUM_CLASSES-1:0] dispatch_class;
  logic [NUM_CLASSES-1:0] use_second;
  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] weight;

  assign check_valid = carry_valid[CARRY_STAGES-1];
  assign check_acc   = carry_acc[CARRY_STAGES-1];

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_weight
    assign weight[class_index] = cfg.class_cfg[class_index].weight;
  end

  ytd_scheduler_class_pick #(
      .DEFICIT_W(DEFICIT_W)
  ) u_class_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .weight        (weight),
      .head          (head.head),
      .queued        (head.queued),
      .winner_valid  (winner_valid),
      .winner_cells  (winner_cells),
      .runner_cells  (runner_cells),
      .check_valid   (check_valid),
      .dispatch      (dispatch),
      .dispatch_class(dispatch_class),
      .use_second    (use_second),
      .serve         (serve),
      .served        (served)
  );

  // WINNER FETCH, DROP SCAN AND COMMIT
  ytd_scheduler_commit u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .head          (head.head),
      .drop_room     (head.drop_room),
      .cell_credits  (acc_status.cell_credits),
      .turn_open     (check_open),
      .taken         (taken),
      .drop_flag     (drop_flag),
      .snap_late     (snap_late),
      .snap_late_drop(snap_late_drop),
      .snap_tag      (snap_tag),
      .winner_valid  (winner_valid),
      .winner_stream (winner_stream),
      .winner_tag    (winner_tag),
      .runner_valid  (runner_valid),
      .runner_stream (runner_stream),
      .runner_tag    (runner_tag),
      .fetch_acc     (carry_acc[CARRY_STAGES-2]),
      .check_acc     (check_acc),
      .serve         (serve),
      .served        (served),
      .use_second    (use_second),
      .dispatch_class(dispatch_class),
      .dispatch      (dispatch),
      .commit        (commit),
      .events        (events)
  );

  assign finish = check_valid;
  assign finish_acc = check_acc;

  // The slack comes from the deadline alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_STREAMS-1:0][TIME_W-1:0] unused_admit_time;
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_unused
    assign unused_admit_time[stream] = head.head[stream].admit_time;
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
