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

  // PORT TIME
  // Each accelerator has a time base that advances only in the cycles in which its result port
  // was ready, so that no wait counts the fabric's own backpressure. port_ready arrives one cycle
  // late, so port_time lags the port by two cycles.
  time_t [NUM_ACCS-1:0] port_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_time <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        port_time[acc] <= port_time[acc] + time_t'(port_ready[acc]);
      end
    end
  end

  // WAIT EVENTS
  // A sent report is new in its first cycle, which is one cycle after the handshake of the
  // tile's last beat. The writer reports a header beat one cycle after the port. Both are
  // registered once more, so starts and stops reach the table two cycles after the port and
  // the start time read from port_time is that of the handshake.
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

  // WAIT TABLE
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] waiting;
  time_t [NUM_ACCS-1:0][NUM_SLOTS-1:0] wait_start;
  gen_t [NUM_ACCS-1:0][NUM_SLOTS-1:0] wait_gen;

  // SLOT MATCH
  // A stop matches a waiting slot or a start of the same cycle, and wins over that start,
  // because the header came later.
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] start_hit;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] stop_hit;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] release_hit;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] fire_hit;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] touched;
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] cleared;  // touched or its request raised
  logic [NUM_ACCS-1:0] fire;
  logic [NUM_ACCS-1:0][JOB_SLOT_W-1:0] pick_slot;
  logic [JOB_SLOT_W-1:0] fire_slot;  // slot of the sweep's last stage

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        gen_t slot_gen;
        start_hit[acc][slot] = start_valid[acc] && occupied[acc][slot]
            && (slot_tag[acc][slot] == start_tag[acc]);
        slot_gen = start_hit[acc][slot] ? start_gen[acc] : wait_gen[acc][slot];
        stop_hit[acc][slot] = stop_valid[acc] && (waiting[acc][slot] || start_hit[acc][slot])
            && (slot_tag[acc][slot] == stop_tag_id[acc].tag) && (slot_gen == stop_tag_id[acc].gen);
        release_hit[acc][slot] = release_valid && (release_acc == acc_t'(acc))
            && (release_slot == JOB_SLOT_W'(slot));
        touched[acc][slot] = start_hit[acc][slot] || stop_hit[acc][slot] || release_hit[acc][slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (release_hit[acc][slot] || stop_hit[acc][slot] || fire_hit[acc][slot]) begin
            waiting[acc][slot] <= 1'b0;
          end else if (start_hit[acc][slot]) begin
            waiting[acc][slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (start_hit[acc][slot]) begin
          wait_start[acc][slot] <= port_time[acc];
          wait_gen[acc][slot]   <= start_gen[acc];
        end
      end
    end
  end

  // SWEEP
  // Every cycle the sweep reads one slot of each accelerator, the same slot number for all.
  // A slot that any event touches while it is in the sweep is left for the next pass, so the
  // flag read at the start still holds when the timeout is raised.
  logic [JOB_SLOT_W-1:0] sweep_slot;
  logic [JOB_SLOT_W-1:0] elapsed_slot;
  logic [JOB_SLOT_W-1:0] compare_slot;
  logic [NUM_ACCS-1:0] read_valid;
  logic [NUM_ACCS-1:0] elapsed_valid;
  logic [NUM_ACCS-1:0] expired;
  time_t [NUM_ACCS-1:0] read_start;
  time_t [NUM_ACCS-1:0] read_time;
  time_t [NUM_ACCS-1:0] elapsed;
  logic timer_on;

  assign timer_on = timeout != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_slot <= '0;
      elapsed_slot <= '0;
      compare_slot <= '0;
      fire_slot <= '0;
      read_valid <= '0;
      elapsed_valid <= '0;
      expired <= '0;
    end else begin
      sweep_slot   <= sweep_slot + 1'b1;
      elapsed_slot <= sweep_slot;
      compare_slot <= elapsed_slot;
      fire_slot    <= compare_slot;
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        read_valid[acc] <= waiting[acc][sweep_slot] && !cleared[acc][sweep_slot];
        elapsed_valid[acc] <= read_valid[acc] && !cleared[acc][elapsed_slot];
        expired[acc] <= elapsed_valid[acc] && !cleared[acc][compare_slot] && timer_on
            && (elapsed[acc] >= timeout);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      read_start[acc] <= wait_start[acc][sweep_slot];
      read_time[acc]  <= port_time[acc];
      elapsed[acc]    <= read_time[acc] - read_start[acc];
    end
  end

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        fire_hit[acc][slot] = fire[acc] && (pick_slot[acc] == JOB_SLOT_W'(slot));
        cleared[acc][slot]  = touched[acc][slot] || fire_hit[acc][slot];
      end
    end
  end

  // EXPIRED SLOTS
  // An expiry found by the sweep is kept in a flag per slot until its request is raised, so
  // that the expiries of one accelerator go out back to back and not one per sweep pass. The
  // slot keeps waiting until then, so that a header or release still clears its flag.
  logic [NUM_ACCS-1:0][NUM_SLOTS-1:0] due;
  logic [NUM_ACCS-1:0] pick_valid;
  time_t timeout_last;

  // A new TIMEOUT drops the flags, and the next pass finds the expiries under the new value.
  always_ff @(posedge clk) begin
    timeout_last <= timeout;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due <= '0;
    end else if (timeout != timeout_last) begin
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

  // lowest due slot of each accelerator
  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      pick_valid[acc] = due[acc] != '0;
      pick_slot[acc]  = '0;
      for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
        if (due[acc][slot]) begin
          pick_slot[acc] = JOB_SLOT_W'(slot);
        end
      end
    end
  end

  // TIMEOUT REQUESTS
  // One request per accelerator waits for the tag state port.
  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      fire[acc] = pick_valid[acc] && !touched[acc][pick_slot[acc]] && !timeout_valid[acc];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_valid <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (fire[acc]) begin
          timeout_valid[acc] <= 1'b1;
        end else if (timeout_ready[acc]) begin
          timeout_valid[acc] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      if (fire[acc]) begin
        timeout_slot[acc] <= pick_slot[acc];
        timeout_tag[acc]  <= slot_tag[acc][pick_slot[acc]];
        timeout_gen[acc]  <= wait_gen[acc][pick_slot[acc]];
      end
    end
  end

endmodule
