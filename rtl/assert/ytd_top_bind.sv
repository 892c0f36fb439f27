// Binds the port-level checker to the top.
bind ytd_top ytd_top_checker u_top_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_tready    (in_tready),
    .acc_tvalid   (acc_tvalid),
    .res_tready   (res_tready),
    .acc_reset_req(acc_reset_req),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_bready (m_axi_bready),
    .pready       (pready),
    .irq          (irq),
    .head         (head_file.head),
    .head_closed  (u_scheduler.u_slack.head_closed),
    .ctx_state    (u_frame_sequencer.ctx_state),
    .ctx_opening  (u_frame_sequencer.ctx_opening),
    .grant_valid  (grant.valid),
    .grant_tag    (grant.tag_id.tag),
    .grant_stream (grant.desc.stream),
    .grant_slot   (grant.desc.frame[$clog2(ytd_pkg::CONTEXTS_PER_STREAM)-1:0])
);
