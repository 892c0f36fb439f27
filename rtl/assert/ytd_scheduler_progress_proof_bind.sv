// Proof checker of scheduler progress.
bind ytd_scheduler ytd_scheduler_progress_proof_checker u_progress_proof_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .head         (head.head),
    .class_cfg    (cfg.class_cfg),
    .acc_cfg      (cfg.acc_cfg),
    .stream_cfg   (cfg.stream_cfg),
    .now          (cfg.now),
    .window_seq   (status.window_seq),
    .frame_closed (status.frame_closed),
    .job_credits  (acc_status.job_credits),
    .cell_credits (acc_status.cell_credits),
    .queue_room   (acc_status.queue_room),
    .flushing     (acc_status.flushing),
    .flush_next   (acc_status.flush_next),
    .slot_free    (acc_status.slot_free),
    .commit_valid (commit.valid),
    .commit_drop  (commit.drop),
    .commit_stream(commit.stream),
    .commit_cells (commit.cells),
    .commit_class (commit.tile_class)
);
