// Assertions on the scheduler's commits and its pipeline.
module ytd_scheduler_checker
  import ytd_pkg::*;
#(
    parameter int unsigned CARRY_STAGES = 6
) (
    input logic clk,
    input logic rst_n,

    // STATE SEEN BY THE DECISION
    input head_t [NUM_STREAMS-1:0]                   head,
    input logic  [   NUM_ACCS-1:0][ JOB_COUNT_W-1:0] job_credits,
    input logic  [   NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits,
    input logic  [   NUM_ACCS-1:0]                   queue_room,
    input logic  [   NUM_ACCS-1:0]                   flushing,
    input logic  [   NUM_ACCS-1:0]                   slot_free,
    input logic  [   NUM_ACCS-1:0]                   acc_enable,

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
    input acc_t [CARRY_STAGES-1:0] carry_acc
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
    usable_before <= acc_enable & ~flushing & slot_free & queue_room;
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
      commit_valid |-> job_credits_before[commit_acc] != '0
      && CELL_COUNT_W'(commit_cells) <= cell_credits_before[commit_acc])
  else $error("commit to accelerator %0d without credits", commit_acc);

  a_commit_usable :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> usable_before[commit_acc])
  else $error("commit to accelerator %0d while it could not take a tile", commit_acc);

  a_no_repeat_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_before |-> commit_stream != stream_before);

  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !commit_drop);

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

endmodule
