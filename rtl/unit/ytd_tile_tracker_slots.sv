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
    output logic [NUM_ACCS-1:0] flush_next,
    output logic [NUM_ACCS-1:0] slot_free,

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
    output tag_t                  report_tag,

    // SLOT TABLES FOR THE TIMER
    output logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] occupied,
    output tag_t [NUM_ACCS-1:0][NUM_SLOTS-1:0] slot_tag
);

  localparam int unsigned REPORT_DEPTH = 2;

  // SLOT TABLES
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] doomed;  // occupied during a flush
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] reported;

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
  // A slot counts as reported once its report is queued. The reports wait in a queue of two, which
  // the pick fills while it has room, so the pick never waits on the tag state port's arbiter. The
  // accelerator and its row of tags are taken one cycle ahead of the slot. Its candidates are looked
  // at again when the slot is picked, because a release or the report just queued may have taken
  // them. The tag of a candidate cannot change in between, because no commit goes to an
  // accelerator in a flush.
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] candidate;
  logic [NUM_ACCS-1:0] acc_candidate;
  logic [ACC_W-1:0] pointer;
  acc_t next_acc;
  logic pick_valid;
  acc_t pick_acc;
  tag_t [NUM_SLOTS-1:0] pick_tags;
  logic [NUM_SLOTS-1:0] pick_candidate;
  logic pick_found;
  logic [JOB_SLOT_W-1:0] next_slot;
  logic load;
  logic push;
  logic pop;
  logic [1:0] report_count;
  logic report_head;
  logic report_tail;
  acc_t queue_acc[REPORT_DEPTH];
  logic [JOB_SLOT_W-1:0] queue_slot[REPORT_DEPTH];
  tag_t queue_tag[REPORT_DEPTH];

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
  end

  assign load = report_count < 2'(REPORT_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_acc   <= '0;
      pointer    <= '0;
    end else if (load) begin
      pick_valid <= (acc_candidate != '0);
      pick_acc   <= next_acc;
      if (acc_candidate != '0) begin
        pointer <= next_acc + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      pick_tags <= slot_tag[next_acc];
    end
  end

  // SLOT PICK
  assign pick_candidate = candidate[pick_acc];
  assign pick_found = pick_valid && (pick_candidate != '0);

  always_comb begin
    next_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (pick_candidate[slot]) begin
        next_slot = JOB_SLOT_W'(slot);
      end
    end
  end

  // REPORT QUEUE
  assign push = load && pick_found;
  assign pop  = report_valid && report_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_count <= '0;
      report_head  <= 1'b0;
      report_tail  <= 1'b0;
    end else begin
      report_count <= report_count + 2'(push) - 2'(pop);
      if (push) begin
        report_tail <= !report_tail;
      end
      if (pop) begin
        report_head <= !report_head;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_acc[report_tail]  <= pick_acc;
      queue_slot[report_tail] <= next_slot;
      queue_tag[report_tail]  <= pick_tags[next_slot];
    end
  end

  assign report_valid = report_count != '0;
  assign report_acc   = queue_acc[report_head];
  assign report_slot  = queue_slot[report_head];
  assign report_tag   = queue_tag[report_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      doomed   <= '0;
      reported <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (flushing[acc]) begin
          doomed[acc] <= doomed[acc] | occupied[acc];
        end
      end
      if (push) begin
        reported[pick_acc][next_slot] <= 1'b1;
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
  // A cause is registered into flush_next, and the flush starts one cycle later. The scheduler
  // checks its turn conditions one cycle before the commit is on the bus, and the egress engine
  // loads a header beat one cycle before it is presented, so both need that cycle of notice.
  // A reset of the accelerator seen in the cycle of the cause or the next counts for the handshake.
  logic [NUM_ACCS-1:0] error_before;
  logic [NUM_ACCS-1:0] reset_before;
  logic [NUM_ACCS-1:0] reset_seen;
  logic [NUM_ACCS-1:0] reset_req;
  logic [NUM_ACCS-1:0] start;

  assign start = ~flushing & ~flush_next & ((acc_error & ~error_before)
      | (acc_reset & ~reset_before) | flush_request);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= '1;
      flush_next <= '0;
      reset_req <= '1;
      reset_seen <= '0;
      error_before <= '0;
      reset_before <= '0;
    end else begin
      error_before <= acc_error;
      reset_before <= acc_reset;
      flush_next   <= start;
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (start[acc]) begin
          reset_seen[acc] <= acc_reset[acc];
        end else if (flush_next[acc]) begin
          flushing[acc]   <= 1'b1;
          reset_req[acc]  <= !(acc_reset[acc] || reset_seen[acc]);
          reset_seen[acc] <= acc_reset[acc] || reset_seen[acc];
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
