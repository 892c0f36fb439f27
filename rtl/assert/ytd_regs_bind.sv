// Checker of the register block.
bind ytd_regs ytd_regs_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .irq_set      (status.irq_set),
    .irq_status   (irq_status),
    .irq_enable   (irq_enable),
    .flush_request(cfg.flush_request),
    .now          (now),
    .stream_q     (stream_q),
    .level_q      (level_q),
    .level_total  (u_tables.level_total)
);
