// Proof checker of the dispatcher credits.
bind ytd_dispatcher ytd_dispatcher_credit_proof_checker u_credit_proof_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .acc_cfg           (cfg.acc_cfg),
    .flushing          (acc_status.flushing),
    .flush_next        (acc_status.flush_next),
    .job_credits       (acc_status.job_credits),
    .cell_credits      (acc_status.cell_credits),
    .cell_credits_shown(acc_status.cell_credits_shown),
    .commit_take       (commit_take),
    .commit_acc        (commit.acc),
    .commit_cells      (commit.cells),
    .credit_valid      (credit_valid),
    .credit_jobs       (credit_jobs),
    .credit_cells      (credit_cells),
    .flush_credit_step (events[CNT_FLUSH_CREDIT]),
    .credit_error_step (events[CNT_CREDIT_ERROR])
);
