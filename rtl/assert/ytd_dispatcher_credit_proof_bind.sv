// Proof checker of the dispatcher credits.
bind ytd_dispatcher ytd_dispatcher_credit_proof_checker u_credit_proof_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .acc_cfg           (cfg.acc_cfg),
    .flushing          (acc_status.flushing),
    .job_credits       (acc_status.job_credits),
    .cell_credits      (acc_status.cell_credits),
    .cell_credits_shown(acc_status.cell_credits_shown)
);
