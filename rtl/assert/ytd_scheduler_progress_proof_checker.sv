// Proof checker of scheduler progress: a ready accelerator with an eligible head sees a dispatch within a bound.
module ytd_scheduler_progress_proof_checker
  import ytd_pkg::*;
#(
    // Turn to commit: turn, configuration read, eligibility, leaf register, one cycle per tree
    // level, winner fetch and check. A stage added to the decision adds one here.
    parameter int unsigned DECISION_CYCLES = STREAM_W + 5
) (
    input logic clk,
    input logic rst_n,

    input head_t       [ NUM_STREAMS-1:0] head,
    input class_cfg_t  [ NUM_CLASSES-1:0] class_cfg,
    input acc_cfg_t    [    NUM_ACCS-1:0] acc_cfg,
    input stream_cfg_t [ NUM_STREAMS-1:0] stream_cfg,
    input time_t                          now,
    input frame_seq_t  [ NUM_STREAMS-1:0] window_seq,
    input logic        [NUM_CONTEXTS-1:0] frame_closed,

    input logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] job_credits,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits,
    input logic [NUM_ACCS-1:0]                   queue_room,
    input logic [NUM_ACCS-1:0]                   flushing,
    input logic [NUM_ACCS-1:0]                   flush_next,
    input logic [NUM_ACCS-1:0]                   slot_free,

    input logic        commit_valid,
    input logic        commit_drop,
    input stream_t     commit_stream,
    input tile_cells_t commit_cells,
    input class_t      commit_class
);

  // An accelerator may wait out a decision that read the heads just before the eligible one
  // appeared, then lose up to NUM_ACCS - 1 turns to the others, and then decide.
  localparam int unsigned BOUND = 2 * DECISION_CYCLES + NUM_ACCS - 3;
  localparam int unsigned WAIT_W = $clog2(BOUND + 2);

  // Configuration writes reach every decision made 16 cycles later, and one more decision may
  // already be in flight.
  localparam int unsigned SETTLE = 16 + DECISION_CYCLES;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  logic dispatch;

  assign dispatch = commit_valid && !commit_drop;

  // CONFIGURATION HELD
  typedef struct packed {
    logic enable;
    logic [NUM_MODELS-1:0] affinity;
    logic [CELL_COUNT_W-1:0] cells;
  } acc_view_t;

  logic      [NUM_CLASSES-1:0][WEIGHT_W-1:0] weight;
  acc_view_t [   NUM_ACCS-1:0]               acc_view;
  logic      [NUM_STREAMS-1:0]               late_drop;
  logic      [NUM_CLASSES-1:0][WEIGHT_W-1:0] weight_last;
  acc_view_t [   NUM_ACCS-1:0]               acc_view_last;
  logic      [NUM_STREAMS-1:0]               late_drop_last;
  logic      [   SETTLE_W-1:0]               steady;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_weight
    assign weight[class_index] = class_cfg[class_index].weight;
  end

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc_view
    assign acc_view[acc] = '{
            enable: acc_cfg[acc].enable,
            affinity: acc_cfg[acc].affinity,
            cells: acc_cfg[acc].cells
        };
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_late_drop
    assign late_drop[stream] = stream_cfg[stream].late_drop;
  end

  always_ff @(posedge clk) begin
    weight_last <= weight;
    acc_view_last <= acc_view;
    late_drop_last <= late_drop;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steady <= SETTLE_W'(SETTLE);
    end else if (weight != weight_last || acc_view != acc_view_last
        || late_drop != late_drop_last) begin
      steady <= '0;
    end else if (steady != SETTLE_W'(SETTLE)) begin
      steady <= steady + 1'b1;
    end
  end

  // LARGEST TILE PER CLASS
  // A deficit never falls below one less the largest tile dispatched from its class, so one
  // quantum at least that large makes the class positive again.
  logic [NUM_CLASSES-1:0][TILE_CELLS_W-1:0] largest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      largest <= '0;
    end else if (dispatch && commit_cells > largest[commit_class]) begin
      largest[commit_class] <= commit_cells;
    end
  end

  // HEADS
  logic [NUM_STREAMS-1:0] open;  // valid and not leaving with the commit on the bus
  logic [NUM_STREAMS-1:0] droppable;
  logic [NUM_STREAMS-1:0] covered;  // its class quantum is nonzero and covers every tile of the class

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head
    logic late;
    logic closed;
    frame_seq_t window_offset;

    assign late = $signed(head[stream].late_time - now) < 0;
    assign window_offset = head[stream].frame_seq - window_seq[stream];
    assign closed = frame_closed[stream*CONTEXTS_PER_STREAM+int'(head[stream].frame_seq[1:0])]
        || window_offset >= frame_seq_t'(CONTEXTS_PER_STREAM);
    assign open[stream] = head[stream].valid && !(commit_valid && commit_stream == stream_t'(stream));
    assign droppable[stream] = head[stream].valid
        && (closed || (late && late_drop[stream]));
    assign covered[stream] = weight[head[stream].tile_class] != '0
        && WEIGHT_W'(head[stream].cells) <= weight[head[stream].tile_class]
        && WEIGHT_W'(largest[head[stream].tile_class]) <= weight[head[stream].tile_class];
  end

  // A head flagged for a drop two cycles ago can still take the commit bus
  logic [1:0] drop_seen;
  logic quiet;  // no head to drop and the configuration held

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_seen <= '0;
    end else begin
      drop_seen <= {drop_seen[0], droppable != '0};
    end
  end

  assign quiet = droppable == '0 && drop_seen == '0 && steady == SETTLE_W'(SETTLE);

  // WAITING ACCELERATORS
  logic [NUM_ACCS-1:0] waiting;
  logic [NUM_ACCS-1:0][WAIT_W-1:0] waited;

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_wait
    logic ready;
    logic [NUM_STREAMS-1:0] eligible;
    logic [NUM_STREAMS-1:0] fits;

    assign ready = acc_cfg[acc].enable && !flushing[acc] && !flush_next[acc]
        && job_credits[acc] != '0 && slot_free[acc] && queue_room[acc];

    for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
      assign eligible[stream] = open[stream] && acc_cfg[acc].affinity[head[stream].model]
          && CELL_COUNT_W'(head[stream].cells) <= acc_cfg[acc].cells;
      assign fits[stream] = !eligible[stream]
          || CELL_COUNT_W'(head[stream].cells) <= cell_credits[acc];
    end

    assign waiting[acc] = quiet && ready && (eligible & covered) != '0 && fits == '1 && !dispatch;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waited[acc] <= '0;
      end else if (!waiting[acc]) begin
        waited[acc] <= '0;
      end else if (waited[acc] != '1) begin
        waited[acc] <= waited[acc] + 1'b1;
      end
    end

    p_dispatch_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(waiting[acc] && waited[acc] >= WAIT_W'(BOUND)));
  end

endmodule
