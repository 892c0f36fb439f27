// Proof checker of the outstanding table.
bind ytd_result_writer_outstanding ytd_result_writer_outstanding_proof_checker u_proof_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .table_push     (table_push),
    .table_token    (table_entry.token),
    .table_send_done(table_entry.tile.send_done),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .done_valid     (done_valid),
    .done_ready     (done_ready)
);
