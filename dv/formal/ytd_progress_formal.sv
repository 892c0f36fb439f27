// Scheduler under a head file that changes a valid head only when a commit takes it, with a fixed
// configuration, no head to drop, and free accelerator state and queued flags.
module ytd_progress_formal
  import ytd_pkg::*;
#(
    // Widths of the values the solver picks. Everything above them is zero, so that the 32-bit
    // slack, the key compares and the deficit sums fold to these widths.
    localparam int unsigned NARROW_W = 4,
    localparam int unsigned MODEL_PICK_W = 2,
    localparam int unsigned CELLS_W = 5,
    localparam int unsigned QUANTUM_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic   [NUM_STREAMS-1:0]                   next_valid,
    input tag_t   [NUM_STREAMS-1:0]                   next_tag,
    input logic   [NUM_STREAMS-1:0][MODEL_PICK_W-1:0] next_model,
    input class_t [NUM_STREAMS-1:0]                   next_class,
    input logic   [NUM_STREAMS-1:0][     CELLS_W-1:0] next_cells,
    input logic   [NUM_STREAMS-1:0][    NARROW_W-1:0] next_deadline,
    input logic   [NUM_STREAMS-1:0][    NARROW_W-1:0] next_late_time,
    input logic   [NUM_STREAMS-1:0]                   queued,
    input logic                                       drop_room,

    input logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] job_credits,
    input logic [NUM_ACCS-1:0][      CELLS_W:0] cell_credits,
    input logic [NUM_ACCS-1:0]                  queue_room,
    input logic [NUM_ACCS-1:0]                  flushing,
    input logic [NUM_ACCS-1:0]                  flush_next,
    input logic [NUM_ACCS-1:0]                  slot_free
);

  ytd_cfg_if cfg ();
  ytd_head_if head ();
  ytd_acc_status_if acc_status ();
  ytd_status_if status ();
  ytd_commit_if commit ();

  count_vec_t events;

  ytd_scheduler u_scheduler (
      .clk       (clk),
      .rst_n     (rst_n),
      .now_reset ('0),
      .cfg       (cfg.unit),
      .head      (head.scheduler),
      .acc_status(acc_status.scheduler),
      .status    (status.scheduler),
      .commit    (commit.scheduler),
      .events    (events)
  );

  // RESET
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (first == !rst_n);
  end

  // CONFIGURATION
  // Registers with no reset or initial value, so the solver picks them, and held. The time stays
  // at zero, which leaves the slack order to the deadlines and estimates.
  logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] weight;
  logic [NUM_ACCS-1:0] acc_enable;
  logic [NUM_ACCS-1:0][(1<<MODEL_PICK_W)-1:0] affinity;
  logic [NUM_ACCS-1:0][CELLS_W:0] acc_cells;
  logic [NUM_ACCS-1:0][(1<<MODEL_PICK_W)-1:0][NARROW_W-1:0] estimate;

  always_ff @(posedge clk) begin
    weight <= weight;
    acc_enable <= acc_enable;
    affinity <= affinity;
    acc_cells <= acc_cells;
    estimate <= estimate;
  end

  always_comb begin
    cfg.class_cfg = '0;
    cfg.acc_cfg = '0;
    cfg.stream_cfg = '0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      cfg.class_cfg[class_index].weight = WEIGHT_W'(weight[class_index]);
    end
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      cfg.acc_cfg[acc].enable = acc_enable[acc];
      cfg.acc_cfg[acc].affinity = NUM_MODELS'(affinity[acc]);
      cfg.acc_cfg[acc].cells = CELL_COUNT_W'(acc_cells[acc]);
      for (int model = 0; model < (1 << MODEL_PICK_W); model++) begin
        cfg.acc_cfg[acc].estimate[model] = ESTIMATE_W'(estimate[acc][model]);
      end
    end
  end

  // Drops are left out, so no stream drops late heads and no frame closes
  assign cfg.now = '0;
  assign cfg.global_cfg = '0;
  assign cfg.level_cfg = '0;
  assign cfg.min_estimate = '0;
  assign cfg.flush_request = '0;

  // HEAD FILE
  // A valid head stays until the commit on the bus takes it, and the next one is free.
  head_t [NUM_STREAMS-1:0] head_file;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_file <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (!head_file[stream].valid || (commit.valid && commit.stream == stream_t'(stream))) begin
          head_file[stream] <= '{
              valid: next_valid[stream],
              tag: next_tag[stream],
              model: model_t'(next_model[stream]),
              tile_class: next_class[stream],
              cells: tile_cells_t'(next_cells[stream]),
              deadline: time_t'(next_deadline[stream]),
              late_time: time_t'(next_late_time[stream]),
              default: '0
          };
        end
      end
    end
  end

  assign head.head = head_file;
  assign head.queued = queued;
  assign head.drop_room = drop_room;

  // ACCELERATORS AND FRAMES
  assign acc_status.job_credits = job_credits;
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_credits
    assign acc_status.cell_credits[acc] = CELL_COUNT_W'(cell_credits[acc]);
    assign acc_status.cell_credits_shown[acc] = CELL_COUNT_W'(cell_credits[acc]);
  end
  assign acc_status.queue_room = queue_room;
  assign acc_status.flushing   = flushing;
  assign acc_status.flush_next = flush_next;
  assign acc_status.slot_free  = slot_free;
  assign status.window_seq     = '0;
  assign status.frame_closed   = '0;

endmodule
