// Proof checker of record order.
bind ytd_frame_sequencer ytd_frame_sequencer_order_proof_checker u_order_proof_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .stream_cfg        (cfg.stream_cfg),
    .context_busy      (status.context_busy),
    .check_resp_valid  (frame.check_resp_valid),
    .check_resp_ok     (frame.check_resp_ok),
    .check_resp_context(frame.check_resp_context),
    .done_valid        (frame.done_valid),
    .done_ready        (frame.done_ready),
    .done_context      (frame.done_context),
    .record_valid      (frame.record_valid),
    .record_ready      (frame.record_ready),
    .record_stream     (frame.record_data[0][16+:ytd_pkg::STREAM_W]),
    .record_frame      (frame.record_data[0][ytd_pkg::FRAME_W-1:0])
);
