// Job slot tables and the flush and reset handshake of every accelerator.
module ytd_tile_tracker_slots
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION AND ACCELERATOR CONTROL
    input  logic [NUM_ACCS-1:0] enable,
    input  logic [NUM_ACCS-1:0] flush_request,
    input  logic [NUM_ACCS-1:0] acc_error,
    input  logic [NUM_ACCS-1:0] acc_reset,
    output logic [NUM_ACCS-1:0] acc_reset_req,
    output logic [NUM_ACCS-1:0] flushing,
    output logic [NUM_ACCS-1:0] slot_free,
    output logic [NUM_ACCS-1:0] flush_started,

    // ALLOCATION AT COMMIT
    input  logic                  commit_valid,
    input  logic                  commit_drop,
    input  acc_t                  commit_acc,
    input  tag_t                  commit_tag,
    output logic [JOB_SLOT_W-1:0] commit_slot,

    // RELEASE WHEN THE TAG ENDS
    input logic                  release_valid,
    input acc_t                  release_acc,
    input logic [JOB_SLOT_W-1:0] release_slot,

    // FLUSH REPORTS
    output logic                  report_valid,
    input  logic                  report_ready,
    output acc_t                  report_acc,
    output logic [JOB_SLOT_W-1:0] report_slot,
    output tag_t                  report_tag
);

  // SLOT TABLES
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] occupied;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] doomed;  // occupied during a flush
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] reported;
  tag_t [NUM_ACCS-1:0][NUM_SLOTS-1:0] slot_tag;

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_slot_free
    assign slot_free[acc] = !(&occupied[acc]);
  end

  // lowest free slot of the committing accelerator
  always_comb begin
    commit_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (!occupied[commit_acc][slot]) begin
        commit_slot = JOB_SLOT_W'(slot);
      end
    end
  end

  logic allocate;
  assign allocate = commit_valid && !commit_drop && slot_free[commit_acc];

  // REPORT PICK
  // A slot counts as reported once its report is loaded, so the pick never waits on the tag state
  // port's arbiter.
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] candidate;
  logic [NUM_ACCS-1:0] acc_candidate;
  logic [ACC_W-1:0] pointer;
  acc_t next_acc;
  logic [JOB_SLOT_W-1:0] next_slot;
  logic load;

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      candidate[acc] = doomed[acc] & ~reported[acc];
      acc_candidate[acc] = (candidate[acc] != '0);
    end
  end

  always_comb begin
    next_acc = '0;
    for (int offset = NUM_ACCS - 1; offset >= 0; offset--) begin
      acc_t acc;
      acc = pointer + ACC_W'(offset);
      if (acc_candidate[acc]) begin
        next_acc = acc;
      end
    end
    next_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (candidate[next_acc][slot]) begin
        next_slot = JOB_SLOT_W'(slot);
      end
    end
  end

  assign load = !report_valid || report_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
    end else if (load) begin
      report_valid <= (acc_candidate != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      report_acc  <= next_acc;
      report_slot <= next_slot;
      report_tag  <= slot_tag[next_acc][next_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      doomed   <= '0;
      reported <= '0;
      pointer  <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (flushing[acc]) begin
          doomed[acc] <= doomed[acc] | occupied[acc];
        end
      end
      if (load && acc_candidate != '0) begin
        reported[next_acc][next_slot] <= 1'b1;
        pointer <= next_acc + 1'b1;
      end
      if (allocate) begin
        occupied[commit_acc][commit_slot] <= 1'b1;
      end
      if (release_valid) begin
        occupied[release_acc][release_slot] <= 1'b0;
        doomed[release_acc][release_slot]   <= 1'b0;
        reported[release_acc][release_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      slot_tag[commit_acc][commit_slot] <= commit_tag;
    end
  end

  // FLUSH CONTROL
  logic [NUM_ACCS-1:0] error_before;
  logic [NUM_ACCS-1:0] reset_before;
  logic [NUM_ACCS-1:0] reset_seen;
  logic [NUM_ACCS-1:0] reset_req;
  logic [NUM_ACCS-1:0] start;

  assign start = ~flushing & ((acc_error & ~error_before) | (acc_reset & ~reset_before)
      | flush_request);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= '1;
      reset_req <= '1;
      reset_seen <= '0;
      error_before <= '0;
      reset_before <= '0;
      flush_started <= '0;
    end else begin
      error_before  <= acc_error;
      reset_before  <= acc_reset;
      flush_started <= start;
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (start[acc]) begin
          flushing[acc]   <= 1'b1;
          reset_req[acc]  <= !acc_reset[acc];
          reset_seen[acc] <= acc_reset[acc];
        end else if (flushing[acc]) begin
          if (acc_reset[acc]) begin
            reset_req[acc]  <= 1'b0;
            reset_seen[acc] <= 1'b1;
          end else if (reset_seen[acc] && !acc_error[acc] && enable[acc]) begin
            flushing[acc]   <= 1'b0;
            reset_seen[acc] <= 1'b0;
          end
        end
      end
    end
  end

  // Held high through reset as well, before the first clock edge has loaded the flops.
  assign acc_reset_req = reset_req | {NUM_ACCS{!rst_n}};

endmodule
