// Scheduler: one decision per cycle for one accelerator, picked by admission order.
module ytd_scheduler
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ytd_cfg_if.unit             cfg,
    ytd_head_if.scheduler       head,
    ytd_acc_status_if.scheduler acc_status,
    ytd_commit_if.scheduler     commit,

    output count_vec_t events
);

  localparam int unsigned TREE_STAGES = STREAM_W;
  localparam int unsigned CARRY_STAGES = TREE_STAGES + 1;  // tree, then class pick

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
  logic read_valid;
  acc_t read_acc;
  logic mark_valid;
  acc_t mark_acc;
  logic [NUM_MODELS-1:0] mark_affinity;
  logic [CELL_COUNT_W-1:0] mark_cells;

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
  end

  // ELIGIBILITY AND KEY
  logic leaf_stage_valid;
  acc_t leaf_stage_acc;
  logic [NUM_CLASSES-1:0][NUM_STREAMS-1:0] leaf_valid;
  logic [NUM_STREAMS-1:0][TIME_W-1:0] leaf_key;
  tag_t [NUM_STREAMS-1:0] leaf_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_stage_valid <= 1'b0;
      leaf_valid <= '0;
    end else begin
      leaf_stage_valid <= mark_valid;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          leaf_valid[class_index][stream] <= mark_valid && head.head[stream].valid
              && mark_affinity[head.head[stream].model]
              && (CELL_COUNT_W'(head.head[stream].cells) <= mark_cells)
              && (head.head[stream].tile_class == class_t'(class_index));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    leaf_stage_acc <= mark_acc;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      leaf_key[stream] <= head.head[stream].admit_time - cfg.now;
      leaf_tag[stream] <= head.head[stream].tag;
    end
  end

  // CLASS MIN-TREES
  logic [NUM_CLASSES-1:0] winner_valid;
  logic [NUM_CLASSES-1:0][TIME_W-1:0] winner_key;
  stream_t [NUM_CLASSES-1:0] winner_stream;
  tag_t [NUM_CLASSES-1:0] winner_tag;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_tree
    ytd_scheduler_min_tree u_tree (
        .clk          (clk),
        .rst_n        (rst_n),
        .leaf_valid   (leaf_valid[class_index]),
        .leaf_key     (leaf_key),
        .leaf_tag     (leaf_tag),
        .winner_valid (winner_valid[class_index]),
        .winner_key   (winner_key[class_index]),
        .winner_stream(winner_stream[class_index]),
        .winner_tag   (winner_tag[class_index])
    );
  end

  // decision and accelerator carried beside the trees and the class pick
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

  // CLASS PICK
  // Every pair of class winners is compared at once, so the pick is one comparator level deep.
  logic [NUM_CLASSES-1:0] beats_all;
  logic pick_found;
  class_t pick_class;
  stream_t pick_stream;
  tag_t pick_tag;

  always_comb begin
    for (int mine = 0; mine < NUM_CLASSES; mine++) begin
      beats_all[mine] = winner_valid[mine];
      for (int other = 0; other < NUM_CLASSES; other++) begin
        if (other != mine && winner_valid[other]) begin
          if (other < mine) begin
            beats_all[mine] &= $signed(winner_key[mine]) < $signed(winner_key[other]);
          end else begin
            beats_all[mine] &= $signed(winner_key[mine]) <= $signed(winner_key[other]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_found <= 1'b0;
    end else begin
      pick_found <= (winner_valid != '0);
    end
  end

  always_ff @(posedge clk) begin
    pick_class  <= '0;
    pick_stream <= winner_stream[0];
    pick_tag    <= winner_tag[0];
    for (int class_index = NUM_CLASSES - 1; class_index >= 0; class_index--) begin
      if (beats_all[class_index]) begin
        pick_class  <= class_t'(class_index);
        pick_stream <= winner_stream[class_index];
        pick_tag    <= winner_tag[class_index];
      end
    end
  end

  // COMMIT
  logic check_valid;
  acc_t check_acc;
  logic current_valid;
  tag_t current_tag;
  class_t current_class;
  tile_cells_t current_cells;
  cell_t current_head_cell;
  time_t current_late_time;
  logic fits;
  logic commit_ok;

  assign check_valid = carry_valid[CARRY_STAGES-1];
  assign check_acc = carry_acc[CARRY_STAGES-1];
  assign current_valid = head.head[pick_stream].valid;
  assign current_tag = head.head[pick_stream].tag;
  assign current_class = head.head[pick_stream].tile_class;
  assign current_cells = head.head[pick_stream].cells;
  assign current_head_cell = head.head[pick_stream].head_cell;
  assign current_late_time = head.head[pick_stream].late_time;
  assign fits = CELL_COUNT_W'(current_cells) <= acc_status.cell_credits[check_acc];

  // The head file drops a dequeued stream one cycle after its commit, so that stream is blocked here.
  assign commit_ok = check_valid && pick_found && current_valid && (current_tag == pick_tag)
      && (current_class == pick_class) && fits
      && (acc_status.job_credits[check_acc] != '0) && acc_status.slot_free[check_acc]
      && !acc_status.flushing[check_acc] && acc_enable[check_acc]
      && acc_status.queue_room[check_acc]
      && !(commit.valid && commit.stream == pick_stream);

  assign finish = check_valid;
  assign finish_acc = check_acc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit.valid <= 1'b0;
    end else begin
      commit.valid <= commit_ok;
    end
  end

  always_ff @(posedge clk) begin
    commit.drop <= 1'b0;
    commit.late <= $signed(current_late_time - cfg.now) < 0;
    commit.acc <= check_acc;
    commit.stream <= pick_stream;
    commit.tag <= current_tag;
    commit.head_cell <= current_head_cell;
    commit.cells <= current_cells;
    commit.tile_class <= current_class;
  end

  // EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      if (commit.valid) begin
        events[CNT_DISPATCH_TILES+32'(commit.tile_class)] <= COUNT_STEP_W'(1);
        events[CNT_DISPATCH_CELLS+32'(commit.tile_class)] <= COUNT_STEP_W'(commit.cells);
        events[CNT_ACC_TILES+32'(commit.acc)] <= COUNT_STEP_W'(1);
        events[CNT_LATE_DISPATCH] <= COUNT_STEP_W'(commit.late);
      end
    end
  end

  // The late drop policy is not built yet, so a late head is always dispatched and the drop room
  // has no reader. The pick reads each head's own valid bit, not the queued flags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_drop_room;
  logic [NUM_STREAMS-1:0] unused_queued;
  assign unused_drop_room = head.drop_room;
  assign unused_queued = head.queued;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
