// Checker of the frame sequencer's record engine.
bind ytd_frame_sequencer_records ytd_frame_sequencer_records_checker #(
    .RECORD_FIFO_DEPTH(RECORD_FIFO_DEPTH),
    .READ_STEPS       (READ_STEPS)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctx_quiet           (ctx_quiet),
    .ctx_close_time      (ctx_close_time),
    .ctx_written         (ctx_written),
    .rec_slots_valid     (rec_slots_valid),
    .rec_slots_context   ({rec_slots_stream, rec_slots_frame[SLOT_W-1:0]}),
    .rec_slots_close_time(rec_slots[rec_slots_frame[SLOT_W-1:0]].close_time),
    .rec_slots_written   (rec_slots[rec_slots_frame[SLOT_W-1:0]].written),
    .rec_fetch_valid     (rec_fetch_valid),
    .rec_start           (rec_start),
    .rec_context         (rec_context),
    .rec_close_time      (rec_fetch_header.close_time),
    .rec_written         (rec_fetch_header.written),
    .record_valid        (record_valid),
    .record_ready        (record_ready),
    .record_done         (record_done),
    .rec_fifo_full       (rec_fifo_full),
    .rec_fifo_count      (rec_fifo_count)
);
