// Count per frame context of the tiles admitted and not yet dispatched or dropped.
module ytd_queue_manager_pending
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADMISSIONS
    input logic     grant_valid,
    input context_t grant_context,

    // DISPATCHES AND DROPS
    input logic                       commit_valid,
    input stream_t                    commit_stream,
    input context_t [NUM_STREAMS-1:0] head_context,

    // MALFORMED TILES
    input logic     abort_valid,
    input context_t abort_context,

    output logic [NUM_CONTEXTS-1:0][TAG_COUNT_W-1:0] count,
    output logic [NUM_CONTEXTS-1:0]                  tiles_pending
);

  // EVENT REGISTERS
  // The head file's contexts are copied every cycle and the commit picks its own a cycle later,
  // so the commit stream, which already steers the head file late in its cycle, only loads a
  // register here. The pick is registered once more before the counts, which puts the commit's
  // take a cycle behind the grants and aborts. A late take only holds a context longer.
  logic grant_held;
  context_t grant_context_held;
  logic commit_held;
  stream_t commit_stream_held;
  context_t [NUM_STREAMS-1:0] head_context_held;
  logic abort_held;
  context_t abort_context_held;
  logic commit_taken;
  context_t commit_context;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_held   <= 1'b0;
      commit_held  <= 1'b0;
      commit_taken <= 1'b0;
      abort_held   <= 1'b0;
    end else begin
      grant_held   <= grant_valid;
      commit_held  <= commit_valid;
      commit_taken <= commit_held;
      abort_held   <= abort_valid;
    end
  end

  always_ff @(posedge clk) begin
    grant_context_held <= grant_context;
    commit_stream_held <= commit_stream;
    head_context_held <= head_context;
    abort_context_held <= abort_context;
    commit_context <= head_context_held[commit_stream_held];
  end

  // COUNTS
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_count
    logic add;
    logic take_commit;
    logic take_abort;
    logic [TAG_COUNT_W-1:0] next;

    assign add = grant_held && (grant_context_held == context_t'(c));
    assign take_commit = commit_taken && (commit_context == context_t'(c));
    assign take_abort = abort_held && (abort_context_held == context_t'(c));
    assign next = count[c] + TAG_COUNT_W'(add) - TAG_COUNT_W'(take_commit)
        - TAG_COUNT_W'(take_abort);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[c] <= '0;
        tiles_pending[c] <= 1'b0;
      end else begin
        count[c] <= next;
        tiles_pending[c] <= next != '0;
      end
    end
  end

endmodule
