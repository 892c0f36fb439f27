// Proof checker of the credit counters: none exceeds the advertised value of its accelerator.
module ytd_dispatcher_credit_proof_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input acc_cfg_t [NUM_ACCS-1:0] acc_cfg,
    input logic [NUM_ACCS-1:0]                   flushing,
    input logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] job_credits,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits_shown
);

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

  // PROPERTIES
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
  end

endmodule
