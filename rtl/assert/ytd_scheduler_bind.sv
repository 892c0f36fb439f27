// Scheduler checker attached to every instance of the scheduler.
bind ytd_scheduler ytd_scheduler_checker #(
    .CARRY_STAGES(CARRY_STAGES)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .head            (head.head),
    .job_credits     (acc_status.job_credits),
    .cell_credits    (acc_status.cell_credits),
    .queue_room      (acc_status.queue_room),
    .flushing        (acc_status.flushing),
    .slot_free       (acc_status.slot_free),
    .acc_enable      (acc_enable),
    .commit_valid    (commit.valid),
    .commit_drop     (commit.drop),
    .commit_acc      (commit.acc),
    .commit_stream   (commit.stream),
    .commit_tag      (commit.tag),
    .commit_head_cell(commit.head_cell),
    .commit_cells    (commit.cells),
    .commit_class    (commit.tile_class),
    .read_valid      (read_valid),
    .read_acc        (read_acc),
    .mark_valid      (mark_valid),
    .mark_acc        (mark_acc),
    .leaf_stage_valid(leaf_stage_valid),
    .leaf_stage_acc  (leaf_stage_acc),
    .carry_valid     (carry_valid),
    .carry_acc       (carry_acc)
);
