// Checker of the dispatcher.
bind ytd_dispatcher ytd_dispatcher_checker #(
    .PLACE_COUNT_W(PLACE_COUNT_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_take  (commit_take),
    .commit_acc   (commit.acc),
    .commit_tag   (commit.tag),
    .commit_cells (commit.cells),
    .push_pending (push_pending),
    .read_tag     (read_header.tag_id.tag),
    .flushing     (flushing),
    .flush_next   (acc_status.flush_next),
    .flushing_last(flushing_last),
    .return_valid (return_valid),
    .cell_added   (cell_added),
    .cell_room    (cell_room),
    .cell_taken   (cell_taken),
    .job_credits  (job_credits),
    .cell_credits (cell_credits),
    .job_limit    (job_limit),
    .cell_limit   (cell_limit),
    .queue_room   (queue_room),
    .push_valid   (push_valid),
    .jobs_queued  (jobs_queued),
    .places_free  (places_free)
);
