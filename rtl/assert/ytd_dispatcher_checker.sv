// Commit and credit assertions of the dispatcher.
module ytd_dispatcher_checker
  import ytd_pkg::*;
#(
    parameter int unsigned PLACE_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic        commit_take,
    input acc_t        commit_acc,
    input tag_t        commit_tag,
    input tile_cells_t commit_cells,
    input logic        push_pending,
    input tag_t        read_tag,

    input logic [NUM_ACCS-1:0]                    flushing,
    input logic [NUM_ACCS-1:0]                    flush_next,
    input logic [NUM_ACCS-1:0]                    flushing_last,
    input logic [NUM_ACCS-1:0]                    return_valid,
    input logic [NUM_ACCS-1:0][ CELL_COUNT_W-1:0] cell_added,
    input logic [NUM_ACCS-1:0][ CELL_COUNT_W-1:0] cell_room,
    input logic [NUM_ACCS-1:0][ CELL_COUNT_W-1:0] cell_taken,
    input logic [NUM_ACCS-1:0][  JOB_COUNT_W-1:0] job_credits,
    input logic [NUM_ACCS-1:0][ CELL_COUNT_W-1:0] cell_credits,
    input logic [NUM_ACCS-1:0][  JOB_COUNT_W-1:0] job_limit,
    input logic [NUM_ACCS-1:0][ CELL_COUNT_W-1:0] cell_limit,
    input logic [NUM_ACCS-1:0]                    queue_room,
    input logic [NUM_ACCS-1:0]                    push_valid,
    input logic [NUM_ACCS-1:0][              1:0] jobs_queued,
    input logic [NUM_ACCS-1:0][PLACE_COUNT_W-1:0] places_free
);

  // The cell counter lags the take by one cycle. The count that the specification states is the
  // counter less the take still to be applied.
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_count;

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_count
    assign cell_count[acc] = cell_credits[acc] - cell_taken[acc];
  end

  // COMMIT
  a_commit_not_flushing :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> !flushing[commit_acc]);

  a_commit_not_reloading :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> !flushing_last[commit_acc]);

  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> queue_room[commit_acc]);

  a_job_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_take |-> job_credits[commit_acc] != '0);

  a_cell_credits_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_take |-> CELL_COUNT_W'(commit_cells) <= cell_count[commit_acc]);

  a_header_of_tag :
  assert property (@(posedge clk) disable iff (!rst_n) push_pending |-> read_tag == $past(
      commit_tag
  ));

  // CREDIT BOUNDS
  // The limits are the advertised values loaded at the end of the last flush.
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc
    // A return registered outside a flush and its notice is added in the next cycle, so the
    // tracker must start every flush from a notice, other than the one of the fabric's reset.
    a_flush_after_notice :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flushing[acc] && !flush_next[acc] |=> !flushing[acc]);

    a_return_outside_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        return_valid[acc] |-> !flushing[acc] && !flushing_last[acc]);

    // DISPATCH QUEUE
    // The job being pushed is counted with the engine's queued jobs, and it takes a place of its
    // own.
    a_decided_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(jobs_queued[acc]) + 32'(push_valid[acc]) <= 2);

    a_push_place :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(places_free[acc]) >= 32'(push_valid[acc]));

    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_room[acc] == (32'(jobs_queued[acc]) + 32'(push_valid[acc]) < 2
        && 32'(places_free[acc]) > 32'(push_valid[acc])));

    a_limits_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flushing[acc] |=> $stable(job_limit[acc]) && $stable(cell_limit[acc]));

    a_job_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flushing_last[acc] |-> job_credits[acc] <= job_limit[acc]);

    a_cell_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flushing_last[acc] |-> cell_credits[acc] <= cell_limit[acc]);

    a_taken_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flushing_last[acc] |-> cell_taken[acc] <= cell_credits[acc]);

    a_added_of_return :
    assert property (@(posedge clk) disable iff (!rst_n)
        cell_added[acc] != '0 |-> $past(
        return_valid[acc] && !flushing[acc]
    ));

    a_added_in_headroom :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flushing_last[acc] |-> cell_added[acc] <= cell_limit[acc] - cell_credits[acc]);

    a_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flushing_last[acc] |-> cell_room[acc] + cell_added[acc]
        == cell_limit[acc] - cell_credits[acc]);

    a_zero_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        flushing_last[acc] |-> job_credits[acc] == '0 && cell_credits[acc] == '0);

    a_job_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_take && commit_acc == acc_t'(acc) && !return_valid[acc] && !flushing[acc]
        && !flushing_last[acc] |=> job_credits[acc] == $past(
        job_credits[acc]
    ) - JOB_COUNT_W'(1));

    a_cell_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_take && commit_acc == acc_t'(acc) && cell_added[acc] == '0 && !flushing[acc]
        && !flushing_last[acc]
        |=> cell_count[acc] == $past(
        cell_count[acc]
    ) - CELL_COUNT_W'($past(
        commit_cells
    )));
  end

endmodule
