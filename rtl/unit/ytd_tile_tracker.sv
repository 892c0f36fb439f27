// Tile tracker: tag pool, admission, tag state, job slots and accelerator flushes.
module ytd_tile_tracker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ytd_cfg_if.unit           cfg,
    ytd_admit_if.tracker      admit     [NUM_PORTS],
    ytd_grant_if.tracker      grant,
    ytd_reserve_if.tracker    reserve,
    ytd_window_if.tracker     window,
    ytd_commit_if.unit        commit,
    ytd_acc_status_if.tracker acc_status,
    ytd_sent_if.tracker       sent,
    ytd_result_if.tracker     result,

    input  logic       [NUM_ACCS-1:0] acc_error,
    input  logic       [NUM_ACCS-1:0] acc_reset,
    output logic       [NUM_ACCS-1:0] acc_reset_req,
    output count_vec_t                events
);

  // PORT ARRAYS
  logic [NUM_PORTS-1:0] req_valid;
  desc_t [NUM_PORTS-1:0] req_desc;
  logic [NUM_PORTS-1:0] resp_valid;
  admit_status_e resp_status;
  tag_id_t resp_tag_id;
  logic [NUM_PORTS-1:0] admit_end_valid;
  logic [NUM_PORTS-1:0] admit_end_ready;
  tag_t [NUM_PORTS-1:0] admit_end_tag;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_unpack
    assign req_valid[port] = admit[port].req_valid;
    assign req_desc[port] = admit[port].req_desc;
    assign admit_end_valid[port] = admit[port].end_valid;
    assign admit_end_tag[port] = admit[port].end_tag;
    assign admit[port].resp_valid = resp_valid[port];
    assign admit[port].resp_status = resp_status;
    assign admit[port].resp_tag_id = resp_tag_id;
    assign admit[port].end_ready = admit_end_ready[port];
  end

  logic [NUM_ACCS-1:0] acc_enable;
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc_enable
    assign acc_enable[acc] = cfg.acc_cfg[acc].enable;
  end

  // TAG POOL
  logic tag_available;
  tag_id_t tag_head;
  logic tag_take;
  logic tag_return_valid;
  tag_id_t tag_return;
  logic free_valid;
  tag_id_t free_tag;
  class_t free_class;

  ytd_tile_tracker_pool u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .available   (tag_available),
      .head        (tag_head),
      .take        (tag_take),
      .return_valid(tag_return_valid),
      .return_tag  (tag_return),
      .free_valid  (free_valid),
      .free_tag    (free_tag)
  );

  // ADMISSION
  logic [2:0] grant_backlog;
  logic admit_count;

  ytd_tile_tracker_admit u_admit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .class_cfg           (cfg.class_cfg),
      .min_estimate        (cfg.min_estimate),
      .now                 (cfg.now),
      .req_valid           (req_valid),
      .req_desc            (req_desc),
      .resp_valid          (resp_valid),
      .resp_status         (resp_status),
      .resp_tag_id         (resp_tag_id),
      .tag_available       (tag_available),
      .tag_head            (tag_head),
      .tag_take            (tag_take),
      .tag_return_valid    (tag_return_valid),
      .tag_return          (tag_return),
      .grant_backlog       (grant_backlog),
      .tag_end_valid       (free_valid),
      .tag_end_class       (free_class),
      .reserve_req_valid   (reserve.req_valid),
      .reserve_req_class   (reserve.req_class),
      .reserve_req_cells   (reserve.req_cells),
      .reserve_resp_valid  (reserve.resp_valid),
      .reserve_resp_status (reserve.resp_status),
      .release_valid       (reserve.release_valid),
      .release_class       (reserve.release_class),
      .release_cells       (reserve.release_cells),
      .window_req_valid    (window.req_valid),
      .window_req_stream   (window.req_stream),
      .window_req_frame    (window.req_frame),
      .window_resp_valid   (window.resp_valid),
      .window_resp_status  (window.resp_status),
      .window_resp_deadline(window.resp_deadline),
      .window_resp_seq     (window.resp_seq),
      .grant_valid         (grant.valid),
      .grant_tag_id        (grant.tag_id),
      .grant_desc          (grant.desc),
      .grant_frame_seq     (grant.frame_seq),
      .grant_deadline      (grant.deadline),
      .grant_late_time     (grant.late_time),
      .grant_admit_time    (grant.admit_time)
  );

  assign admit_count = grant.valid;

  // JOB SLOTS AND FLUSHES
  logic [JOB_SLOT_W-1:0] commit_slot;
  logic slot_release_valid;
  acc_t slot_release_acc;
  logic [JOB_SLOT_W-1:0] slot_release_slot;
  logic report_valid;
  logic report_ready;
  acc_t report_acc;
  logic [JOB_SLOT_W-1:0] report_slot;
  tag_t report_tag;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] slot_occupied;
  tag_t [NUM_ACCS-1:0][NUM_SLOTS-1:0] slot_tag;

  ytd_tile_tracker_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (acc_enable),
      .flush_request(cfg.flush_request),
      .acc_error    (acc_error),
      .acc_reset    (acc_reset),
      .acc_reset_req(acc_reset_req),
      .flushing     (acc_status.flushing),
      .flush_next   (acc_status.flush_next),
      .slot_free    (acc_status.slot_free),
      .commit_valid (commit.valid),
      .commit_drop  (commit.drop),
      .commit_acc   (commit.acc),
      .commit_tag   (commit.tag),
      .commit_slot  (commit_slot),
      .release_valid(slot_release_valid),
      .release_acc  (slot_release_acc),
      .release_slot (slot_release_slot),
      .report_valid (report_valid),
      .report_ready (report_ready),
      .report_acc   (report_acc),
      .report_slot  (report_slot),
      .report_tag   (report_tag),
      .occupied     (slot_occupied),
      .slot_tag     (slot_tag)
  );

  // TIMEOUTS
  logic [NUM_ACCS-1:0] timeout_valid;
  logic [NUM_ACCS-1:0] timeout_ready;
  logic [NUM_ACCS-1:0][JOB_SLOT_W-1:0] timeout_slot;
  tag_t [NUM_ACCS-1:0] timeout_tag;
  gen_t [NUM_ACCS-1:0] timeout_gen;

  ytd_tile_tracker_timer u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .timeout      (cfg.global_cfg.timeout),
      .port_ready   (result.port_ready),
      .sent_valid   (sent.sent_valid),
      .sent_ready   (sent.sent_ready),
      .sent_tag     (sent.sent_tag),
      .sent_gen     (sent.sent_gen),
      .header_valid (result.header_valid),
      .header_tag_id(result.header_tag_id),
      .occupied     (slot_occupied),
      .slot_tag     (slot_tag),
      .release_valid(slot_release_valid),
      .release_acc  (slot_release_acc),
      .release_slot (slot_release_slot),
      .timeout_valid(timeout_valid),
      .timeout_ready(timeout_ready),
      .timeout_slot (timeout_slot),
      .timeout_tag  (timeout_tag),
      .timeout_gen  (timeout_gen)
  );

  // TAG STATE
  logic count_missing;
  logic count_written;
  logic count_cas_lost;
  logic count_timeout;

  ytd_tile_tracker_state u_state (
      .clk               (clk),
      .rst_n             (rst_n),
      .commit_valid      (commit.valid),
      .commit_drop       (commit.drop),
      .commit_acc        (commit.acc),
      .commit_tag        (commit.tag),
      .commit_slot       (commit_slot),
      .grant_valid       (grant.valid),
      .grant_tag_id      (grant.tag_id),
      .grant_class       (grant.desc.tile_class),
      .grant_backlog     (grant_backlog),
      .check_valid       (result.check_valid),
      .check_ready       (result.check_ready),
      .check_tag_id      (result.check_tag_id),
      .check_acc         (result.check_acc),
      .check_resp_valid  (result.check_resp_valid),
      .check_resp_ok     (result.check_resp_ok),
      .end_valid         (result.end_valid),
      .end_ready         (result.end_ready),
      .end_tag_id        (result.end_tag_id),
      .end_reason        (result.end_reason),
      .flush_valid       (report_valid),
      .flush_ready       (report_ready),
      .flush_acc         (report_acc),
      .flush_slot        (report_slot),
      .flush_tag         (report_tag),
      .admit_end_valid   (admit_end_valid),
      .admit_end_ready   (admit_end_ready),
      .admit_end_tag     (admit_end_tag),
      .sent_valid        (sent.sent_valid),
      .sent_ready        (sent.sent_ready),
      .sent_tag          (sent.sent_tag),
      .sent_gen          (sent.sent_gen),
      .discard_valid     (sent.discard_valid),
      .discard_ready     (sent.discard_ready),
      .discard_tag       (sent.discard_tag),
      .discard_gen       (sent.discard_gen),
      .timeout_valid     (timeout_valid),
      .timeout_ready     (timeout_ready),
      .timeout_slot      (timeout_slot),
      .timeout_tag       (timeout_tag),
      .timeout_gen       (timeout_gen),
      .free_valid        (free_valid),
      .free_tag          (free_tag),
      .free_class        (free_class),
      .slot_release_valid(slot_release_valid),
      .slot_release_acc  (slot_release_acc),
      .slot_release_slot (slot_release_slot),
      .abandon           (result.abandon),
      .abandon_tag_id    (result.abandon_tag_id),
      .count_missing     (count_missing),
      .count_written     (count_written),
      .count_cas_lost    (count_cas_lost),
      .count_timeout     (count_timeout)
  );

  // EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      if (admit_count) begin
        events[CNT_ADMIT_TILES+32'(grant.desc.tile_class)] <= COUNT_STEP_W'(1);
        events[CNT_ADMIT_CELLS+32'(grant.desc.tile_class)] <= COUNT_STEP_W'(grant.desc.cells);
      end
      events[CNT_FLUSH] <= COUNT_STEP_W'($countones(acc_status.flush_next));
      events[CNT_MISSING] <= COUNT_STEP_W'(count_missing);
      events[CNT_WRITTEN] <= COUNT_STEP_W'(count_written);
      events[CNT_CAS_LOST] <= COUNT_STEP_W'(count_cas_lost);
      events[CNT_TIMEOUT] <= COUNT_STEP_W'(count_timeout);
    end
  end

endmodule
