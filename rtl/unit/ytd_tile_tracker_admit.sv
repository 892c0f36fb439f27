// Admission arbiter: one request per cycle over the ports, tag class rule, grant broadcast.
module ytd_tile_tracker_admit
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input class_cfg_t [NUM_CLASSES-1:0] class_cfg,
    input estimate_t  [ NUM_MODELS-1:0] min_estimate,
    input time_t                        now,

    // PORT REQUESTS
    input  logic          [NUM_PORTS-1:0] req_valid,
    input  desc_t         [NUM_PORTS-1:0] req_desc,
    output logic          [NUM_PORTS-1:0] resp_valid,
    output admit_status_e                 resp_status,
    output tag_id_t                       resp_tag_id,

    // TAG POOL
    input  logic    tag_available,
    input  tag_id_t tag_head,
    output logic    tag_take,
    output logic    tag_return_valid,
    output tag_id_t tag_return,

    // TAG STATE
    input logic   [2:0] grant_backlog,  // grant writes waiting for the tag state port
    input logic         tag_end_valid,
    input class_t       tag_end_class,

    // QUEUE MANAGER
    output logic          reserve_req_valid,
    output class_t        reserve_req_class,
    output tile_cells_t   reserve_req_cells,
    input  logic          reserve_resp_valid,
    input  admit_status_e reserve_resp_status,
    output logic          release_valid,
    output class_t        release_class,
    output tile_cells_t   release_cells,

    // FRAME SEQUENCER
    output logic           window_req_valid,
    output stream_t        window_req_stream,
    output frame_t         window_req_frame,
    input  logic           window_resp_valid,
    input  window_status_e window_resp_status,
    input  time_t          window_resp_deadline,
    input  frame_seq_t     window_resp_seq,

    // GRANT
    output logic       grant_valid,
    output tag_id_t    grant_tag_id,
    output desc_t      grant_desc,
    output frame_seq_t grant_frame_seq,
    output time_t      grant_deadline,
    output time_t      grant_late_time,
    output time_t      grant_admit_time
);

  localparam int unsigned GRANT_BACKLOG_LIMIT = 4;
  localparam int unsigned SHARED_W = TAG_COUNT_W + 3;
  localparam int unsigned LATE_SPLIT = 16;

  // STAGE REGISTERS
  logic r_valid;
  port_t r_port;
  desc_t r_desc;
  tag_id_t r_tag;
  class_t r_reserve_class;  // copies of r_desc fields, for the queue manager alone
  tile_cells_t r_reserve_cells;

  logic g_valid;
  port_t g_port;
  desc_t g_desc;
  estimate_t g_min_estimate;
  tag_id_t g_tag;
  logic g_tag_taken;
  admit_status_e g_tag_status;

  logic h_valid;
  port_t h_port;
  desc_t h_desc;
  estimate_t h_min_estimate;
  logic [TIME_W-LATE_SPLIT-1:0] h_estimate_high_next;  // high part of the estimate plus one
  tag_id_t h_tag;
  logic h_tag_taken;
  logic h_cells_taken;
  admit_status_e h_class_status;

  logic o_valid;
  logic o_ok;
  logic o_release;
  port_t o_port;
  desc_t o_desc;
  tag_id_t o_tag;
  logic o_tag_taken;
  admit_status_e o_status;
  time_t o_deadline;
  frame_seq_t o_frame_seq;
  logic o_late_borrow;  // from the low half of the late time
  logic [LATE_SPLIT-1:0] o_late_low;
  logic [TIME_W-LATE_SPLIT-1:0] o_estimate_high;
  logic [TIME_W-LATE_SPLIT-1:0] o_estimate_high_next;  // plus one, for a borrow from the low half

  // CONFIGURATION
  // The tag rule reads a register copy of the class sizes, so a write reaches it a cycle later.
  class_cfg_t [NUM_CLASSES-1:0] cfg_held;

  always_ff @(posedge clk) begin
    cfg_held <= class_cfg;
  end

  // TAG COUNTS
  logic [NUM_CLASSES-1:0][TAG_COUNT_W-1:0] used;
  logic [NUM_CLASSES-1:0][TAG_COUNT_W-1:0] reserve_plus_one;
  logic [TAG_COUNT_W-1:0] shared_sum;  // shared tags taken, one cycle old
  logic signed [3:0] shared_step_last;  // change of the shared tags in that cycle
  logic signed [SHARED_W-1:0] shared_total;

  // PICK
  logic [NUM_PORTS-1:0] busy;
  logic [NUM_PORTS-1:0] candidate;
  logic [PORT_W-1:0] pointer;
  logic pick;
  port_t pick_port;
  logic [2:0] in_flight;

  always_comb begin
    busy = '0;
    if (r_valid) busy[r_port] = 1'b1;
    if (g_valid) busy[g_port] = 1'b1;
    if (h_valid) busy[h_port] = 1'b1;
    if (o_valid) busy[o_port] = 1'b1;
  end

  assign candidate = req_valid & ~busy;
  assign in_flight = 3'(r_valid) + 3'(g_valid) + 3'(h_valid) + 3'(o_valid);

  always_comb begin
    pick_port = '0;
    for (int offset = NUM_PORTS - 1; offset >= 0; offset--) begin
      port_t port;
      port = pointer + PORT_W'(offset);
      if (candidate[port]) begin
        pick_port = port;
      end
    end
  end

  // Grant writes wait behind commits on the tag state port, so picks hold off before that queue fills.
  assign pick = (candidate != '0) && tag_available
      && ((32'(grant_backlog) + 32'(in_flight)) < GRANT_BACKLOG_LIMIT);
  assign tag_take = pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
      r_valid <= 1'b0;
    end else begin
      r_valid <= pick;
      if (pick) begin
        pointer <= pick_port + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      r_port <= pick_port;
      r_desc <= req_desc[pick_port];
      r_tag <= tag_head;
      r_reserve_class <= req_desc[pick_port].tile_class;
      r_reserve_cells <= req_desc[pick_port].cells;
    end
  end

  // REQUEST AND TAG RULE
  class_t r_class;
  logic [NUM_CLASSES-1:0] below_reserve;
  logic [NUM_CLASSES-1:0] below_limit;
  logic [NUM_CLASSES-1:0] tag_ok;
  logic r_below_reserve;
  logic r_below_limit;
  logic r_shared_room;
  admit_status_e r_tag_status;

  // Every class is compared before the request's class is selected, so that the late class
  // select only meets the final mux on the way to the counts.
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_rule
    assign below_reserve[class_index] = used[class_index] < cfg_held[class_index].tag_reserve;
    assign below_limit[class_index] = used[class_index] < cfg_held[class_index].tag_limit;
    assign tag_ok[class_index] = below_reserve[class_index]
        || (below_limit[class_index] && r_shared_room);
  end

  assign r_class = r_desc.tile_class;
  assign r_below_reserve = below_reserve[r_class];
  assign r_below_limit = below_limit[r_class];
  // The shared tags in use, the sum and its step, are compared with the shared total in one
  // three-input sum, so that only one carry chain stands before the tag rule
  assign r_shared_room = $signed(
      SHARED_W'(shared_sum) + SHARED_W'(shared_step_last) - shared_total
  ) < 0;

  always_comb begin
    if (r_below_reserve) begin
      r_tag_status = ADMIT_OK;
    end else if (!r_below_limit) begin
      r_tag_status = ADMIT_CLASS_LIMIT;
    end else if (!r_shared_room) begin
      r_tag_status = ADMIT_NO_ROOM;
    end else begin
      r_tag_status = ADMIT_OK;
    end
  end

  assign reserve_req_valid = r_valid;
  // The queue manager compares the request late in its cycle, so its class and cells come from
  // registers of their own, without the load of the tag rule on r_desc.
  assign reserve_req_class = r_reserve_class;
  assign reserve_req_cells = r_reserve_cells;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_valid <= 1'b0;
    end else begin
      g_valid <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      g_port <= r_port;
      g_desc <= r_desc;
      g_min_estimate <= min_estimate[r_desc.model];
      g_tag <= r_tag;
      g_tag_status <= r_tag_status;
      g_tag_taken <= (r_tag_status == ADMIT_OK);
    end
  end

  // CLASS OUTCOME
  // Cell status ahead of tag status. A missing answer counts as a refusal so that nothing is
  // granted on it.
  admit_status_e g_class_status;
  logic g_cells_taken;

  assign g_cells_taken = reserve_resp_valid && (reserve_resp_status == ADMIT_OK);

  always_comb begin
    if (!reserve_resp_valid) begin
      g_class_status = ADMIT_NO_ROOM;
    end else begin
      g_class_status = g_cells_taken ? g_tag_status : reserve_resp_status;
    end
  end

  // The frame window is asked only for a tile that holds its cells and its tag, because the
  // answer opens frames and admission takes all three resources or none.
  assign window_req_valid  = g_valid && (g_class_status == ADMIT_OK);
  assign window_req_stream = g_desc.stream;
  assign window_req_frame  = g_desc.frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
    end else begin
      h_valid <= g_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (g_valid) begin
      h_port <= g_port;
      h_desc <= g_desc;
      h_min_estimate <= g_min_estimate;
      h_estimate_high_next <= (TIME_W - LATE_SPLIT)'(g_min_estimate[ESTIMATE_W-1:LATE_SPLIT]) + 1'b1;
      h_tag <= g_tag;
      h_tag_taken <= g_tag_taken;
      h_cells_taken <= g_cells_taken;
      h_class_status <= g_class_status;
    end
  end

  // WINDOW OUTCOME
  admit_status_e h_status;

  always_comb begin
    if (h_class_status != ADMIT_OK) begin
      h_status = h_class_status;
    end else if (!window_resp_valid) begin
      h_status = ADMIT_FRAME_CLOSED;
    end else begin
      unique case (window_resp_status)
        WINDOW_OK: h_status = ADMIT_OK;
        WINDOW_OLD: h_status = ADMIT_FRAME_OLD;
        WINDOW_AHEAD: h_status = ADMIT_FRAME_AHEAD;
        default: h_status = ADMIT_FRAME_CLOSED;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= h_valid;
    end
  end

  // LATE TIME
  // The deadline less the estimate is split at bit 16. Only the low half is taken from the
  // sequencer's answer in its cycle and registered with its borrow. The high half, with and
  // without the borrow, is taken from the registered deadline in the grant cycle, and the borrow
  // picks one. Synthesis joins the halves into one 32-bit carry chain when both are formed in one
  // cycle and the pick comes first.
  logic [LATE_SPLIT:0] late_low;  // with the borrow on top
  logic [TIME_W-LATE_SPLIT-1:0] late_high;
  logic [TIME_W-LATE_SPLIT-1:0] late_high_borrow;

  assign late_low = {1'b0, window_resp_deadline[LATE_SPLIT-1:0]}
      - {1'b0, h_min_estimate[LATE_SPLIT-1:0]};

  always_ff @(posedge clk) begin
    if (h_valid) begin
      o_ok <= (h_status == ADMIT_OK);
      o_release <= h_cells_taken && (h_status != ADMIT_OK);
      o_port <= h_port;
      o_desc <= h_desc;
      o_tag <= h_tag;
      o_tag_taken <= h_tag_taken;
      o_status <= h_status;
      o_deadline <= window_resp_deadline;
      o_frame_seq <= window_resp_seq;
      o_late_borrow <= late_low[LATE_SPLIT];
      o_late_low <= late_low[LATE_SPLIT-1:0];
      o_estimate_high <= (TIME_W - LATE_SPLIT)'(h_min_estimate[ESTIMATE_W-1:LATE_SPLIT]);
      o_estimate_high_next <= h_estimate_high_next;
    end
  end

  // RESPONSE AND GRANT
  always_comb begin
    resp_valid = '0;
    resp_valid[o_port] = o_valid;
  end
  assign resp_status = o_status;
  assign resp_tag_id = o_ok ? o_tag : '0;

  assign release_valid = o_valid && o_release;
  assign release_class = o_desc.tile_class;
  assign release_cells = o_desc.cells;

  assign tag_return_valid = o_valid && !o_ok;
  assign tag_return = o_tag;

  assign grant_valid = o_valid && o_ok;
  assign grant_tag_id = o_tag;
  assign grant_desc = o_desc;
  assign grant_frame_seq = o_frame_seq;
  assign grant_deadline = o_deadline;
  assign late_high = o_deadline[TIME_W-1:LATE_SPLIT] - o_estimate_high;
  assign late_high_borrow = o_deadline[TIME_W-1:LATE_SPLIT] - o_estimate_high_next;
  assign grant_late_time = {o_late_borrow ? late_high_borrow : late_high, o_late_low};
  assign grant_admit_time = now;

  // CLASS TAG COUNTS
  // The shared count is summed afresh every cycle, one cycle late, and the step of that cycle is added
  // back, so a reservation changed while tags are held is followed without drift. Each class's share
  // above its reservation is registered before the sum, which then adds the step of its own cycle,
  // because the compare with the reservation and the four-way add do not fit one cycle.
  logic [NUM_CLASSES-1:0] take_class;
  logic [NUM_CLASSES-1:0] give_class;
  logic [NUM_CLASSES-1:0] end_class;
  logic signed [3:0] shared_step;
  logic [NUM_CLASSES-1:0][TAG_COUNT_W-1:0] shared_over;
  logic [NUM_CLASSES-1:0][TAG_COUNT_W-1:0] shared_over_last;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_over
    assign shared_over[class_index] =
        (used[class_index] > cfg_held[class_index].tag_reserve)
        ? used[class_index] - cfg_held[class_index].tag_reserve : '0;
  end

  // The count less the ends is formed beside the tag rule, with the bits that a take flips. The
  // take only picks the flip, because synthesis turns a pick between the count and the count
  // plus one into an add behind the late take.
  logic [NUM_CLASSES-1:0][TAG_COUNT_W-1:0] used_ended;
  logic [NUM_CLASSES-1:0][TAG_COUNT_W-1:0] used_carry;  // bits that a take flips in used_ended

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      used_ended[class_index] = used[class_index] - TAG_COUNT_W'(give_class[class_index])
          - TAG_COUNT_W'(end_class[class_index]);
      used_carry[class_index][0] = 1'b1;
      for (int bit_index = 1; bit_index < TAG_COUNT_W; bit_index++) begin
        used_carry[class_index][bit_index] = used_carry[class_index][bit_index-1]
            && used_ended[class_index][bit_index-1];
      end
    end
  end

  // Each class gives its own step, and the steps are added after
  logic [NUM_CLASSES-1:0][3:0] class_step;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      logic above_reserve;
      logic above_reserve_plus_one;
      logic [1:0] decrements;
      take_class[class_index] = r_valid && tag_ok[class_index]
          && (r_class == class_t'(class_index));
      give_class[class_index] = o_valid && !o_ok && o_tag_taken
          && (o_desc.tile_class == class_t'(class_index));
      end_class[class_index] = tag_end_valid && (tag_end_class == class_t'(class_index));
      above_reserve = used[class_index] > cfg_held[class_index].tag_reserve;
      above_reserve_plus_one = used[class_index] > reserve_plus_one[class_index];
      decrements = 2'(give_class[class_index]) + 2'(end_class[class_index]);
      class_step[class_index] = 4'sd0;
      if (take_class[class_index]) begin
        if (decrements == 2'd0 && !below_reserve[class_index]) begin
          class_step[class_index] = 4'sd1;
        end else if (decrements == 2'd2 && above_reserve) begin
          class_step[class_index] = -4'sd1;
        end
      end else if (decrements == 2'd1 && above_reserve) begin
        class_step[class_index] = -4'sd1;
      end else if (decrements == 2'd2) begin
        if (above_reserve_plus_one) begin
          class_step[class_index] = -4'sd2;
        end else if (above_reserve) begin
          class_step[class_index] = -4'sd1;
        end
      end
    end
  end

  always_comb begin
    shared_step = '0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      shared_step = shared_step + $signed(class_step[class_index]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      shared_over_last <= '0;
      shared_sum <= '0;
      shared_step_last <= '0;
      reserve_plus_one <= '0;
      shared_total <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        used[class_index] <= used_ended[class_index]
            ^ (take_class[class_index] ? used_carry[class_index] : '0);
        reserve_plus_one[class_index] <= cfg_held[class_index].tag_reserve + 1'b1;
      end
      shared_step_last <= shared_step;
      shared_over_last <= shared_over;
      shared_sum <= shared_over_last[0] + shared_over_last[1] + shared_over_last[2]
          + shared_over_last[3] + TAG_COUNT_W'(shared_step_last);
      shared_total <= SHARED_W'(NUM_TAGS) - $signed(
          SHARED_W'(cfg_held[0].tag_reserve) + SHARED_W'(cfg_held[1].tag_reserve)
          + SHARED_W'(cfg_held[2].tag_reserve) + SHARED_W'(cfg_held[3].tag_reserve)
      );
    end
  end

endmodule
