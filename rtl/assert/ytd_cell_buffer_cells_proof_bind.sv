// Proof checker of the cells of every cell buffer.
bind ytd_cell_buffer ytd_cell_buffer_cells_proof_checker u_cells_proof_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .take                 (take),
    .take_cell            (take_cell),
    .port_first           (port_first),
    .free_head_valid      (free_head_valid),
    .free_head_row        (free_head_row),
    .follower_start_valid (follower_start_valid),
    .follower_start_ready (follower_start_ready),
    .follower_head_cell   (follower_head_cell),
    .follower_free        (follower_free),
    .follower_free_quarter(follower_free_quarter),
    .follower_free_row    (follower_free_row)
);
