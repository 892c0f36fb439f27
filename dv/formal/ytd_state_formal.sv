// Tag state with every request port free: stale, repeated and out-of-order requests included.
module ytd_state_formal
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  commit_valid,
    input logic                  commit_drop,
    input acc_t                  commit_acc,
    input tag_t                  commit_tag,
    input logic [JOB_SLOT_W-1:0] commit_slot,
    input logic                  grant_valid,
    input tag_id_t               grant_tag_id,
    input logic                  check_valid,
    input tag_id_t               check_tag_id,
    input acc_t                  check_acc,
    input logic                  end_valid,
    input tag_id_t               end_tag_id,
    input tag_end_e              end_reason,
    input logic                  flush_valid,
    input acc_t                  flush_acc,
    input logic [JOB_SLOT_W-1:0] flush_slot,
    input tag_t                  flush_tag,
    input logic [NUM_PORTS-1:0]  admit_end_valid,
    input tag_t [NUM_PORTS-1:0]  admit_end_tag,
    input logic [NUM_ACCS-1:0]   sent_valid,
    input tag_t [NUM_ACCS-1:0]   sent_tag,
    input logic [NUM_ACCS-1:0]   discard_valid,
    input tag_t [NUM_ACCS-1:0]   discard_tag,
    input gen_t [NUM_ACCS-1:0]   discard_gen,
    input logic [NUM_ACCS-1:0]   timeout_valid,
    input logic [NUM_ACCS-1:0][JOB_SLOT_W-1:0] timeout_slot,
    input tag_t [NUM_ACCS-1:0]   timeout_tag,
    input gen_t [NUM_ACCS-1:0]   timeout_gen
);

  logic [2:0] grant_backlog;
  logic check_ready;
  logic check_resp_valid;
  logic check_resp_ok;
  logic end_ready;
  logic flush_ready;
  logic [NUM_PORTS-1:0] admit_end_ready;
  logic [NUM_ACCS-1:0] sent_ready;
  logic [NUM_ACCS-1:0] discard_ready;
  logic [NUM_ACCS-1:0] timeout_ready;
  logic free_valid;
  tag_id_t free_tag;
  class_t free_class;
  logic slot_release_valid;
  acc_t slot_release_acc;
  logic [JOB_SLOT_W-1:0] slot_release_slot;
  logic [NUM_ACCS-1:0] abandon;
  tag_id_t abandon_tag_id;
  logic count_missing;
  logic count_written;
  logic count_cas_lost;
  logic count_timeout;

  ytd_tile_tracker_state u_state (
      .clk               (clk),
      .rst_n             (rst_n),
      .commit_valid      (commit_valid),
      .commit_drop       (commit_drop),
      .commit_acc        (commit_acc),
      .commit_tag        (commit_tag),
      .commit_slot       (commit_slot),
      .grant_valid       (grant_valid),
      .grant_tag_id      (grant_tag_id),
      .grant_class       ('0),
      .grant_backlog     (grant_backlog),
      .check_valid       (check_valid),
      .check_ready       (check_ready),
      .check_tag_id      (check_tag_id),
      .check_acc         (check_acc),
      .check_resp_valid  (check_resp_valid),
      .check_resp_ok     (check_resp_ok),
      .end_valid         (end_valid),
      .end_ready         (end_ready),
      .end_tag_id        (end_tag_id),
      .end_reason        (end_reason),
      .flush_valid       (flush_valid),
      .flush_ready       (flush_ready),
      .flush_acc         (flush_acc),
      .flush_slot        (flush_slot),
      .flush_tag         (flush_tag),
      .admit_end_valid   (admit_end_valid),
      .admit_end_ready   (admit_end_ready),
      .admit_end_tag     (admit_end_tag),
      .sent_valid        (sent_valid),
      .sent_ready        (sent_ready),
      .sent_tag          (sent_tag),
      .discard_valid     (discard_valid),
      .discard_ready     (discard_ready),
      .discard_tag       (discard_tag),
      .discard_gen       (discard_gen),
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
      .abandon           (abandon),
      .abandon_tag_id    (abandon_tag_id),
      .count_missing     (count_missing),
      .count_written     (count_written),
      .count_cas_lost    (count_cas_lost),
      .count_timeout     (count_timeout)
  );

  // RESET
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (first == !rst_n);
  end

  // The grant queue holds four grants, and the tracker grants only with room in it
  always_comb begin
    if (rst_n) begin
      assume (!grant_valid || grant_backlog < 3'd4);
    end
  end

endmodule
