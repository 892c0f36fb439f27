// Proof checker of the tag pool.
bind ytd_tile_tracker_pool ytd_tile_tracker_pool_proof_checker u_proof_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .available   (available),
    .head        (head),
    .take        (take),
    .return_valid(return_valid),
    .return_tag  (return_tag.tag),
    .free_valid  (free_valid),
    .free_tag    (free_tag)
);
