// Proof checker of the tag state.
bind ytd_tile_tracker_state ytd_tile_tracker_state_proof_checker u_proof_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cas_valid       (b_valid),
    .cas_gen_checked (b_kind == EVENT_CHECK || b_kind == EVENT_END || b_kind == EVENT_TIMEOUT),
    .cas_tag         (b_tag),
    .cas_gen         (b_gen),
    .check_resp_valid(check_resp_valid),
    .check_resp_ok   (check_resp_ok),
    .free_next       (finish),
    .write           (write),
    .write_tag       (write_tag),
    .write_state     (write_record.state),
    .write_gen       (write_record.gen)
);
