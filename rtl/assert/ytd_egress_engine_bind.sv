// Checker of every egress engine.
bind ytd_egress_engine ytd_egress_engine_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (push_valid),
    .jobs_held      (jobs_held),
    .job_free       (job_free),
    .start_valid    (start_valid),
    .start_ready    (start_ready),
    .start_head_cell(start_head_cell),
    .start_cells    (start_cells),
    .cell_issue     (cell_issue),
    .word_valid     (word_valid),
    .sink_found     (sink_found),
    .fifo_push      (fifo_push),
    .fifo_pop       (fifo_pop),
    .fifo_count     (fifo_count),
    .words_in_flight(words_in_flight),
    .tvalid         (tvalid),
    .tready         (tready),
    .tdata          (tdata),
    .tkeep          (tkeep),
    .tlast          (tlast),
    .acc_reset      (acc_reset),
    .flushing       (flushing),
    .sent_valid     (sent_valid),
    .sent_ready     (sent_ready),
    .sent_tag       (sent_tag),
    .discard_valid  (discard_valid),
    .discard_ready  (discard_ready),
    .discard_tag    (discard_tag)
);
