// Tile timeouts: a wait timer per job slot and a sweep that reports the expired waits.
module ytd_tile_tracker_timer
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input time_t timeout,

    // WAIT EVENTS
    input logic    [NUM_ACCS-1:0] port_ready,
    input logic    [NUM_ACCS-1:0] sent_valid,
    input logic    [NUM_ACCS-1:0] sent_ready,
    input tag_t    [NUM_ACCS-1:0] sent_tag,
    input gen_t    [NUM_ACCS-1:0] sent_gen,
    input logic    [NUM_ACCS-1:0] header_valid,
    input tag_id_t [NUM_ACCS-1:0] header_tag_id,

    // SLOT TABLES
    input logic [  NUM_ACCS-1:0][NUM_SLOTS-1:0] occupied,
    input tag_t [  NUM_ACCS-1:0][NUM_SLOTS-1:0] slot_tag,
    input logic                                 release_valid,
    input acc_t                                 release_acc,
    input logic [JOB_SLOT_W-1:0]                release_slot,

    // TIMEOUT REQUESTS
    output logic [NUM_ACCS-1:0]                 timeout_valid,
    input  logic [NUM_ACCS-1:0]                 timeout_ready,
    output logic [NUM_ACCS-1:0][JOB_SLOT_W-1:0] timeout_slot,
    output tag_t [NUM_ACCS-1:0]                 timeout_tag,
    output gen_t [NUM_ACCS-1:0]                 timeout_gen
);

  localparam int unsigned REQUEST_DEPTH = 2;

  // PORT TIME
  // Each accelerator has a time base that advances only in the cycles in which its result port
  // was ready, so that no wait counts the fabric's own backpressure. port_ready arrives one cycle
  // late, so port_time lags the port by two cycles.
  // The bits that a ready flips are kept in a register beside the count, and the ready only
  // picks between the two next states. Formed from the count behind the ready, they became the
  // carry chain of an add whose carry-in was the ready, which arrives late from the port.
  time_t [NUM_ACCS-1:0] port_time;
  time_t [NUM_ACCS-1:0] port_flip;  // trailing ones of the count and the bit above them
  time_t [NUM_ACCS-1:0] port_advanced;
  time_t [NUM_ACCS-1:0] advanced_flip;

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      port_advanced[acc] = port_time[acc] ^ port_flip[acc];
      advanced_flip[acc][0] = 1'b1;
      for (int bit_index = 1; bit_index < TIME_W; bit_index++) begin
        advanced_flip[acc][bit_index] = advanced_flip[acc][bit_index-1]
            && port_advanced[acc][bit_index-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_time <= '0;
      port_flip <= '{default: time_t'(1)};
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (port_ready[acc]) begin
          port_time[acc] <= port_advanced[acc];
          port_flip[acc] <= advanced_flip[acc];
        end
      end
    end
  end

  // WAIT EVENTS
  // A sent report is new in its first cycle, which is one cycle after the handshake of the
  // tile's last beat. The writer reports a header beat one cycle after the port. Both are
  // registered once more, so starts and stops reach the slot match two cycles after the port
  // and the start time read from port_time there is that of the handshake.
  logic [NUM_ACCS-1:0] sent_valid_last;
  logic [NUM_ACCS-1:0] sent_ready_last;
  logic [NUM_ACCS-1:0] start_valid;
  tag_t [NUM_ACCS-1:0] start_tag;
  gen_t [NUM_ACCS-1:0] start_gen;
  logic [NUM_ACCS-1:0] stop_valid;
  tag_id_t [NUM_ACCS-1:0] stop_tag_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid_last <= '0;
      sent_ready_last <= '0;
      start_valid <= '0;
      stop_valid <= '0;
    end else begin
      sent_valid_last <= sent_valid;
      sent_ready_last <= sent_ready;
      start_valid <= sent_valid & (~sent_valid_last | sent_ready_last);
      stop_valid <= header_valid;
    end
  end

  always_ff @(posedge clk) begin
    start_tag   <= sent_tag;
    start_gen   <= sent_gen;
    stop_tag_id <= header_tag_id;
  end

  // SLOT MATCH
  // Only the tags are compared here. The matches are registered and applied to the wait table
  // in the next cycle, where the generations decide, so no match reaches the sweep or a timeout
  // request in the cycle it is found.
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] start_hit;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] stop_hit;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] release_hit;
  gen_t [NUM_ACCS-1:0] start_hit_gen;
  gen_t [NUM_ACCS-1:0] stop_hit_gen;
  time_t [NUM_ACCS-1:0] start_hit_time;

  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] start_match;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] stop_match;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] release_match;

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        start_match[acc][slot] = start_valid[acc] && occupied[acc][slot]
            && (slot_tag[acc][slot] == start_tag[acc]);
        stop_match[acc][slot] = stop_valid[acc] && occupied[acc][slot]
            && (slot_tag[acc][slot] == stop_tag_id[acc].tag);
        release_match[acc][slot] = release_valid && (release_acc == acc_t'(acc))
            && (release_slot == JOB_SLOT_W'(slot));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_hit   <= '0;
      stop_hit    <= '0;
      release_hit <= '0;
    end else begin
      start_hit   <= start_match;
      stop_hit    <= stop_match;
      release_hit <= release_match;
    end
  end

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      start_hit_gen[acc]  <= start_gen[acc];
      stop_hit_gen[acc]   <= stop_tag_id[acc].gen;
      start_hit_time[acc] <= port_time[acc];
    end
  end

  // WAIT TABLE
  // A slot remembers the generation of the last header seen for its tag. A start whose tile's
  // header has already been seen starts no wait, because an accelerator may present its result
  // before it has taken the tile's last beat.
  logic  [NUM_ACCS-1:0][NUM_SLOTS-1:0] waiting;
  logic  [NUM_ACCS-1:0][NUM_SLOTS-1:0] answered;
  time_t [NUM_ACCS-1:0][NUM_SLOTS-1:0] wait_start;
  gen_t  [NUM_ACCS-1:0][NUM_SLOTS-1:0] wait_gen;
  gen_t  [NUM_ACCS-1:0][NUM_SLOTS-1:0] answer_gen;

  logic  [NUM_ACCS-1:0][NUM_SLOTS-1:0] start_answered;
  logic  [NUM_ACCS-1:0][NUM_SLOTS-1:0] stop_ends;
  logic  [NUM_ACCS-1:0][NUM_SLOTS-1:0] fire_hit;
  logic  [NUM_ACCS-1:0][NUM_SLOTS-1:0] cleared;  // wait ended, restarted or its request raised

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        start_answered[acc][slot] = (answered[acc][slot]
            && (answer_gen[acc][slot] == start_hit_gen[acc]))
            || (stop_hit[acc][slot] && (stop_hit_gen[acc] == start_hit_gen[acc]));
        stop_ends[acc][slot] = stop_hit[acc][slot] && waiting[acc][slot]
            && (wait_gen[acc][slot] == stop_hit_gen[acc]);
        cleared[acc][slot] = release_hit[acc][slot] || start_hit[acc][slot]
            || stop_ends[acc][slot] || fire_hit[acc][slot];
      end
    end
  end

  // Next wait flags and generations, also read by the touch of the next pick
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] waiting_next;
  gen_t [NUM_ACCS-1:0][NUM_SLOTS-1:0] wait_gen_next;

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        waiting_next[acc][slot] = waiting[acc][slot];
        if (release_hit[acc][slot] || fire_hit[acc][slot]) begin
          waiting_next[acc][slot] = 1'b0;
        end else if (start_hit[acc][slot]) begin
          waiting_next[acc][slot] = !start_answered[acc][slot];
        end else if (stop_ends[acc][slot]) begin
          waiting_next[acc][slot] = 1'b0;
        end
        wait_gen_next[acc][slot] = start_hit[acc][slot] ? start_hit_gen[acc] : wait_gen[acc][slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting  <= '0;
      answered <= '0;
    end else begin
      waiting <= waiting_next;
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (release_hit[acc][slot]) begin
            answered[acc][slot] <= 1'b0;
          end else if (stop_hit[acc][slot]) begin
            answered[acc][slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    wait_gen <= wait_gen_next;
  end

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (start_hit[acc][slot]) begin
          wait_start[acc][slot] <= start_hit_time[acc];
        end
        if (stop_hit[acc][slot]) begin
          answer_gen[acc][slot] <= stop_hit_gen[acc];
        end
      end
    end
  end

  // SWEEP
  // Every cycle the sweep reads one slot of each accelerator, the same slot number for all.
  // A slot whose wait is cleared while it is in the sweep is left for the next pass, so the
  // flag read at the start still holds when the timeout is raised.
  localparam int unsigned HALF_W = TIME_W / 2;

  logic [JOB_SLOT_W-1:0] sweep_slot;
  logic [JOB_SLOT_W-1:0] elapsed_slot;
  logic [JOB_SLOT_W-1:0] compare_slot;
  logic [JOB_SLOT_W-1:0] expire_slot;
  logic [JOB_SLOT_W-1:0] fire_slot;  // slot of the sweep's last stage
  logic [NUM_ACCS-1:0] read_valid;
  logic [NUM_ACCS-1:0] elapsed_valid;
  logic [NUM_ACCS-1:0] compare_valid;
  logic [NUM_ACCS-1:0] expired;
  time_t [NUM_ACCS-1:0] read_start;
  time_t [NUM_ACCS-1:0] read_time;
  logic timer_on;

  assign timer_on = timeout != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_slot <= '0;
      elapsed_slot <= '0;
      compare_slot <= '0;
      expire_slot <= '0;
      fire_slot <= '0;
      read_valid <= '0;
      elapsed_valid <= '0;
      compare_valid <= '0;
    end else begin
      sweep_slot   <= sweep_slot + 1'b1;
      elapsed_slot <= sweep_slot;
      compare_slot <= elapsed_slot;
      expire_slot  <= compare_slot;
      fire_slot    <= expire_slot;
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        read_valid[acc] <= waiting[acc][sweep_slot] && !cleared[acc][sweep_slot];
        elapsed_valid[acc] <= read_valid[acc] && !cleared[acc][elapsed_slot];
        compare_valid[acc] <= elapsed_valid[acc] && !cleared[acc][compare_slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      read_start[acc] <= wait_start[acc][sweep_slot];
      read_time[acc]  <= port_time[acc];
    end
  end

  // ELAPSED TIME AND COMPARE
  // The subtraction and the compare with TIMEOUT are split into 16-bit halves over two stages,
  // because a 32-bit carry chain does not fit the cycle. With a borrow from the low half the
  // elapsed time is one less in the high half, so both cases are compared and the borrow picks.
  logic [NUM_ACCS-1:0][HALF_W:0] elapsed_low;  // with the borrow on top
  logic [NUM_ACCS-1:0][HALF_W-1:0] elapsed_high;
  logic [NUM_ACCS-1:0] borrow;
  logic [NUM_ACCS-1:0] high_above;
  logic [NUM_ACCS-1:0] high_equal;
  logic [NUM_ACCS-1:0] high_above_less;  // high half minus one
  logic [NUM_ACCS-1:0] high_equal_less;
  logic [NUM_ACCS-1:0] low_reached;
  logic [HALF_W:0] timeout_high_next;

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      elapsed_low[acc]  <= {1'b0, read_time[acc][HALF_W-1:0]} - {1'b0, read_start[acc][HALF_W-1:0]};
      elapsed_high[acc] <= read_time[acc][TIME_W-1:HALF_W] - read_start[acc][TIME_W-1:HALF_W];
    end
  end

  always_ff @(posedge clk) begin
    timeout_high_next <= {1'b0, timeout[TIME_W-1:HALF_W]} + 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      borrow[acc] <= elapsed_low[acc][HALF_W];
      high_above[acc] <= elapsed_high[acc] > timeout[TIME_W-1:HALF_W];
      high_equal[acc] <= elapsed_high[acc] == timeout[TIME_W-1:HALF_W];
      high_above_less[acc] <= {1'b0, elapsed_high[acc]} > timeout_high_next;
      high_equal_less[acc] <= {1'b0, elapsed_high[acc]} == timeout_high_next;
      low_reached[acc] <= elapsed_low[acc][HALF_W-1:0] >= timeout[HALF_W-1:0];
    end
  end

  // TIMEOUT CHANGES
  // A new TIMEOUT drops the expiry flags and every compare in the sweep, and the next pass finds
  // the expiries under the new value.
  localparam int unsigned SETTLE_CYCLES = 4;

  time_t timeout_last;
  logic [2:0] settle;

  always_ff @(posedge clk) begin
    timeout_last <= timeout;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (timeout != timeout_last) begin
      settle <= 3'(SETTLE_CYCLES);
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        expired[acc] <= compare_valid[acc] && !cleared[acc][expire_slot] && timer_on
            && (settle == '0) && (timeout == timeout_last)
            && (borrow[acc] ? (high_above_less[acc] || (high_equal_less[acc] && low_reached[acc]))
                            : (high_above[acc] || (high_equal[acc] && low_reached[acc])));
      end
    end
  end

  // EXPIRED SLOTS
  // An expiry found by the sweep is kept in a flag per slot until its request is raised, so
  // that the expiries of one accelerator go out back to back and not one per sweep pass. The
  // slot keeps waiting until then, so that a header or release still clears its flag.
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due <= '0;
    end else if ((timeout != timeout_last) || (settle != '0)) begin
      due <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (cleared[acc][slot]) begin
            due[acc][slot] <= 1'b0;
          end else if (expired[acc] && (fire_slot == JOB_SLOT_W'(slot))) begin
            due[acc][slot] <= 1'b1;
          end
        end
      end
    end
  end

  // DUE PICK
  // The lowest flagged slot is picked into a register, and its request is raised in the next
  // cycle if the slot is still flagged. A slot cannot time out twice while another slot of its
  // accelerator is flagged, because it is only freed through requests that go after timeouts
  // at the tag state port, so at most fifteen go ahead of any one.
  logic [NUM_ACCS-1:0] pick_valid;
  logic [NUM_ACCS-1:0][JOB_SLOT_W-1:0] pick_slot;
  logic [NUM_ACCS-1:0][JOB_SLOT_W-1:0] pick_slot_next;
  logic [NUM_ACCS-1:0] pick_touched;  // the picked slot meets a start, stop or release

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        pick_valid[acc] <= due[acc] != '0;
      end
    end
  end

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      pick_slot_next[acc] = '0;
      for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
        if (due[acc][slot]) begin
          pick_slot_next[acc] = JOB_SLOT_W'(slot);
        end
      end
    end
  end

  // The start, stop and release that reach the picked slot in the cycle of its request are
  // found with the pick, from the matches before they are registered and from the wait flag and
  // generation that the slot will hold. A stop ends the wait only for the generation waited on,
  // so a header of another generation held on the port does not hold the request back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_touched <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        pick_touched[acc] <= start_match[acc][pick_slot_next[acc]]
            || release_match[acc][pick_slot_next[acc]]
            || (stop_match[acc][pick_slot_next[acc]] && waiting_next[acc][pick_slot_next[acc]]
            && (wait_gen_next[acc][pick_slot_next[acc]] == stop_tag_id[acc].gen));
      end
    end
  end

  always_ff @(posedge clk) begin
    pick_slot <= pick_slot_next;
  end

  // TIMEOUT REQUESTS
  // Each accelerator queues up to two requests for the tag state port, so that the next one is
  // waiting when the port takes the first. A request is raised from registers only, and a
  // start, stop or release that reaches its slot in that cycle was found with the pick. A header
  // or release matched in the same cycle is not seen, and the request then loses its
  // compare-and-set on the generation at the tag state port.
  logic [NUM_ACCS-1:0] fire;
  logic [NUM_ACCS-1:0][REQUEST_DEPTH-1:0] request_valid;
  logic [NUM_ACCS-1:0][REQUEST_DEPTH-1:0][JOB_SLOT_W-1:0] request_slot;
  tag_t [NUM_ACCS-1:0][REQUEST_DEPTH-1:0] request_tag;
  gen_t [NUM_ACCS-1:0][REQUEST_DEPTH-1:0] request_gen;
  logic [NUM_ACCS-1:0] request_head;
  logic [NUM_ACCS-1:0] request_tail;

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      fire[acc] = pick_valid[acc] && due[acc][pick_slot[acc]] && !pick_touched[acc]
          && !(&request_valid[acc]);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        fire_hit[acc][slot] = fire[acc] && (pick_slot[acc] == JOB_SLOT_W'(slot));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= '0;
      request_head  <= '0;
      request_tail  <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (timeout_valid[acc] && timeout_ready[acc]) begin
          request_valid[acc][request_head[acc]] <= 1'b0;
          request_head[acc] <= !request_head[acc];
        end
        if (fire[acc]) begin
          request_valid[acc][request_tail[acc]] <= 1'b1;
          request_tail[acc] <= !request_tail[acc];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      if (fire[acc]) begin
        request_slot[acc][request_tail[acc]] <= pick_slot[acc];
        request_tag[acc][request_tail[acc]]  <= slot_tag[acc][pick_slot[acc]];
        request_gen[acc][request_tail[acc]]  <= wait_gen[acc][pick_slot[acc]];
      end
    end
  end

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      timeout_valid[acc] = request_valid[acc][request_head[acc]];
      timeout_slot[acc]  = request_slot[acc][request_head[acc]];
      timeout_tag[acc]   = request_tag[acc][request_head[acc]];
      timeout_gen[acc]   = request_gen[acc][request_head[acc]];
    end
  end

endmodule
