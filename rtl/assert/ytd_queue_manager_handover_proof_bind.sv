// Proof checker of tile hand-over.
bind ytd_queue_manager ytd_queue_manager_handover_proof_checker #(
    .JOB_DEPTH(JOB_DEPTH)
) u_handover_proof_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .grant_valid    (grant.valid),
    .grant_tag      (grant.tag_id.tag),
    .grant_stream   (grant.desc.stream),
    .grant_cells    (grant.desc.cells),
    .enq_valid      (enq_valid),
    .enq_grant      (enq_grant),
    .enq_tag        (enq_tag),
    .enq_head_cell  (enq_head_cell),
    .abort_valid    (abort_valid),
    .abort_grant    (abort_grant),
    .abort_head_cell(abort_head_cell),
    .abort_written  (abort_written),
    .commit_valid   (commit.valid),
    .commit_drop    (commit.drop),
    .commit_stream  (commit.stream),
    .head           (head.head),
    .queued         (head.queued),
    .walk_valid     (buffer_queue.walk_valid),
    .walk_ready     (buffer_queue.walk_ready),
    .walk_head_cell (buffer_queue.walk_head_cell),
    .walk_cells     (buffer_queue.walk_cells)
);
