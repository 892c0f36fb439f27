// Grant queue, check buffer and round robin of the requesters of the tag state port.
module ytd_tile_tracker_state_requests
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

    // EVENT TO THE READ STAGE
    output logic                      select_valid,
    output event_e                    select_kind,
    output tag_t                      select_tag,
    output gen_t                      select_gen,
    output acc_t                      select_acc,
    output logic     [JOB_SLOT_W-1:0] select_slot,
    output class_t                    select_class,
    output tag_end_e                  select_reason,
    output logic                      grant_pop,
    output logic                      check_pop,
    output tag_id_t                   check_head_tag_id
);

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
  logic check_head;
  logic check_tail;
  logic [1:0] check_count;
  logic check_pending;
  tag_id_t check_queue_tag_id[CHECK_DEPTH];
  acc_t check_queue_acc[CHECK_DEPTH];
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
  // the accelerators, then flush reports and result checks in turn, then the rest round robin.
  // Grants and the rest take turns, so each gets at least one in two cycles without a commit. The
  // requester served in a cycle is not chosen for the next one, because its next request is not
  // known yet.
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
  logic turn_flush;  // turn is the flush reports, in a flop of its own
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

  // CHECKS BEFORE FLUSH REPORTS
  // A flush report waits while a check of its accelerator is queued or offered by the writer.
  // Such a check had its header taken before the flush started, because the writer takes no
  // header of an accelerator in a flush, and it must find the tile as it was. The accelerators
  // of those checks are kept in a register, so the block adds only a select to the turn. The
  // register holds the queue after this cycle's push and pop and the check offered in this
  // cycle. A check offered for the first time in the next cycle had its header taken after the
  // start of every flush whose report is queued now, because a report comes three cycles after
  // its flush starts at the earliest.
  logic [NUM_ACCS-1:0] check_accs;
  logic [NUM_ACCS-1:0] check_accs_next;
  logic flush_blocked;
  logic turn_blocked;  // the flush turn finds a check of its accelerator
  logic check_owed;  // a flush report was served since the last check

  always_comb begin
    check_accs_next = '0;
    if ((check_count != '0) && !check_pop) begin
      check_accs_next[check_queue_acc[check_head]] = 1'b1;
    end
    if (check_count == 2'(CHECK_DEPTH)) begin
      check_accs_next[check_queue_acc[!check_head]] = 1'b1;
    end
    if (check_valid) begin
      check_accs_next[check_acc] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_accs <= '0;
      check_owed <= 1'b0;
      turn_blocked <= 1'b0;
    end else begin
      check_accs <= check_accs_next;
      turn_blocked <= check_accs_next[flush_acc];
      if (check_pop) begin
        check_owed <= 1'b0;
      end else if (flush_ready) begin
        check_owed <= 1'b1;
      end
    end
  end

  // A flush turn that finds a check of its accelerator is dropped, not held, so that the check
  // can take the next turn. The flag for the turn is registered from this cycle's report, which
  // is still the head in any cycle in which the turn is the flush reports, because a report
  // served in this cycle is not chosen for the next.
  assign flush_blocked = check_accs[flush_acc];

  assign others_served = !commit_valid && turn_valid && request[turn]
      && !(turn_flush && turn_blocked);
  assign grant_pop = !commit_valid && !others_served && (grant_count != '0);
  assign hold_turn = turn_valid && !others_served && request[turn] && !(turn_flush && turn_blocked);

  // The turn's requester is left out of the next choice whether or not it is served. A turn that
  // is not served either is held, so the choice is not taken, or has no request, or is a blocked
  // flush turn, whose report is left out by flush_blocked anyway. The mask then reads the turn
  // flops alone and not the served flag, which came through a pick of the requests.
  always_comb begin
    candidate = request;
    if (turn_valid) begin
      candidate[turn] = 1'b0;
    end
    if (flush_blocked) begin
      candidate[REQ_FLUSH] = 1'b0;
    end
    normal_candidate = candidate;
    normal_candidate[REQ_FLUSH] = 1'b0;
    normal_candidate[REQ_TIMEOUT+:NUM_ACCS] = '0;
  end

  // The round robin is two priority picks, one over the requesters at and above the pointer and
  // one over all, because a pick that rotates by the pointer is too slow behind the requests.
  logic [REQ_SPAN-1:0] upper_mask;
  logic [REQ_SPAN-1:0] normal_upper;
  logic [REQ_W-1:0] first_normal;
  logic [REQ_W-1:0] first_upper;

  assign upper_mask   = {REQ_SPAN{1'b1}} << pointer;
  assign normal_upper = normal_candidate & upper_mask;

  always_comb begin
    first_normal = '0;
    first_upper  = '0;
    for (int index = REQ_SPAN - 1; index >= 0; index--) begin
      if (normal_candidate[index]) begin
        first_normal = REQ_W'(index);
      end
      if (normal_upper[index]) begin
        first_upper = REQ_W'(index);
      end
    end
  end

  assign any_normal = normal_candidate != '0;
  assign normal_choice = (normal_upper != '0) ? first_upper : first_normal;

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

  // Checks and flush reports take turns while both wait, so a check is not held up by the
  // reports of other accelerators. A check owed a turn still leaves grants their share, and the
  // report yields to it meanwhile.
  logic check_first;
  logic flush_first;

  assign check_first = candidate[REQ_CHECK] && flush_valid && (flush_blocked
      || (check_owed && (grant_count_next == '0 || !others_last_next)));
  assign flush_first = candidate[REQ_FLUSH] && !(check_owed && candidate[REQ_CHECK]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_valid <= 1'b0;
      turn_flush <= 1'b0;
      turn <= '0;
      pointer <= '0;
      timeout_pointer <= '0;
      others_last <= 1'b0;
    end else begin
      others_last <= others_last_next;
      if (!hold_turn) begin
        turn_valid <= 1'b0;
        turn_flush <= 1'b0;
        if (any_timeout) begin
          turn_valid <= 1'b1;
          turn <= REQ_W'(REQ_TIMEOUT) + REQ_W'(timeout_choice);
          timeout_pointer <= timeout_choice + 1'b1;
        end else if (check_first) begin
          turn_valid <= 1'b1;
          turn <= REQ_W'(REQ_CHECK);
        end else if (flush_first) begin
          turn_valid <= 1'b1;
          turn_flush <= 1'b1;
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
        select_gen  = discard_gen[select_acc];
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

endmodule
