// Tag state with one write port, every transition a compare-and-set on state and generation.
module ytd_tile_tracker_state
  import ytd_pkg::*;
  import ytd_tile_tracker_state_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMMITS, ALWAYS TAKEN
    input logic                  commit_valid,
    input logic                  commit_drop,
    input acc_t                  commit_acc,
    input tag_t                  commit_tag,
    input logic [JOB_SLOT_W-1:0] commit_slot,

    // GRANTS
    input  logic          grant_valid,
    input  tag_id_t       grant_tag_id,
    input  class_t        grant_class,
    output logic    [2:0] grant_backlog,

    // RESULT CHECK
    input  logic    check_valid,
    output logic    check_ready,
    input  tag_id_t check_tag_id,
    input  acc_t    check_acc,
    output logic    check_resp_valid,
    output logic    check_resp_ok,

    // RESULT END
    input  logic     end_valid,
    output logic     end_ready,
    input  tag_id_t  end_tag_id,
    input  tag_end_e end_reason,

    // FLUSH REPORTS
    input  logic                  flush_valid,
    output logic                  flush_ready,
    input  acc_t                  flush_acc,
    input  logic [JOB_SLOT_W-1:0] flush_slot,
    input  tag_t                  flush_tag,

    // MALFORMED TILES
    input  logic [NUM_PORTS-1:0] admit_end_valid,
    output logic [NUM_PORTS-1:0] admit_end_ready,
    input  tag_t [NUM_PORTS-1:0] admit_end_tag,

    // EGRESS EVENTS
    input  logic [NUM_ACCS-1:0] sent_valid,
    output logic [NUM_ACCS-1:0] sent_ready,
    input  tag_t [NUM_ACCS-1:0] sent_tag,
    input  gen_t [NUM_ACCS-1:0] sent_gen,
    input  logic [NUM_ACCS-1:0] discard_valid,
    output logic [NUM_ACCS-1:0] discard_ready,
    input  tag_t [NUM_ACCS-1:0] discard_tag,
    input  gen_t [NUM_ACCS-1:0] discard_gen,

    // TIMEOUTS
    input  logic [NUM_ACCS-1:0]                 timeout_valid,
    output logic [NUM_ACCS-1:0]                 timeout_ready,
    input  logic [NUM_ACCS-1:0][JOB_SLOT_W-1:0] timeout_slot,
    input  tag_t [NUM_ACCS-1:0]                 timeout_tag,
    input  gen_t [NUM_ACCS-1:0]                 timeout_gen,

    // OUTCOMES
    output logic                     free_valid,
    output tag_id_t                  free_tag,
    output class_t                   free_class,
    output logic                     slot_release_valid,
    output acc_t                     slot_release_acc,
    output logic    [JOB_SLOT_W-1:0] slot_release_slot,
    output logic    [  NUM_ACCS-1:0] abandon,
    output tag_id_t                  abandon_tag_id,
    output logic                     count_missing,
    output logic                     count_written,
    output logic                     count_cas_lost,
    output logic                     count_timeout
);

  typedef struct packed {
    tag_state_e state;
    gen_t gen;
    acc_t acc;
    logic [JOB_SLOT_W-1:0] slot;
    class_t tile_class;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);

  // REQUESTERS
  logic select_valid;
  event_e select_kind;
  tag_t select_tag;
  gen_t select_gen;
  acc_t select_acc;
  logic [JOB_SLOT_W-1:0] select_slot;
  class_t select_class;
  tag_end_e select_reason;
  // Pops and the check at the head are observed by the bound checker and the timeout tests only
  /* verilator lint_off UNUSEDSIGNAL */
  logic grant_pop;
  logic check_pop;
  tag_id_t check_head_tag_id;
  /* verilator lint_on UNUSEDSIGNAL */

  ytd_tile_tracker_state_requests u_requests (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit_valid     (commit_valid),
      .commit_drop      (commit_drop),
      .commit_acc       (commit_acc),
      .commit_tag       (commit_tag),
      .commit_slot      (commit_slot),
      .grant_valid      (grant_valid),
      .grant_tag_id     (grant_tag_id),
      .grant_class      (grant_class),
      .grant_backlog    (grant_backlog),
      .check_valid      (check_valid),
      .check_ready      (check_ready),
      .check_tag_id     (check_tag_id),
      .check_acc        (check_acc),
      .end_valid        (end_valid),
      .end_ready        (end_ready),
      .end_tag_id       (end_tag_id),
      .end_reason       (end_reason),
      .flush_valid      (flush_valid),
      .flush_ready      (flush_ready),
      .flush_acc        (flush_acc),
      .flush_slot       (flush_slot),
      .flush_tag        (flush_tag),
      .admit_end_valid  (admit_end_valid),
      .admit_end_ready  (admit_end_ready),
      .admit_end_tag    (admit_end_tag),
      .sent_valid       (sent_valid),
      .sent_ready       (sent_ready),
      .sent_tag         (sent_tag),
      .sent_gen         (sent_gen),
      .discard_valid    (discard_valid),
      .discard_ready    (discard_ready),
      .discard_tag      (discard_tag),
      .discard_gen      (discard_gen),
      .timeout_valid    (timeout_valid),
      .timeout_ready    (timeout_ready),
      .timeout_slot     (timeout_slot),
      .timeout_tag      (timeout_tag),
      .timeout_gen      (timeout_gen),
      .select_valid     (select_valid),
      .select_kind      (select_kind),
      .select_tag       (select_tag),
      .select_gen       (select_gen),
      .select_acc       (select_acc),
      .select_slot      (select_slot),
      .select_class     (select_class),
      .select_reason    (select_reason),
      .grant_pop        (grant_pop),
      .check_pop        (check_pop),
      .check_head_tag_id(check_head_tag_id)
  );

  // STAGE A, READ
  logic a_valid;
  event_e a_kind;
  tag_t a_tag;
  gen_t a_gen;
  acc_t a_acc;
  logic [JOB_SLOT_W-1:0] a_slot;
  class_t a_class;
  tag_end_e a_reason;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= select_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      a_kind <= select_kind;
      a_tag <= select_tag;
      a_gen <= select_gen;
      a_acc <= select_acc;
      a_slot <= select_slot;
      a_class <= select_class;
      a_reason <= select_reason;
    end
  end

  // TAG STATE RAM
  logic [NUM_TAGS-1:0] written;  // tag has a record in the RAM
  logic write;
  tag_t write_tag;
  record_t write_record;
  record_t read_record;

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(RECORD_W)
  ) u_state_ram (
      .clk       (clk),
      .write     (write),
      .write_addr(write_tag),
      .write_data(write_record),
      .read      (a_valid),
      .read_addr (a_tag),
      .read_data (read_record)
  );

  // The written flags are set one cycle after the record write, from registers, because the
  // write enable comes from the compare of the record read and would drive the enable of every
  // flag. A read in that cycle takes the flag from the held write.
  logic written_set;
  tag_t written_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      written_set <= 1'b0;
      written_tag <= '0;
    end else begin
      written_set <= write;
      written_tag <= write_tag;
      if (written_set) begin
        written[written_tag] <= 1'b1;
      end
    end
  end

  // STAGE B, COMPARE AND SET
  logic b_valid;
  event_e b_kind;
  tag_t b_tag;
  gen_t b_gen;
  acc_t b_acc;
  logic [JOB_SLOT_W-1:0] b_slot;
  class_t b_class;
  tag_end_e b_reason;
  logic b_written;

  logic b_follows;  // same tag as the request ahead of it
  logic last_write;
  record_t last_write_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_kind <= a_kind;
      b_tag <= a_tag;
      b_gen <= a_gen;
      b_acc <= a_acc;
      b_slot <= a_slot;
      b_class <= a_class;
      b_reason <= a_reason;
      b_written <= written[a_tag] || (written_set && (written_tag == a_tag));
      b_follows <= a_tag == b_tag;
    end
  end

  // A tag never written reads as free with generation zero, which is how the pool hands it out.
  // The tags of back-to-back requests are compared in stage A, so that no tag compare sits in
  // front of the record pick.
  record_t current;
  always_comb begin
    if (last_write && b_follows) begin
      current = last_write_record;
    end else if (b_written) begin
      current = read_record;
    end else begin
      current = '{state: TAG_FREE, gen: '0, acc: '0, slot: '0, tile_class: '0};
    end
  end

  logic held;  // dispatched or sent
  logic timed_out;
  logic holds_slot;
  logic same_gen;
  logic same_acc;
  logic same_slot;
  logic finish;
  logic lost;
  logic missing;
  logic quiet;  // ends a timed-out tag, already counted
  logic expire;
  logic [NUM_ACCS-1:0] abandon_next;

  assign held = (current.state == TAG_DISPATCHED) || (current.state == TAG_SENT);
  assign timed_out = current.state == TAG_TIMED_OUT;
  assign holds_slot = held || timed_out || (current.state == TAG_WRITING);
  assign same_gen = (current.gen == b_gen);
  assign same_acc = (current.acc == b_acc);
  assign same_slot = (current.slot == b_slot);

  always_comb begin
    write = 1'b0;
    write_record = current;
    finish = 1'b0;
    missing = 1'b1;
    lost = 1'b0;
    quiet = 1'b0;
    expire = 1'b0;
    abandon_next = '0;
    check_resp_valid = 1'b0;
    check_resp_ok = 1'b0;
    if (b_valid) begin
      unique case (b_kind)
        EVENT_GRANT: begin
          write = 1'b1;
          write_record = '{
              state: TAG_ADMITTED,
              gen: b_gen,
              acc: '0,
              slot: '0,
              tile_class: b_class
          };
        end
        EVENT_COMMIT: begin
          if (current.state == TAG_ADMITTED) begin
            write = 1'b1;
            write_record.state = TAG_DISPATCHED;
            write_record.acc = b_acc;
            write_record.slot = b_slot;
          end else begin
            lost = 1'b1;
          end
        end
        EVENT_DROP, EVENT_ADMIT_END: begin
          finish = (current.state == TAG_ADMITTED);
          lost   = !finish;
        end
        // A report of the accelerator port that finds its tile already taken on by a result, a
        // timeout or a flush, or its tag handed to a new tile, changes nothing and counts nothing.
        // A discarded tile never had its last beat taken, so only a dispatched one is its own.
        EVENT_SENT: begin
          if (current.state == TAG_DISPATCHED && same_gen && same_acc) begin
            write = 1'b1;
            write_record.state = TAG_SENT;
          end
        end
        EVENT_DISCARD: begin
          finish = (current.state == TAG_DISPATCHED) && same_gen && same_acc;
        end
        EVENT_CHECK: begin
          check_resp_valid = 1'b1;
          if (held && same_gen && same_acc) begin
            check_resp_ok = 1'b1;
            write = 1'b1;
            write_record.state = TAG_WRITING;
          end else if (timed_out && same_gen && same_acc) begin
            // The late result of a timed-out tile is refused and gives back its tag and slot
            finish = 1'b1;
            quiet  = 1'b1;
          end
        end
        EVENT_TIMEOUT: begin
          if (held && same_gen && same_acc && same_slot) begin
            expire = 1'b1;
            write = 1'b1;
            write_record.state = TAG_TIMED_OUT;
          end else begin
            lost = 1'b1;
          end
        end
        EVENT_END: begin
          finish = (current.state == TAG_WRITING) && same_gen;
          missing = (b_reason == END_MISSING);
          lost = !finish;
        end
        default: begin  // EVENT_FLUSH
          if (held && same_acc && same_slot) begin
            finish = 1'b1;
          end else if (timed_out && same_acc && same_slot) begin
            // Counted missing when it timed out
            finish = 1'b1;
            quiet  = 1'b1;
          end else if (current.state == TAG_WRITING && same_acc && same_slot) begin
            abandon_next[b_acc] = 1'b1;
          end else begin
            lost = 1'b1;
          end
        end
      endcase
      if (finish) begin
        write = 1'b1;
        write_record.state = TAG_FREE;
        write_record.gen = current.gen + 1'b1;
      end
    end
  end

  assign write_tag = b_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write <= 1'b0;
    end else begin
      last_write <= write;
    end
  end

  // Loaded in every cycle, because only last_write makes it count and the write decision is late
  always_ff @(posedge clk) begin
    last_write_record <= write_record;
  end

  // OUTCOMES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abandon <= '0;
    end else begin
      abandon <= abandon_next;
    end
  end

  always_ff @(posedge clk) begin
    abandon_tag_id <= '{gen: current.gen, tag: b_tag};
  end

  // The freed tag is registered here, one cycle after the record is written, so that the RAM
  // output does not reach the class counts of admission in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      free_valid <= finish;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      free_tag   <= '{gen: current.gen + 1'b1, tag: b_tag};
      free_class <= current.tile_class;
    end
  end

  // A commit that lost gives back the slot it was handed. The release is registered for the same
  // reason as the freed tag, and the slot stays occupied one cycle longer.
  logic release_next;
  acc_t release_acc_next;
  logic [JOB_SLOT_W-1:0] release_slot_next;

  always_comb begin
    release_next      = 1'b0;
    release_acc_next  = current.acc;
    release_slot_next = current.slot;
    if (finish && holds_slot) begin
      release_next = 1'b1;
    end else if (b_valid && b_kind == EVENT_COMMIT && lost) begin
      release_next      = 1'b1;
      release_acc_next  = b_acc;
      release_slot_next = b_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_release_valid <= 1'b0;
    end else begin
      slot_release_valid <= release_next;
    end
  end

  always_ff @(posedge clk) begin
    if (release_next) begin
      slot_release_acc  <= release_acc_next;
      slot_release_slot <= release_slot_next;
    end
  end

  assign count_missing  = (finish && missing && !quiet) || expire;
  assign count_written  = finish && !missing;
  assign count_cas_lost = lost;
  assign count_timeout  = expire;

endmodule
