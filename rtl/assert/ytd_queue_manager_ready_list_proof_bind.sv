// Proof checker of the ready lists.
bind ytd_queue_manager_ready_lists ytd_queue_manager_ready_list_proof_checker u_proof_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .grant_valid (grant_valid),
    .grant_tag   (grant_tag),
    .grant_stream(grant_stream),
    .enq_valid   (enq_valid),
    .enq_tag     (enq_tag),
    .deq_valid   (deq_valid),
    .deq_stream  (deq_stream),
    .head        (head),
    .queued      (queued),
    .count       (count)
);
