// Tag state with one write port, every transition a compare-and-set on state and generation.
module ytd_tile_tracker_state
  import ytd_pkg::*;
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

  typedef enum logic [3:0] {
    EVENT_COMMIT,
    EVENT_DROP,
    EVENT_GRANT,
    EVENT_CHECK,
    EVENT_END,
    EVENT_FLUSH,
    EVENT_ADMIT_END,
    EVENT_SENT,
    EVENT_DISCARD,
    EVENT_TIMEOUT
  } event_e;

  typedef struct packed {
    tag_state_e state;
    gen_t gen;
    acc_t acc;
    logic [JOB_SLOT_W-1:0] slot;
    class_t tile_class;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);
  localparam int unsigned GRANT_DEPTH = 4;
  localparam int unsigned GRANT_POINTER_W = 2;

  // Requesters after the commit and grant queue, served round robin
  localparam int unsigned REQ_CHECK = 0;
  localparam int unsigned REQ_END = 1;
  localparam int unsigned REQ_FLUSH = 2;
  localparam int unsigned REQ_ADMIT = 3;
  localparam int unsigned REQ_SENT = REQ_ADMIT + NUM_PORTS;
  localparam int unsigned REQ_DISCARD = REQ_SENT + NUM_ACCS;
  localparam int unsigned REQ_TIMEOUT = REQ_DISCARD + NUM_ACCS;
  localparam int unsigned NUM_REQS = REQ_TIMEOUT + NUM_ACCS;
  localparam int unsigned REQ_W = $clog2(NUM_REQS);
  localparam int unsigned REQ_SPAN = 2 ** REQ_W;  // requester slots, unused ones never request

  // GRANT QUEUE
  tag_id_t grant_queue_tag[GRANT_DEPTH];
  class_t grant_queue_class[GRANT_DEPTH];
  logic [GRANT_POINTER_W-1:0] grant_write_pointer;
  logic [GRANT_POINTER_W-1:0] grant_read_pointer;
  logic [2:0] grant_count;
  logic grant_pop;

  assign grant_backlog = grant_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_write_pointer <= '0;
      grant_read_pointer <= '0;
      grant_count <= '0;
    end else begin
      if (grant_valid) begin
        grant_write_pointer <= grant_write_pointer + 1'b1;
      end
      if (grant_pop) begin
        grant_read_pointer <= grant_read_pointer + 1'b1;
      end
      grant_count <= grant_count + 3'(grant_valid) - 3'(grant_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      grant_queue_tag[grant_write_pointer]   <= grant_tag_id;
      grant_queue_class[grant_write_pointer] <= grant_class;
    end
  end

  // CHECK BUFFER
  // Result checks wait in a queue of two, whose ready is a register. The writer's result port
  // takes a header in the cycle its check is accepted, so a ready from the arbiter would run from
  // the round robin pointer to res_tready in one cycle.
  localparam int unsigned CHECK_DEPTH = 2;

  logic check_push;
  logic check_pop;
  logic check_head;
  logic check_tail;
  logic [1:0] check_count;
  logic check_pending;
  tag_id_t check_queue_tag_id[CHECK_DEPTH];
  acc_t check_queue_acc[CHECK_DEPTH];
  tag_id_t check_head_tag_id;
  acc_t check_head_acc;

  assign check_ready = check_count != 2'(CHECK_DEPTH);
  assign check_push = check_valid && check_ready;
  assign check_pending = check_count != '0;
  assign check_head_tag_id = check_queue_tag_id[check_head];
  assign check_head_acc = check_queue_acc[check_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_head  <= 1'b0;
      check_tail  <= 1'b0;
      check_count <= '0;
    end else begin
      check_count <= check_count + 2'(check_push) - 2'(check_pop);
      if (check_push) begin
        check_tail <= !check_tail;
      end
      if (check_pop) begin
        check_head <= !check_head;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_push) begin
      check_queue_tag_id[check_tail] <= check_tag_id;
      check_queue_acc[check_tail] <= check_acc;
    end
  end

  // ARBITRATION
  // Commits cannot wait and always take the port. Every other requester is chosen one cycle
  // ahead into a registered turn, so that no ready and no event field waits on a round robin in
  // the cycle it is used. A turn that meets a commit is held. Timeouts go first, round robin over
  // the accelerators, then flush reports, then the rest round robin. Grants and the rest take
  // turns, so each gets at least one in two cycles without a commit. The requester served in a
  // cycle is not chosen for the next one, because its next request is not known yet.
  logic [REQ_SPAN-1:0] request;
  logic [REQ_SPAN-1:0] candidate;
  logic [REQ_SPAN-1:0] normal_candidate;
  logic [REQ_SPAN-1:0] served;
  logic [REQ_W-1:0] pointer;
  logic [ACC_W-1:0] timeout_pointer;
  logic [REQ_W-1:0] normal_choice;
  logic [ACC_W-1:0] timeout_choice;
  logic any_normal;
  logic any_timeout;
  logic turn_valid;
  logic [REQ_W-1:0] turn;
  logic hold_turn;
  logic others_served;
  logic others_last;  // the last cycle without a commit served the rest, not a grant
  logic others_last_next;
  logic [2:0] grant_count_next;

  always_comb begin
    request = '0;
    request[REQ_CHECK] = check_pending;
    request[REQ_END] = end_valid;
    request[REQ_FLUSH] = flush_valid;
    for (int port = 0; port < NUM_PORTS; port++) begin
      request[REQ_ADMIT+port] = admit_end_valid[port];
    end
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      request[REQ_SENT+acc] = sent_valid[acc];
      request[REQ_DISCARD+acc] = discard_valid[acc];
      request[REQ_TIMEOUT+acc] = timeout_valid[acc];
    end
  end

  assign others_served = !commit_valid && turn_valid && request[turn];
  assign grant_pop = !commit_valid && !others_served && (grant_count != '0);
  assign hold_turn = turn_valid && !others_served && request[turn];

  always_comb begin
    candidate = request;
    if (others_served) begin
      candidate[turn] = 1'b0;
    end
    normal_candidate = candidate;
    normal_candidate[REQ_FLUSH] = 1'b0;
    normal_candidate[REQ_TIMEOUT+:NUM_ACCS] = '0;
  end

  always_comb begin
    normal_choice = '0;
    any_normal = 1'b0;
    for (int offset = REQ_SPAN - 1; offset >= 0; offset--) begin
      logic [REQ_W-1:0] index;
      index = pointer + REQ_W'(offset);
      if (normal_candidate[index]) begin
        normal_choice = index;
        any_normal = 1'b1;
      end
    end
  end

  always_comb begin
    timeout_choice = '0;
    any_timeout = 1'b0;
    for (int offset = NUM_ACCS - 1; offset >= 0; offset--) begin
      logic [ACC_W-1:0] acc;
      acc = timeout_pointer + ACC_W'(offset);
      if (candidate[REQ_TIMEOUT+32'(acc)]) begin
        timeout_choice = acc;
        any_timeout = 1'b1;
      end
    end
  end

  assign grant_count_next = grant_count + 3'(grant_valid) - 3'(grant_pop);
  assign others_last_next = others_served || (others_last && !grant_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_valid <= 1'b0;
      turn <= '0;
      pointer <= '0;
      timeout_pointer <= '0;
      others_last <= 1'b0;
    end else begin
      others_last <= others_last_next;
      if (!hold_turn) begin
        turn_valid <= 1'b0;
        if (any_timeout) begin
          turn_valid <= 1'b1;
          turn <= REQ_W'(REQ_TIMEOUT) + REQ_W'(timeout_choice);
          timeout_pointer <= timeout_choice + 1'b1;
        end else if (candidate[REQ_FLUSH]) begin
          turn_valid <= 1'b1;
          turn <= REQ_W'(REQ_FLUSH);
        end else if (any_normal && (grant_count_next == '0 || !others_last_next)) begin
          turn_valid <= 1'b1;
          turn <= normal_choice;
          pointer <= normal_choice + 1'b1;
        end
      end
    end
  end

  always_comb begin
    served = '0;
    served[turn] = others_served;
  end

  assign check_pop = served[REQ_CHECK];
  assign end_ready = served[REQ_END];
  assign flush_ready = served[REQ_FLUSH];
  assign admit_end_ready = served[REQ_ADMIT+:NUM_PORTS];
  assign sent_ready = served[REQ_SENT+:NUM_ACCS];
  assign discard_ready = served[REQ_DISCARD+:NUM_ACCS];
  assign timeout_ready = served[REQ_TIMEOUT+:NUM_ACCS];

  // EVENT SELECT
  logic select_valid;
  event_e select_kind;
  tag_t select_tag;
  gen_t select_gen;
  acc_t select_acc;
  logic [JOB_SLOT_W-1:0] select_slot;
  class_t select_class;
  tag_end_e select_reason;

  always_comb begin
    select_valid = 1'b1;
    select_kind = EVENT_CHECK;
    select_tag = '0;
    select_gen = '0;
    select_acc = '0;
    select_slot = '0;
    select_class = '0;
    select_reason = END_WRITTEN;
    if (commit_valid) begin
      select_kind = commit_drop ? EVENT_DROP : EVENT_COMMIT;
      select_tag  = commit_tag;
      select_acc  = commit_acc;
      select_slot = commit_slot;
    end else if (others_served) begin
      if (32'(turn) == REQ_CHECK) begin
        select_kind = EVENT_CHECK;
        select_tag  = check_head_tag_id.tag;
        select_gen  = check_head_tag_id.gen;
        select_acc  = check_head_acc;
      end else if (32'(turn) == REQ_END) begin
        select_kind   = EVENT_END;
        select_tag    = end_tag_id.tag;
        select_gen    = end_tag_id.gen;
        select_reason = end_reason;
      end else if (32'(turn) == REQ_FLUSH) begin
        select_kind = EVENT_FLUSH;
        select_tag  = flush_tag;
        select_acc  = flush_acc;
        select_slot = flush_slot;
      end else if (32'(turn) < REQ_SENT) begin
        select_kind = EVENT_ADMIT_END;
        select_tag  = admit_end_tag[PORT_W'(32'(turn)-REQ_ADMIT)];
      end else if (32'(turn) < REQ_DISCARD) begin
        select_kind = EVENT_SENT;
        select_acc  = acc_t'(32'(turn) - REQ_SENT);
        select_tag  = sent_tag[select_acc];
        select_gen  = sent_gen[select_acc];
      end else if (32'(turn) < REQ_TIMEOUT) begin
        select_kind = EVENT_DISCARD;
        select_acc  = acc_t'(32'(turn) - REQ_DISCARD);
        select_tag  = discard_tag[select_acc];
      end else begin
        select_kind = EVENT_TIMEOUT;
        select_acc  = acc_t'(32'(turn) - REQ_TIMEOUT);
        select_tag  = timeout_tag[select_acc];
        select_gen  = timeout_gen[select_acc];
        select_slot = timeout_slot[select_acc];
      end
    end else if (grant_pop) begin
      select_kind  = EVENT_GRANT;
      select_tag   = grant_queue_tag[grant_read_pointer].tag;
      select_gen   = grant_queue_tag[grant_read_pointer].gen;
      select_class = grant_queue_class[grant_read_pointer];
    end else begin
      select_valid = 1'b0;
    end
  end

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (write) begin
      written[write_tag] <= 1'b1;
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

  logic last_write;
  tag_t last_write_tag;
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
      b_written <= written[a_tag];
    end
  end

  // A tag never written reads as free with generation zero, which is how the pool hands it out.
  record_t current;
  always_comb begin
    if (last_write && last_write_tag == b_tag) begin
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
        EVENT_SENT: begin
          if (current.state == TAG_DISPATCHED && same_gen && same_acc) begin
            write = 1'b1;
            write_record.state = TAG_SENT;
          end else if (!(current.state == TAG_WRITING && same_gen && same_acc)) begin
            // A result taken before the tile's last beat leaves nothing to do
            lost = 1'b1;
          end
        end
        EVENT_DISCARD: begin
          finish = held && same_acc;
          lost   = !finish;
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

  // Loaded in every cycle, because only last_write makes them count and the write decision is late
  always_ff @(posedge clk) begin
    last_write_tag <= write_tag;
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
