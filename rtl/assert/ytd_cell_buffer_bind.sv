// Checker of the cell buffer.
bind ytd_cell_buffer ytd_cell_buffer_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .window_step          (phase[1:0]),
    .port_valid           (port_valid),
    .port_first           (port_first),
    .port_class           (port_class),
    .port_data            (port_data),
    .take                 (take),
    .link_valid           (link_valid),
    .free_pop             (free_pop),
    .free_head_valid      (free_head_valid),
    .free_push            (free_push),
    .free_rows            (free_rows),
    .follower_start_valid (follower_start_valid),
    .follower_start_ready (follower_start_ready),
    .follower_head_cell   (follower_head_cell),
    .follower_cells       (follower_cells),
    .follower_free        (follower_free),
    .follower_free_quarter(follower_free_quarter),
    .follower_word_valid  (follower_word_valid),
    .follower_word_last   (follower_word_last)
);
