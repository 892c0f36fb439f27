// Checker of the queue manager.
bind ytd_queue_manager ytd_queue_manager_checker #(
    .JOB_DEPTH(JOB_DEPTH)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .enq_valid      (enq_valid),
    .enq_grant      (enq_grant),
    .enq_tag        (enq_tag),
    .enq_head_cell  (enq_head_cell),
    .abort_valid    (abort_valid),
    .abort_grant    (abort_grant),
    .abort_written  (abort_written),
    .abort_unwritten(abort_unwritten),
    .link_pending   (buffer_queue.link_pending),
    .commit_valid   (commit.valid),
    .commit_drop    (commit.drop),
    .commit_stream  (commit.stream),
    .commit_tag     (commit.tag),
    .head           (head.head),
    .queued         (head.queued),
    .drop_room      (head.drop_room),
    .list_count     (list_count),
    .second         (u_ready_lists.second),
    .refill_busy    (u_ready_lists.busy),
    .req_valid      (reserve.req_valid),
    .resp_valid     (reserve.resp_valid),
    .used           (used),
    .job_count      (job_count),
    .walk_valid     (buffer_queue.walk_valid),
    .walk_ready     (buffer_queue.walk_ready)
);
