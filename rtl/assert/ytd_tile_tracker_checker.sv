// Assertions on the tile tracker's handshakes, tag ownership and queues.
module ytd_tile_tracker_checker
  import ytd_pkg::*;
  import ytd_tile_tracker_state_pkg::*;
#(
    // Requester slots of the tag state port, sized as in its round robin
    parameter int unsigned STATE_TURN_W = $clog2(3 + NUM_PORTS + 3 * NUM_ACCS)
) (
    input logic clk,
    input logic rst_n,

    // ADMISSION
    input logic          [NUM_PORTS-1:0] req_valid,
    input desc_t         [NUM_PORTS-1:0] req_desc,
    input logic          [NUM_PORTS-1:0] resp_valid,
    input admit_status_e                 resp_status,
    input tag_id_t                       resp_tag_id,
    input logic          [NUM_PORTS-1:0] admit_end_valid,
    input logic          [NUM_PORTS-1:0] admit_end_ready,
    input tag_t          [NUM_PORTS-1:0] admit_end_tag,
    input logic                          reserve_req_valid,
    input logic                          reserve_resp_valid,
    input logic                          window_req_valid,
    input logic                          window_resp_valid,
    input frame_seq_t                    window_resp_seq,
    input logic                          grant_valid,
    input tag_id_t                       grant_tag_id,
    input logic          [          1:0] grant_frame_slot,  // frame number mod 4
    input frame_seq_t                    grant_frame_seq,

    // TAG LIFE
    input logic free_valid,
    input tag_t free_tag,
    input logic commit_valid,
    input logic commit_drop,
    input acc_t commit_acc,

    // RESULT WRITER
    input logic    check_valid,
    input logic    check_ready,
    input tag_id_t check_tag_id,
    input acc_t    check_acc,
    input logic    check_resp_valid,
    input logic    check_pop,
    input logic    end_valid,
    input logic    end_ready,
    input tag_id_t end_tag_id,

    // DISPATCHER
    input logic [NUM_ACCS-1:0] sent_valid,
    input logic [NUM_ACCS-1:0] sent_ready,
    input tag_t [NUM_ACCS-1:0] sent_tag,
    input gen_t [NUM_ACCS-1:0] sent_gen,
    input logic [NUM_ACCS-1:0] discard_valid,
    input logic [NUM_ACCS-1:0] discard_ready,
    input tag_t [NUM_ACCS-1:0] discard_tag,
    input gen_t [NUM_ACCS-1:0] discard_gen,

    // ACCELERATORS
    input logic [NUM_ACCS-1:0] flushing,
    input logic [NUM_ACCS-1:0] slot_free,
    input logic [NUM_ACCS-1:0] acc_reset_req,

    // TIMEOUTS
    input logic [NUM_ACCS-1:0]                 timeout_valid,
    input logic [NUM_ACCS-1:0]                 timeout_ready,
    input logic [NUM_ACCS-1:0][JOB_SLOT_W-1:0] timeout_slot,
    input tag_t [NUM_ACCS-1:0]                 timeout_tag,
    input logic [NUM_ACCS-1:0][ NUM_SLOTS-1:0] slot_occupied,
    input logic [NUM_ACCS-1:0][ NUM_SLOTS-1:0] slot_waiting,
    input tag_t [NUM_ACCS-1:0][ NUM_SLOTS-1:0] slot_tag,

    // TIMER
    input time_t                                          timeout,
    input time_t [NUM_ACCS-1:0]                           port_time,
    input time_t [NUM_ACCS-1:0]                           port_flip,
    input logic  [NUM_ACCS-1:0]                           port_ready,
    input logic                                           state_read,
    input tag_t                                           state_read_tag,
    input logic                                           state_read_written,
    input time_t [NUM_ACCS-1:0][ NUM_SLOTS-1:0]           wait_start,
    input gen_t  [NUM_ACCS-1:0][ NUM_SLOTS-1:0]           wait_gen,
    input logic  [NUM_ACCS-1:0][ NUM_SLOTS-1:0]           slot_answered,
    input logic  [NUM_ACCS-1:0][ NUM_SLOTS-1:0]           release_pending,
    input gen_t  [NUM_ACCS-1:0][ NUM_SLOTS-1:0]           answer_gen,
    input logic  [NUM_ACCS-1:0][           1:0]           request_valid,
    input logic  [NUM_ACCS-1:0][           1:0][JOB_SLOT_W-1:0] request_slot,
    input logic  [NUM_ACCS-1:0]                           header_valid,
    input tag_id_t [NUM_ACCS-1:0]                         header_tag_id,
    input logic    [NUM_ACCS-1:0]                         timer_fire,
    input logic    [NUM_ACCS-1:0][JOB_SLOT_W-1:0]         timer_pick_slot,
    input logic    [NUM_ACCS-1:0]                         timer_pick_touched,
    input logic    [NUM_ACCS-1:0][ NUM_SLOTS-1:0]         timer_start_hit,
    input logic    [NUM_ACCS-1:0][ NUM_SLOTS-1:0]         timer_stop_ends,

    // TAG STATE PORT
    input logic       cas_valid,
    input event_e     cas_kind,
    input tag_t       cas_tag,
    input tag_state_e cas_state,
    input gen_t       cas_gen,
    input acc_t       cas_acc,
    input acc_t       cas_record_acc,
    input logic       state_write,
    input tag_t       state_write_tag,
    input tag_state_e state_write_state,
    input gen_t       state_write_gen,
    input acc_t       state_write_acc,
    input logic       count_cas_lost,
    input logic                         state_turn_valid,
    input logic [   STATE_TURN_W-1:0]   state_turn,
    input logic [2**STATE_TURN_W-1:0]   state_request,

    // INTERNAL QUEUES
    input logic       return_push,
    input logic       return_pop,
    input logic [2:0] return_count,
    input logic       stage_push,
    input logic       stage_pop,
    input logic [2:0] stage_count,
    input logic       grant_pop,
    input logic [2:0] grant_backlog,
    input logic       report_push,
    input logic       report_pop,
    input logic [1:0] report_count,
    input logic       report_valid,
    input logic       report_ready,
    input tag_t       report_tag,
    input acc_t       report_acc,

    // ABANDONS
    input logic [NUM_ACCS-1:0] abandon
);

  // TAGS IN USE
  logic [NUM_TAGS-1:0] in_use;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      if (free_valid) begin
        in_use[free_tag] <= 1'b0;
      end
      if (grant_valid) begin
        in_use[grant_tag_id.tag] <= 1'b1;
      end
    end
  end

  a_grant_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !in_use[grant_tag_id.tag])
  else $error("tag %0d granted while in use", grant_tag_id.tag);

  a_end_used_tag :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> in_use[free_tag])
  else $error("tag %0d ended while free", free_tag);

  a_free_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && free_valid |-> grant_tag_id.tag != free_tag);

  // ADMISSION
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(resp_valid));

  a_grant_is_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> resp_valid != '0 && resp_status == ADMIT_OK && resp_tag_id == grant_tag_id);

  a_ok_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid != '0 && resp_status == ADMIT_OK |-> grant_valid);

  a_reserve_answer :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_req_valid |=> reserve_resp_valid);

  a_window_answer :
  assert property (@(posedge clk) disable iff (!rst_n) window_req_valid |=> window_resp_valid);

  // The sequence number of a grant is the window answer of the cycle before, and its low bits
  // name the same context as the frame number
  a_grant_seq_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> grant_frame_seq == $past(window_resp_seq))
  else $error("tag %0d granted with sequence number %0h", grant_tag_id.tag, grant_frame_seq);

  a_grant_seq_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> grant_frame_seq[1:0] == grant_frame_slot)
  else
    $error(
        "tag %0d: sequence number %0h for a frame in context slot %0d", grant_tag_id.tag,
        grant_frame_seq, grant_frame_slot
    );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_response_to_request :
    assert property (@(posedge clk) disable iff (!rst_n) resp_valid[port] |-> req_valid[port]);

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && !resp_valid[port] |=> req_valid[port] && $stable(
        req_desc[port]
    ));

    a_admit_end_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        admit_end_valid[port] && !admit_end_ready[port]
        |=> admit_end_valid[port] && $stable(
        admit_end_tag[port]
    ));
  end

  // RESULT WRITER
  a_check_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid && !check_ready |=> check_valid && $stable(
      check_tag_id
  ) && $stable(
      check_acc
  ));

  // Checks wait in a queue of two and then go through the two stages of the tag state port
  localparam int unsigned CHECKS_OPEN_MAX = 4;

  logic [2:0] checks_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checks_open <= '0;
    end else begin
      checks_open <= checks_open + 3'(check_valid && check_ready) - 3'(check_resp_valid);
    end
  end

  a_check_answer_only :
  assert property (@(posedge clk) disable iff (!rst_n) check_resp_valid |-> checks_open != '0);

  a_checks_open_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) checks_open <= 3'(CHECKS_OPEN_MAX));

  a_end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_ready |=> end_valid && $stable(
      end_tag_id
  ));

  // DISPATCHER AND ACCELERATORS
  a_commit_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_drop |-> slot_free[commit_acc]);

  // HELD TILES
  // Counted from the tag state rather than the slot tables, so that a slot freed early is seen.
  // A commit is counted from the bus until its tag state write. A timed-out tile keeps its tag
  // until its result or a flush frees it, so it is counted as held.
  localparam int unsigned HELD_W = JOB_SLOT_W + 2;

  logic [NUM_ACCS-1:0][HELD_W-1:0] commits_open;
  logic [NUM_ACCS-1:0][HELD_W-1:0] tags_held;
  logic old_held;
  logic new_held;

  assign old_held = cas_state inside {TAG_DISPATCHED, TAG_SENT, TAG_WRITING, TAG_TIMED_OUT};
  assign new_held = state_write_state inside {TAG_DISPATCHED, TAG_SENT, TAG_WRITING, TAG_TIMED_OUT};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commits_open <= '0;
      tags_held <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        commits_open[acc] <= commits_open[acc]
            + HELD_W'(commit_valid && !commit_drop && commit_acc == acc_t'(acc))
            - HELD_W'(cas_valid && cas_kind == EVENT_COMMIT && cas_acc == acc_t'(acc));
        tags_held[acc] <= tags_held[acc]
            + HELD_W'(state_write && new_held && !old_held && state_write_acc == acc_t'(acc))
            - HELD_W'(state_write && old_held && !new_held && cas_record_acc == acc_t'(acc));
      end
    end
  end

  a_commit_below_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_drop
      |-> commits_open[commit_acc] + tags_held[commit_acc] < HELD_W'(NUM_SLOTS))
  else $error("commit for acc %0d with %0d tiles held and %0d commits open", commit_acc,
              tags_held[commit_acc], commits_open[commit_acc]);

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_held
    a_held_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        commits_open[acc] + tags_held[acc] <= HELD_W'(NUM_SLOTS));
  end

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc
    a_sent_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_valid[acc] && !sent_ready[acc] |=> sent_valid[acc] && $stable(
        sent_tag[acc]
    ));

    a_discard_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        discard_valid[acc] && !discard_ready[acc]
        |=> discard_valid[acc] && $stable(
        {discard_tag[acc], discard_gen[acc]}
    ));

    a_reset_request_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n) acc_reset_req[acc] |-> flushing[acc]);

    a_timeout_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        timeout_valid[acc] && !timeout_ready[acc] |=> timeout_valid[acc] && $stable(
        timeout_slot[acc]
    ) && $stable(
        timeout_tag[acc]
    ));

    // The timer applies a release one cycle after the slot table
    a_waiting_slot_occupied :
    assert property (@(posedge clk) disable iff (!rst_n)
        (slot_waiting[acc] & ~slot_occupied[acc] & ~release_pending[acc]) == '0);
  end

  // QUEUES
  a_return_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_push && !return_pop |-> return_count < 3'd4);

  a_return_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) return_pop |-> return_count != '0);

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_push && !stage_pop |-> stage_count < 3'd3);

  a_stage_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> stage_count != '0);

  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n) report_push |-> report_count < 2'd2);

  a_report_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) report_pop |-> report_count != '0);

  a_report_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && !report_ready |=> report_valid && $stable(
      report_tag
  ));

  a_grant_backlog_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_pop |-> grant_backlog < 3'd4);

  // URGENT WAITS
  // The tag state port chooses its next request one cycle ahead, timeouts first, round robin over
  // the accelerators, then flush reports. A timeout therefore waits for the cycle of its choice,
  // a request chosen before it arrived and the other seven. A flush report waits for at most one
  // timeout of every job slot, because no slot can be freed and time out again while it waits,
  // and for the two queued checks of its accelerator, two cycles each.
  localparam int unsigned TIMEOUT_WAIT_MAX = NUM_ACCS + 1;
  localparam int unsigned REPORT_WAIT_MAX = NUM_ACCS * NUM_SLOTS + 2 + 4;
  localparam int unsigned WAIT_W = 8;

  logic [NUM_ACCS:0] urgent_valid;
  logic [NUM_ACCS:0] urgent_ready;
  logic [NUM_ACCS:0][WAIT_W-1:0] urgent_wait;

  assign urgent_valid = {report_valid, timeout_valid};
  assign urgent_ready = {report_ready, timeout_ready};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      urgent_wait <= '0;
    end else begin
      for (int requester = 0; requester <= NUM_ACCS; requester++) begin
        if (!urgent_valid[requester] || urgent_ready[requester]) begin
          urgent_wait[requester] <= '0;
        end else if (!commit_valid && urgent_wait[requester] != '1) begin
          urgent_wait[requester] <= urgent_wait[requester] + 1'b1;
        end
      end
    end
  end

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_timeout_wait
    a_timeout_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        urgent_wait[acc] <= WAIT_W'(TIMEOUT_WAIT_MAX))
    else $error("timeout of accelerator %0d waited %0d cycles", acc, urgent_wait[acc]);
  end

  a_report_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      urgent_wait[NUM_ACCS] <= WAIT_W'(REPORT_WAIT_MAX))
  else $error("flush report waited %0d cycles", urgent_wait[NUM_ACCS]);

  // TURNS OF THE TAG STATE PORT
  // A turn is chosen in the cycle before it, so its requester must have been requesting then.
  logic [2**STATE_TURN_W-1:0] state_request_before;

  always_ff @(posedge clk) begin
    state_request_before <= state_request;
  end

  a_turn_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_turn_valid |-> state_request_before[state_turn])
  else $error("tag state turn given to requester %0d, which was not requesting", state_turn);

  // TIME TO ACT ON A TIMEOUT
  // Counted from the first cycle in which port_time shows the wait at TIMEOUT, which is two
  // cycles after the port, to the cycle in which the port takes the request. The compare-and-set
  // follows two cycles later, so the interface's 160 cycles leave 156 here. Cycles with a commit
  // are not counted, as the interface specification states.
  localparam int unsigned ACT_LIMIT = 156;
  localparam int unsigned ACT_W = 9;

  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] overdue;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0][ACT_W-1:0] act_wait;

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        overdue[acc][slot] = slot_waiting[acc][slot] && (timeout != '0)
            && (time_t'(port_time[acc] - wait_start[acc][slot]) >= timeout);
        for (int entry = 0; entry < 2; entry++) begin
          if (request_valid[acc][entry] && request_slot[acc][entry] == JOB_SLOT_W'(slot)) begin
            overdue[acc][slot] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_wait <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (!overdue[acc][slot] || (timeout_valid[acc] && timeout_ready[acc]
                                      && timeout_slot[acc] == JOB_SLOT_W'(slot))) begin
            act_wait[acc][slot] <= '0;
          end else if (!commit_valid && act_wait[acc][slot] != '1) begin
            act_wait[acc][slot] <= act_wait[acc][slot] + 1'b1;
          end
        end
      end
    end
  end

  // The same wait in real time. Commits in it are bounded by the 1,024 tiles that can be queued
  // when it starts and the tiles admitted during it, as derived in the interface specification.
  localparam int unsigned ACT_REAL_LIMIT = 1344;
  localparam int unsigned ACT_REAL_W = 11;

  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0][ACT_REAL_W-1:0] act_real_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_real_wait <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (!overdue[acc][slot] || (timeout_valid[acc] && timeout_ready[acc]
                                      && timeout_slot[acc] == JOB_SLOT_W'(slot))) begin
            act_real_wait[acc][slot] <= '0;
          end else if (act_real_wait[acc][slot] != '1) begin
            act_real_wait[acc][slot] <= act_real_wait[acc][slot] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_act
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
      a_timeout_acted :
      assert property (@(posedge clk) disable iff (!rst_n)
          act_wait[acc][slot] <= ACT_W'(ACT_LIMIT))
      else $error("timeout of accelerator %0d slot %0d not taken %0d cycles after TIMEOUT", acc, slot,
                  act_wait[acc][slot]);

      a_timeout_acted_real :
      assert property (@(posedge clk) disable iff (!rst_n)
          act_real_wait[acc][slot] <= ACT_REAL_W'(ACT_REAL_LIMIT))
      else $error("timeout of accelerator %0d slot %0d not taken %0d cycles after TIMEOUT, commits counted",
                  acc, slot, act_real_wait[acc][slot]);
    end
  end

  // HEADERS STOP WAITS
  // The checker keeps the generation of the last header seen for each tag on each result port,
  // three cycles late, which is when the timer has applied it. From then on no slot of that port
  // may wait for that tag and generation, whether the header came before the tile's last beat or
  // after it. A grant forgets the headers seen before it, because the timer matches headers to
  // occupied job slots only, so a header of a free tag (tag 0 in the first cycle after a reset)
  // stops no later wait.
  localparam int unsigned HEADER_DELAY = 3;

  logic [HEADER_DELAY-1:0][NUM_ACCS-1:0] header_valid_late;
  tag_id_t [HEADER_DELAY-1:0][NUM_ACCS-1:0] header_tag_id_late;
  logic [NUM_ACCS-1:0][NUM_TAGS-1:0] header_seen;
  gen_t [NUM_ACCS-1:0][NUM_TAGS-1:0] header_gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_valid_late <= '0;
    end else begin
      header_valid_late <= {header_valid_late[HEADER_DELAY-2:0], header_valid};
    end
  end

  always_ff @(posedge clk) begin
    header_tag_id_late <= {header_tag_id_late[HEADER_DELAY-2:0], header_tag_id};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_seen <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (free_valid) begin
          header_seen[acc][free_tag] <= 1'b0;
        end
        if (grant_valid) begin
          header_seen[acc][grant_tag_id.tag] <= 1'b0;
        end
        if (header_valid_late[HEADER_DELAY-1][acc]) begin
          header_seen[acc][header_tag_id_late[HEADER_DELAY-1][acc].tag] <= 1'b1;
          header_gen[acc][header_tag_id_late[HEADER_DELAY-1][acc].tag] <=
              header_tag_id_late[HEADER_DELAY-1][acc].gen;
        end
      end
    end
  end

  // REGISTERED TOUCH OF THE PICK
  // The start, stop and release that reach the picked slot in the cycle of its request are found
  // a cycle ahead. A slot freed and taken again, restarted or answered in that cycle raises no
  // request.
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_touch
    logic touched_now;

    assign touched_now = timer_start_hit[acc][timer_pick_slot[acc]]
        || timer_stop_ends[acc][timer_pick_slot[acc]] || release_pending[acc][timer_pick_slot[acc]];

    a_pick_touch_registered :
    assert property (@(posedge clk) disable iff (!rst_n) timer_pick_touched[acc] == touched_now)
    else $error("accelerator %0d slot %0d touch found with the pick differs from its cycle", acc,
                timer_pick_slot[acc]);

    a_touched_pick_no_request :
    assert property (@(posedge clk) disable iff (!rst_n) timer_fire[acc] |-> !touched_now)
    else $error("accelerator %0d slot %0d raised a timeout in the cycle of a start, stop or release",
                acc, timer_pick_slot[acc]);
  end

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_header
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
      a_answered_no_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_waiting[acc][slot] |->
          !(slot_answered[acc][slot] && answer_gen[acc][slot] == wait_gen[acc][slot]));

      a_header_stops_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          timer_fire[acc] && timer_pick_slot[acc] == JOB_SLOT_W'(slot) |->
          !(header_seen[acc][slot_tag[acc][slot]]
            && header_gen[acc][slot_tag[acc][slot]] == wait_gen[acc][slot]))
      else $error("accelerator %0d slot %0d raises a timeout for tag %0d after its result header", acc, slot,
                  slot_tag[acc][slot]);

      a_header_stops_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_waiting[acc][slot] |->
          !(header_seen[acc][slot_tag[acc][slot]]
            && header_gen[acc][slot_tag[acc][slot]] == wait_gen[acc][slot]))
      else $error("accelerator %0d slot %0d waits for tag %0d after its result header", acc, slot,
                  slot_tag[acc][slot]);
    end
  end

  // TAG STATE SHADOW
  // Every compare-and-set must see the last record written for its tag, also when the write was
  // made in one of the two cycles before, which the state RAM does not return yet.
  tag_state_e shadow_state[NUM_TAGS];
  gen_t shadow_gen[NUM_TAGS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        shadow_state[tag] <= TAG_FREE;
        shadow_gen[tag]   <= '0;
      end
    end else if (state_write) begin
      shadow_state[state_write_tag] <= state_write_state;
      shadow_gen[state_write_tag]   <= state_write_gen;
    end
  end

  a_cas_reads_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_valid |-> cas_state == shadow_state[cas_tag] && cas_gen == shadow_gen[cas_tag])
  else $error("tag %0d compared as %s gen %0d, last written %s gen %0d", cas_tag, cas_state.name(),
              cas_gen, shadow_state[cas_tag].name(), shadow_gen[cas_tag]);

  // LAST BEAT AFTER A TIMEOUT
  // A last-beat report served after the timeout of its tile changes nothing and counts nothing.
  localparam int unsigned CAS_DELAY = 2;

  logic [CAS_DELAY-1:0] sent_late_valid;
  tag_t [CAS_DELAY-1:0] sent_late_tag;
  gen_t [CAS_DELAY-1:0] sent_late_gen;
  logic sent_served;
  tag_t sent_served_tag;
  gen_t sent_served_gen;

  always_comb begin
    sent_served = 1'b0;
    sent_served_tag = '0;
    sent_served_gen = '0;
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      if (sent_valid[acc] && sent_ready[acc]) begin
        sent_served = 1'b1;
        sent_served_tag = sent_tag[acc];
        sent_served_gen = sent_gen[acc];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_late_valid <= '0;
    end else begin
      sent_late_valid <= {sent_late_valid[CAS_DELAY-2:0], sent_served};
    end
  end

  always_ff @(posedge clk) begin
    sent_late_tag <= {sent_late_tag[CAS_DELAY-2:0], sent_served_tag};
    sent_late_gen <= {sent_late_gen[CAS_DELAY-2:0], sent_served_gen};
  end

  a_one_sent_served :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sent_valid & sent_ready));

  a_sent_after_timeout_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_late_valid[CAS_DELAY-1] && shadow_state[sent_late_tag[CAS_DELAY-1]] == TAG_TIMED_OUT
      && shadow_gen[sent_late_tag[CAS_DELAY-1]] == sent_late_gen[CAS_DELAY-1]
      |-> !count_cas_lost && !(state_write && state_write_tag == sent_late_tag[CAS_DELAY-1]))
  else $error("last-beat report of timed-out tag %0d changed or counted", sent_late_tag[CAS_DELAY-1]);

  // CHECKS BEFORE FLUSH REPORTS
  // A check queued for an accelerator, or offered by the writer since the cycle before, is served
  // before any flush report of that accelerator, so that a result taken before the flush is not
  // answered stale. A check offered for the first time in the cycle of the report is left out.
  // Its header was taken in the cycle before, which is after the start of the report's flush,
  // because a report is queued no sooner than three cycles after its flush starts.
  logic [1:0] queued_checks;
  logic queued_head;
  acc_t queued_acc[2];
  logic check_push;
  logic check_offered_last;

  assign check_push = check_valid && check_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_checks <= '0;
      queued_head <= 1'b0;
      check_offered_last <= 1'b0;
    end else begin
      queued_checks <= queued_checks + 2'(check_push) - 2'(check_pop);
      check_offered_last <= check_valid && !check_ready;
      if (check_pop) begin
        queued_head <= !queued_head;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_push) begin
      queued_acc[queued_head^queued_checks[0]] <= check_acc;
    end
  end

  a_check_before_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && report_ready |->
      !((queued_checks != '0) && queued_acc[queued_head] == report_acc)
      && !((queued_checks == 2'd2) && queued_acc[!queued_head] == report_acc)
      && !(check_offered_last && check_valid && check_acc == report_acc))
  else $error("flush report of accelerator %0d served before its check", report_acc);

  // A check queued when a flush report is served goes before the next flush report
  logic check_passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_passed <= 1'b0;
    end else if (check_pop) begin
      check_passed <= 1'b0;
    end else if (report_valid && report_ready && (queued_checks != '0)) begin
      check_passed <= 1'b1;
    end
  end

  a_check_between_reports :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && report_ready |-> !check_passed)
  else $error("two flush reports served while a check waited");

  a_abandon_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(abandon));

  // TAG STATE WRITTEN FLAGS
  // The flags are set a cycle after the record write. A read must still see every write before
  // its cycle, as a flag set at the write would show it.
  logic [NUM_TAGS-1:0] shadow_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_written <= '0;
    end else if (state_write) begin
      shadow_written[state_write_tag] <= 1'b1;
    end
  end

  logic shadow_read_flag;

  assign shadow_read_flag = shadow_written[state_read_tag];

  a_read_sees_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_read |=> state_read_written == $past(shadow_read_flag));

  // PORT TIME
  // The flip bits kept beside each port time must be those of an increment of it, and a ready
  // advances the time by exactly one.
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_port_time
    a_port_flip :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_flip[acc] == (port_time[acc] ^ time_t'(port_time[acc] + 1'b1)));

    a_port_time_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |=> port_time[acc] == time_t'($past(port_time[acc]) + time_t'($past(port_ready[acc]))));
  end

endmodule
