// Proof checker of the credit counters: none exceeds the advertised value of its accelerator.
module ytd_dispatcher_credit_proof_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input acc_cfg_t [NUM_ACCS-1:0] acc_cfg,
    input logic [NUM_ACCS-1:0]                   flushing,
    input logic [NUM_ACCS-1:0]                   flush_next,
    input logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] job_credits,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits_shown,

    input logic                                  commit_take,
    input acc_t                                  commit_acc,
    input tile_cells_t                           commit_cells,
    input logic [NUM_ACCS-1:0]                   credit_valid,
    input logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] credit_jobs,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] credit_cells,
    input logic [COUNT_STEP_W-1:0]               flush_credit_step,
    input logic [COUNT_STEP_W-1:0]               credit_error_step
);

  localparam int unsigned ACC_COUNT_W = $clog2(NUM_ACCS + 1);

  logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] advertised_jobs;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] advertised_cells;

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_advertised
    assign advertised_jobs[acc]  = acc_cfg[acc].jobs;
    assign advertised_cells[acc] = acc_cfg[acc].cells;
  end

  // ADVERTISED VALUES IN FORCE
  // The counters keep the advertised values of the last cycle of the last flush until the next
  // flush, whatever is written in between. They read zero during a flush.
  logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] loaded_jobs;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] loaded_cells;

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      if (flushing[acc]) begin
        loaded_jobs[acc]  <= advertised_jobs[acc];
        loaded_cells[acc] <= advertised_cells[acc];
      end
    end
  end

  // RETURNS IN FLIGHT
  // A return presented outside a flush and its notice cycle is registered and takes effect in the
  // next cycle. Every other return is counted in FLUSH_CREDIT.
  logic [NUM_ACCS-1:0] flush_view;
  logic [NUM_ACCS-1:0] effect_valid;
  logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] effect_jobs;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] effect_cells;
  logic [NUM_ACCS-1:0] effect_over;
  logic [NUM_ACCS-1:0] clamp_due;
  logic [NUM_ACCS-1:0] take_now;
  logic [ACC_COUNT_W-1:0] flush_returns;
  logic [ACC_COUNT_W-1:0] clamps;
  logic [ACC_COUNT_W-1:0] flush_returns_due;
  logic [ACC_COUNT_W-1:0] clamps_due;
  logic counts_due;  // the expected counts are of a cycle out of reset
  logic [NUM_ACCS-1:0] added_due;
  logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] jobs_due;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cells_due;

  assign flush_view = flushing | flush_next;

  always_comb begin
    flush_returns = '0;
    clamps = '0;
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      take_now[acc] = commit_take && commit_acc == acc_t'(acc);
      effect_over[acc] = effect_valid[acc]
          && ((32'(job_credits[acc]) + 32'(effect_jobs[acc]) > 32'(loaded_jobs[acc]))
          || (32'(cell_credits_shown[acc]) + 32'(effect_cells[acc]) > 32'(loaded_cells[acc])));
      flush_returns = flush_returns + ACC_COUNT_W'(credit_valid[acc] && flush_view[acc]);
      clamps = clamps + ACC_COUNT_W'(clamp_due[acc]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      effect_valid <= '0;
      clamp_due <= '0;
      added_due <= '0;
      counts_due <= 1'b0;
    end else begin
      effect_valid <= credit_valid & ~flush_view;
      clamp_due <= effect_over;
      added_due <= effect_valid;
      counts_due <= 1'b1;
    end
  end

  // Each counter after a return: the old count plus the return, at most the loaded value, less
  // the take of the same cycle
  always_ff @(posedge clk) begin
    effect_jobs  <= credit_jobs;
    effect_cells <= credit_cells;
    flush_returns_due <= flush_returns;
    clamps_due <= clamps;
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      jobs_due[acc] <= ((32'(job_credits[acc]) + 32'(effect_jobs[acc]) > 32'(loaded_jobs[acc]))
          ? loaded_jobs[acc] : job_credits[acc] + effect_jobs[acc]) - JOB_COUNT_W'(take_now[acc]);
      cells_due[acc] <= ((32'(cell_credits_shown[acc]) + 32'(effect_cells[acc])
          > 32'(loaded_cells[acc])) ? loaded_cells[acc]
          : cell_credits_shown[acc] + effect_cells[acc])
          - (take_now[acc] ? CELL_COUNT_W'(commit_cells) : '0);
    end
  end

  // PROPERTIES
  // Each return is counted exactly once: in FLUSH_CREDIT in the next cycle, or in the counters a
  // cycle later, clamped to the advertised value and counted in CREDIT_ERROR when it overflows.
  // A flush that starts as the return lands clears the counters, and the clamp still counts.
  p_flush_credit_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !counts_due || 32'(flush_credit_step) == 32'(flush_returns_due));

  p_credit_error_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !counts_due || 32'(credit_error_step) == 32'(clamps_due));

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc
    p_job_credits_advertised :
    assert property (@(posedge clk) disable iff (!rst_n)
        flushing[acc] || job_credits[acc] <= loaded_jobs[acc]);

    p_cell_credits_advertised :
    assert property (@(posedge clk) disable iff (!rst_n)
        flushing[acc] || cell_credits[acc] <= loaded_cells[acc]);

    p_cell_shown_advertised :
    assert property (@(posedge clk) disable iff (!rst_n)
        flushing[acc] || cell_credits_shown[acc] <= loaded_cells[acc]);

    p_return_outside_flush :
    assert property (@(posedge clk) disable iff (!rst_n) !effect_valid[acc] || !flushing[acc]);

    p_job_return_added :
    assert property (@(posedge clk) disable iff (!rst_n)
        !added_due[acc] || flushing[acc] || job_credits[acc] == jobs_due[acc]);

    p_cell_return_added :
    assert property (@(posedge clk) disable iff (!rst_n)
        !added_due[acc] || flushing[acc] || cell_credits_shown[acc] == cells_due[acc]);
  end

endmodule
