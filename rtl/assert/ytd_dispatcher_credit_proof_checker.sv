// Proof checker of the credit counters: none exceeds the advertised value of its accelerator.
module ytd_dispatcher_credit_proof_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input acc_cfg_t [NUM_ACCS-1:0] acc_cfg,
    input logic [NUM_ACCS-1:0]                   flushing,
    input logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] job_credits,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits
);

  logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] advertised_jobs;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] advertised_cells;

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_advertised
    assign advertised_jobs[acc]  = acc_cfg[acc].jobs;
    assign advertised_cells[acc] = acc_cfg[acc].cells;
  end

  // ADVERTISED VALUES IN FORCE
  // Credits are measured against an advertised value only from the flush that follows a change of
  // it, because the counters take a new value at that flush.
  logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] jobs_last;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cells_last;
  logic [NUM_ACCS-1:0] changed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      changed <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (flushing[acc]) begin
          changed[acc] <= 1'b0;
        end else if (advertised_jobs[acc] != jobs_last[acc]
            || advertised_cells[acc] != cells_last[acc]) begin
          changed[acc] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    jobs_last  <= advertised_jobs;
    cells_last <= advertised_cells;
  end

  // PROPERTIES
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc
    p_job_credits_advertised :
    assert property (@(posedge clk) disable iff (!rst_n)
        changed[acc] || job_credits[acc] <= advertised_jobs[acc]);

    p_cell_credits_advertised :
    assert property (@(posedge clk) disable iff (!rst_n)
        changed[acc] || cell_credits[acc] <= advertised_cells[acc]);
  end

endmodule
