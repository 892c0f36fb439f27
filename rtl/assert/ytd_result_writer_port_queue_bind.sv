// Binds the port queue checker.
bind ytd_result_writer_port_queue ytd_result_writer_port_queue_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .queue_push  (queue_push),
    .queue_entry (queue_entry),
    .queue_stored(queue_stored),
    .queue_pop   (queue_pop),
    .queue_valid (queue_valid),
    .queue_head  (queue_head),
    .stored_token(entries[read_ptr].token),
    .head_killed (head_killed),
    .kill        (kill),
    .kill_set    (kill_set),
    .kill_id     (kill_id)
);
