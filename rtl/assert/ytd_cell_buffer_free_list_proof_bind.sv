// Proof checker of every free list.
bind ytd_cell_buffer_free_list ytd_cell_buffer_free_list_proof_checker u_proof_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pop         (pop),
    .head_valid  (head_valid),
    .head_row    (head_row),
    .push        (push),
    .push_row    (push_row),
    .free_rows   (free_rows),
    .fresh       (fresh),
    .write_ptr   (write_ptr),
    .read_ptr    (read_ptr),
    .stored      (stored),
    .refill_read (refill_read),
    .read_pending(read_pending),
    .read_data   (read_data),
    .rows        (u_rows.mem)
);
