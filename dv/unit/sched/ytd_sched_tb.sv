// Scheduler with its interfaces, brought out to flat ports for the testbench.
module ytd_sched_tb
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic [NUM_ACCS-1:0] acc_enable,
    input logic [NUM_ACCS-1:0][NUM_MODELS-1:0] acc_affinity,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] acc_cells,
    input estimate_t [NUM_ACCS-1:0][NUM_MODELS-1:0] estimate,
    input logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
    input logic [NUM_STREAMS-1:0] late_drop,
    input time_t now_start,  // loaded into now during reset
    output time_t now,

    // HEAD FILE
    input head_t [NUM_STREAMS-1:0] head,
    input logic  [NUM_STREAMS-1:0] head_queued,
    input logic                    head_drop_room,

    // ACCELERATOR STATUS
    input logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] job_credits,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits,
    input logic [NUM_ACCS-1:0]                   queue_room,
    input logic [NUM_ACCS-1:0]                   flushing,
    input logic [NUM_ACCS-1:0]                   flush_next,
    input logic [NUM_ACCS-1:0]                   slot_free,

    // FRAME STATUS
    input frame_seq_t [ NUM_STREAMS-1:0] window_seq,
    input logic       [NUM_CONTEXTS-1:0] frame_closed,

    // COMMITS
    output logic        commit_valid,
    output logic        commit_drop,
    output logic        commit_late,
    output acc_t        commit_acc,
    output stream_t     commit_stream,
    output tag_t        commit_tag,
    output cell_t       commit_head_cell,
    output tile_cells_t commit_cells,
    output class_t      commit_class,

    output count_vec_t events
);

  // UNIT INTERFACES
  ytd_cfg_if cfg ();
  ytd_head_if head_bus ();
  ytd_acc_status_if acc_status ();
  ytd_commit_if commit ();
  ytd_status_if status ();

  // TIME BASE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= now_start;
    end else begin
      now <= now + 1'b1;
    end
  end

  // CONFIGURATION
  estimate_t [NUM_MODELS-1:0] min_estimate;

  always_comb begin
    min_estimate = '1;
    for (int model = 0; model < NUM_MODELS; model++) begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (acc_enable[acc] && estimate[acc][model] < min_estimate[model]) begin
          min_estimate[model] = estimate[acc][model];
        end
      end
    end
  end

  assign cfg.global_cfg = '0;
  assign cfg.min_estimate = min_estimate;
  assign cfg.flush_request = '0;
  assign cfg.now = now;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    assign cfg.class_cfg[class_index].weight = class_weight[class_index];
    assign cfg.class_cfg[class_index].reserve = '0;
    assign cfg.class_cfg[class_index].limit = CELL_COUNT_W'(NUM_CELLS);
    assign cfg.class_cfg[class_index].tag_reserve = '0;
    assign cfg.class_cfg[class_index].tag_limit = TAG_COUNT_W'(NUM_TAGS);
  end

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc
    assign cfg.acc_cfg[acc].enable = acc_enable[acc];
    assign cfg.acc_cfg[acc].affinity = acc_affinity[acc];
    assign cfg.acc_cfg[acc].jobs = JOB_COUNT_W'(MAX_JOBS);
    assign cfg.acc_cfg[acc].cells = acc_cells[acc];
    assign cfg.acc_cfg[acc].estimate = estimate[acc];
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    assign cfg.level_cfg[stream] = '0;

    always_comb begin
      cfg.stream_cfg[stream] = '0;
      cfg.stream_cfg[stream].enable = 1'b1;
      cfg.stream_cfg[stream].late_drop = late_drop[stream];
    end
  end

  // QUEUE, DISPATCHER, TRACKER AND SEQUENCER SIDES
  assign head_bus.head = head;
  assign head_bus.queued = head_queued;
  assign head_bus.drop_room = head_drop_room;

  assign acc_status.job_credits = job_credits;
  assign acc_status.cell_credits = cell_credits;
  assign acc_status.queue_room = queue_room;
  assign acc_status.flushing = flushing;
  assign acc_status.flush_next = flush_next;
  assign acc_status.slot_free = slot_free;

  assign status.ring_write = '0;
  assign status.irq_set = '0;
  assign status.window_start = '0;
  assign status.window_seq = window_seq;
  assign status.context_busy = '0;
  assign status.frame_closed = frame_closed;
  assign status.axi_idle = 1'b0;

  // COMMITS
  assign commit_valid = commit.valid;
  assign commit_drop = commit.drop;
  assign commit_late = commit.late;
  assign commit_acc = commit.acc;
  assign commit_stream = commit.stream;
  assign commit_tag = commit.tag;
  assign commit_head_cell = commit.head_cell;
  assign commit_cells = commit.cells;
  assign commit_class = commit.tile_class;

  // UNIT
  ytd_scheduler u_scheduler (
      .clk       (clk),
      .rst_n     (rst_n),
      .now_reset (now_start),
      .cfg       (cfg),
      .head      (head_bus),
      .acc_status(acc_status),
      .commit    (commit),
      .status    (status),
      .events    (events)
  );

endmodule
