// Functional cover points of the fabric, taken at the top ports and unit interfaces.
module ytd_cover_top
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0]                    in_tvalid,
    input logic [NUM_PORTS-1:0]                    in_tready,
    input logic [NUM_PORTS-1:0][STREAM_DATA_W-1:0] in_tdata,
    input logic [NUM_PORTS-1:0]                    in_tlast,

    input logic [NUM_ACCS-1:0] acc_tvalid,
    input logic [NUM_ACCS-1:0] acc_tready,
    input logic [NUM_ACCS-1:0] acc_tlast,
    input logic [NUM_ACCS-1:0] credit_valid,
    input logic [NUM_ACCS-1:0] res_tvalid,
    input logic [NUM_ACCS-1:0] res_tready,
    input logic [NUM_ACCS-1:0] res_tlast,
    input logic [NUM_ACCS-1:0] acc_error,
    input logic [NUM_ACCS-1:0] acc_reset,

    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,

    input count_vec_t [NUM_EVENT_SOURCES-1:0] events,

    input logic                      commit_valid,
    input logic                      commit_drop,
    input acc_t                      commit_acc,
    input logic [NUM_PORTS-1:0]      admit_req_valid,
    input logic [NUM_PORTS-1:0]      admit_resp_valid,
    input admit_status_e [NUM_PORTS-1:0] admit_resp_status,
    input class_t [NUM_PORTS-1:0]    admit_class,
    input logic                      window_resp_valid,
    input window_status_e            window_resp_status,
    input logic [NUM_ACCS-1:0]       flushing,
    input class_cfg_t [NUM_CLASSES-1:0] class_cfg,
    input stream_cfg_t [NUM_STREAMS-1:0] stream_cfg,
    input logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] ring_write,
    input logic [NUM_STREAMS-1:0][FRAME_W-1:0] window_start,
    input logic [NUM_STREAMS-1:0][CONTEXTS_PER_STREAM-1:0] context_busy,

    // Inside the tracker and the queue manager
    input logic                                      tag_available,
    input logic [NUM_CLASSES-1:0][CELL_COUNT_W-1:0] class_used
);

  localparam int unsigned PAGE_BEAT_W = 12 - $clog2(AXI_STRB_W);

  int cells_held;

  // ADMISSION PER PORT
  int unsigned admission_port;
  int unsigned admission_outcome;

  covergroup cg_admission;
    option.per_instance = 1;
    port: coverpoint admission_port {bins port[] = {[0 : NUM_PORTS - 1]};}
    outcome: coverpoint admission_outcome {
      bins drop_disabled = {CNT_DROP_DISABLED};
      bins drop_level = {CNT_DROP_LEVEL};
      bins drop_tile = {CNT_DROP_TILE};
      bins drop_halo = {CNT_DROP_HALO};
      bins drop_length = {CNT_DROP_LENGTH};
      bins drop_class_limit = {CNT_DROP_CLASS_LIMIT};
      bins drop_no_room = {CNT_DROP_NO_ROOM};
      bins drop_frame_old = {CNT_DROP_FRAME_OLD};
      bins drop_frame_ahead = {CNT_DROP_FRAME_AHEAD};
      bins drop_frame_closed = {CNT_DROP_FRAME_CLOSED};
      bins drop_malformed = {CNT_DROP_MALFORMED};
      bins admit_class[] = {[CNT_ADMIT_TILES : CNT_ADMIT_TILES + NUM_CLASSES - 1]};
    }
    port_outcome: cross port, outcome;
  endgroup

  // MALFORMED PAYLOAD SHAPES
  typedef enum int unsigned {
    SHAPE_HEADER_TLAST,
    SHAPE_EARLY_TLAST,
    SHAPE_LATE_TLAST
  } payload_shape_e;

  int unsigned payload_shape;

  covergroup cg_malformed;
    option.per_instance = 1;
    shape: coverpoint payload_shape {
      bins header_tlast = {SHAPE_HEADER_TLAST};
      bins early_tlast = {SHAPE_EARLY_TLAST};
      bins late_tlast = {SHAPE_LATE_TLAST};
    }
  endgroup

  // FLUSH CAUSE AND PHASE
  typedef enum int unsigned {
    CAUSE_ERROR,
    CAUSE_RESET,
    CAUSE_REGISTER
  } flush_cause_e;

  typedef enum int unsigned {
    PHASE_IDLE,
    PHASE_TILE_HALF_SENT,
    PHASE_RESULT_HALF_RECEIVED
  } flush_phase_e;

  int unsigned flush_cause;
  int unsigned flush_phase;
  logic flush_credit_first;
  logic flush_credit_last;

  covergroup cg_flush;
    option.per_instance = 1;
    cause: coverpoint flush_cause {
      bins error = {CAUSE_ERROR};
      bins reset = {CAUSE_RESET};
      bins register = {CAUSE_REGISTER};
    }
    phase: coverpoint flush_phase {
      bins idle = {PHASE_IDLE};
      bins tile_half_sent = {PHASE_TILE_HALF_SENT};
      bins result_half_received = {PHASE_RESULT_HALF_RECEIVED};
    }
    cause_phase: cross cause, phase;
  endgroup

  covergroup cg_flush_credit;
    option.per_instance = 1;
    first_cycle: coverpoint flush_credit_first {bins credit = {1'b1};}
    last_cycle: coverpoint flush_credit_last {bins credit = {1'b1};}
  endgroup

  // RESULT AND FAULT COUNTERS
  int unsigned result_event;

  covergroup cg_results;
    option.per_instance = 1;
    result_event: coverpoint result_event {
      bins timeout = {CNT_TIMEOUT};
      bins flush = {CNT_FLUSH};
      bins missing = {CNT_MISSING};
      bins late_result = {CNT_LATE_RESULT};
      bins stale_result = {CNT_STALE_RESULT};
      bins flush_result = {CNT_FLUSH_RESULT};
      bins result_error = {CNT_RESULT_ERROR};
      bins result_length = {CNT_RESULT_LENGTH};
      bins write_error = {CNT_WRITE_ERROR};
      bins credit_error = {CNT_CREDIT_ERROR};
      bins flush_credit = {CNT_FLUSH_CREDIT};
      bins records = {CNT_RECORDS};
      bins ring_stall = {CNT_RING_STALL};
      bins frames_skipped = {CNT_FRAMES_SKIPPED};
      bins cas_lost = {CNT_CAS_LOST};
    }
  endgroup

  // FRAME WINDOW
  logic wrap_four_in_flight;
  logic ring_wrap;

  int unsigned frames_opened;
  logic context_reused;

  covergroup cg_window;
    option.per_instance = 1;
    opened: coverpoint frames_opened {
      bins one = {1};
      bins several = {[2 : CONTEXTS_PER_STREAM]};
    }
    reused: coverpoint context_reused {bins reused = {1'b1};}
    status: coverpoint window_resp_status iff (window_resp_valid) {
      bins open = {WINDOW_OK};
      bins old = {WINDOW_OLD};
      bins ahead = {WINDOW_AHEAD};
      bins closed = {WINDOW_CLOSED};
    }
    wrap_four_in_flight: coverpoint wrap_four_in_flight {bins wrap = {1'b1};}
    ring_wrap: coverpoint ring_wrap {bins wrap = {1'b1};}
  endgroup

  // TAG POOL AND RESERVATIONS
  logic tag_pool_empty;
  logic reservation_filled;
  logic buffer_full;
  logic port_waiting;

  covergroup cg_tag_pool;
    option.per_instance = 1;
    pool_empty: coverpoint tag_pool_empty {bins empty = {1'b1};}
    reservation: coverpoint reservation_filled {bins filled = {1'b1};}
    buffer: coverpoint buffer_full {bins full = {1'b1};}
    waiting: coverpoint port_waiting {bins waiting = {1'b1};}
    empty_filled_full: cross pool_empty, reservation, buffer;
  endgroup

  // WRITE BURSTS
  logic burst_odd_start;
  logic burst_page_end;
  logic burst_last_partial;
  int unsigned burst_beats;

  covergroup cg_burst;
    option.per_instance = 1;
    odd_start: coverpoint burst_odd_start {bins even = {1'b0}; bins odd = {1'b1};}
    page_end: coverpoint burst_page_end {bins page_end = {1'b1};}
    last_partial: coverpoint burst_last_partial {bins partial = {1'b1};}
    beats: coverpoint burst_beats {
      bins one = {1};
      bins some = {[2 : AXI_MAX_BEATS - 1]};
      bins full = {AXI_MAX_BEATS};
    }
    odd_page_end: cross odd_start, page_end;
  endgroup

  int unsigned writes_outstanding;

  covergroup cg_outstanding;
    option.per_instance = 1;
    writes: coverpoint writes_outstanding {
      bins none = {0};
      bins some = {[1 : 47]};
      bins many = {[48 : 63]};
      bins limit = {64};
    }
  endgroup

  // CONCURRENCY
  logic credit_meets_commit;
  logic ports_ask_together;

  covergroup cg_concurrency;
    option.per_instance = 1;
    credit_meets_commit: coverpoint credit_meets_commit {bins hit = {1'b1};}
    ports_ask_together: coverpoint ports_ask_together {bins hit = {1'b1};}
  endgroup

  cg_admission admission = new();
  cg_malformed malformed = new();
  cg_flush flush = new();
  cg_flush_credit flush_credit = new();
  cg_results results = new();
  cg_window window = new();
  cg_tag_pool tag_pool = new();
  cg_burst burst = new();
  cg_outstanding outstanding = new();
  cg_concurrency concurrency = new();

  // INGRESS BEAT COUNTS
  // Payload beats taken since each port's header beat, and the beats its length asks for
  logic [NUM_PORTS-1:0] in_packet;
  logic [NUM_PORTS-1:0][15:0] in_beats;
  logic [NUM_PORTS-1:0][15:0] in_expected;

  // CONTEXT RELEASES
  logic [NUM_STREAMS-1:0][CONTEXTS_PER_STREAM-1:0] context_busy_q;
  logic [NUM_STREAMS-1:0][CONTEXTS_PER_STREAM-1:0] context_released;

  // PACKET TRACKING
  logic [NUM_ACCS-1:0] tile_open;
  logic [NUM_ACCS-1:0] result_open;
  logic [NUM_ACCS-1:0] flushing_q;
  logic [NUM_ACCS-1:0] credit_valid_q;
  logic [NUM_ACCS-1:0] error_seen;
  logic [NUM_ACCS-1:0] reset_seen;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] ring_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= '0;
      in_beats <= '0;
      in_expected <= '0;
      context_busy_q <= context_busy;
      context_released <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (in_tvalid[port] && in_tready[port]) begin
          if (!in_packet[port]) begin
            in_expected[port] <= (in_tdata[port][55:40] + 16'd15) >> 4;
            in_beats[port] <= '0;
          end else begin
            in_beats[port] <= in_beats[port] + 16'd1;
          end
          in_packet[port] <= !in_tlast[port];
        end
      end
      context_busy_q <= context_busy;
      context_released <= context_released | (context_busy_q & ~context_busy);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_open <= '0;
      result_open <= '0;
      flushing_q <= '0;
      credit_valid_q <= '0;
      error_seen <= '0;
      reset_seen <= '0;
      ring_write_q <= ring_write;
    end else begin
      // A flush cuts both packets, and the phase is sampled from the values before it
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (flushing[acc] && !flushing_q[acc]) begin
          tile_open[acc] <= 1'b0;
          result_open[acc] <= 1'b0;
        end
        if (acc_tvalid[acc] && acc_tready[acc]) tile_open[acc] <= !acc_tlast[acc];
        if (res_tvalid[acc] && res_tready[acc]) result_open[acc] <= !res_tlast[acc];
      end
      flushing_q <= flushing;
      credit_valid_q <= credit_valid;
      // A cause seen during a flush joins it and names no new one
      error_seen <= (error_seen | acc_error) & ~(flushing ^ flushing_q);
      reset_seen <= (reset_seen | acc_reset) & ~(flushing ^ flushing_q);
      ring_write_q <= ring_write;
    end
  end

  // BURST PAIRING
  // W may run ahead of its AW, so each side keeps its own record by burst number
  // and a burst is sampled once both are known.
  localparam int unsigned BURST_RING = 256;

  logic [BURST_RING-1:0] aw_page_end;
  logic [BURST_RING-1:0][8:0] aw_beats;
  logic [BURST_RING-1:0] w_odd_start;
  logic [BURST_RING-1:0] w_last_partial;
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned paired_count;
  int unsigned b_count;
  logic w_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count <= 0;
      b_count <= 0;
      w_first <= 1'b1;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_page_end[aw_count%BURST_RING] <= PAGE_BEAT_W'(page_beat(m_axi_awaddr) + m_axi_awlen) == '1;
        aw_beats[aw_count%BURST_RING] <= m_axi_awlen + 9'd1;
        aw_count <= aw_count + 1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_first) w_odd_start[w_count%BURST_RING] <= first_lane_odd(m_axi_wstrb);
        if (m_axi_wlast) begin
          w_last_partial[w_count%BURST_RING] <= !(&m_axi_wstrb);
          w_count <= w_count + 1;
        end
        w_first <= m_axi_wlast;
      end
      if (m_axi_bvalid && m_axi_bready) b_count <= b_count + 1;
    end
  end

  function automatic logic [PAGE_BEAT_W-1:0] page_beat(logic [AXI_ADDR_W-1:0] addr);
    return addr[11-:PAGE_BEAT_W];
  endfunction

  function automatic logic first_lane_odd(logic [AXI_STRB_W-1:0] strb);
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      if (strb[lane]) return lane[0];
    end
    return 1'b0;
  endfunction

  function automatic logic [RING_IDX_W-1:0] ring_mask(logic [RING_LOG2_W-1:0] ring_log2);
    return RING_IDX_W'((1 << ring_log2) - 1);
  endfunction

  // SAMPLING
  // Each group is sampled once per event, several times in a cycle where
  // several ports or accelerators have one, so the fields are set blocking.
  always @(posedge clk) begin
    if (!rst_n) begin
      paired_count <= 0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        admission_port = port;
        for (int outcome = CNT_DROP_DISABLED; outcome <= CNT_DROP_MALFORMED; outcome++) begin
          if (events[EVENT_INGRESS+port][outcome] != '0) begin
            admission_outcome = outcome;
            admission.sample();
          end
        end
        if (admit_resp_valid[port] && admit_resp_status[port] == ADMIT_OK) begin
          admission_outcome = CNT_ADMIT_TILES + 32'(admit_class[port]);
          admission.sample();
        end
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (in_tvalid[port] && in_tready[port]) begin
          if (!in_packet[port] && in_tlast[port]) begin
            payload_shape = SHAPE_HEADER_TLAST;
            malformed.sample();
          end else if (in_packet[port] && in_tlast[port] && in_beats[port] + 16'd1 < in_expected[port]) begin
            payload_shape = SHAPE_EARLY_TLAST;
            malformed.sample();
          end else if (in_packet[port] && in_beats[port] + 16'd1 == in_expected[port] && !in_tlast[port]) begin
            payload_shape = SHAPE_LATE_TLAST;
            malformed.sample();
          end
        end
      end

      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (flushing[acc] && !flushing_q[acc]) begin
          flush_cause = (acc_error[acc] || error_seen[acc]) ? CAUSE_ERROR :
              (acc_reset[acc] || reset_seen[acc]) ? CAUSE_RESET : CAUSE_REGISTER;
          flush_phase = tile_open[acc] ? PHASE_TILE_HALF_SENT :
              result_open[acc] ? PHASE_RESULT_HALF_RECEIVED : PHASE_IDLE;
          flush.sample();
        end
        flush_credit_first = flushing[acc] && !flushing_q[acc] && credit_valid[acc];
        flush_credit_last = flushing_q[acc] && !flushing[acc] && credit_valid_q[acc];
        if (flush_credit_first || flush_credit_last) flush_credit.sample();
      end

      for (int counter = CNT_TIMEOUT; counter < NUM_COUNTERS; counter++) begin
        for (int source = EVENT_QUEUE; source < NUM_EVENT_SOURCES; source++) begin
          if (events[source][counter] != '0) begin
            result_event = counter;
            results.sample();
          end
        end
      end

      wrap_four_in_flight = 1'b0;
      ring_wrap = 1'b0;
      frames_opened = 0;
      context_reused = 1'b0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if ($countones(context_busy[stream] & ~context_busy_q[stream]) > frames_opened) begin
          frames_opened = $countones(context_busy[stream] & ~context_busy_q[stream]);
        end
        if ((context_busy[stream] & ~context_busy_q[stream] & context_released[stream]) != '0) begin
          context_reused = 1'b1;
        end
        if (&context_busy[stream] &&
            window_start[stream] > FRAME_W'(2 ** FRAME_W - CONTEXTS_PER_STREAM)) begin
          wrap_four_in_flight = 1'b1;
        end
        if (ring_write[stream] != ring_write_q[stream] &&
            (ring_write[stream] & ring_mask(stream_cfg[stream].ring_log2)) == '0) begin
          ring_wrap = 1'b1;
        end
      end
      window.sample();

      tag_pool_empty = !tag_available;
      reservation_filled = 1'b0;
      cells_held = 0;
      for (int tile_class = 0; tile_class < NUM_CLASSES; tile_class++) begin
        if (class_cfg[tile_class].reserve != '0 && class_used[tile_class] >= class_cfg[tile_class].reserve) begin
          reservation_filled = 1'b1;
        end
        cells_held += int'(class_used[tile_class]);
      end
      buffer_full = cells_held >= NUM_CELLS;
      port_waiting = |admit_req_valid;
      tag_pool.sample();

      if (paired_count < aw_count && paired_count < w_count) begin
        burst_odd_start = w_odd_start[paired_count%BURST_RING];
        burst_last_partial = w_last_partial[paired_count%BURST_RING];
        burst_page_end = aw_page_end[paired_count%BURST_RING];
        burst_beats = 32'(aw_beats[paired_count%BURST_RING]);
        burst.sample();
        paired_count <= paired_count + 1;
      end

      writes_outstanding = aw_count - b_count;
      outstanding.sample();

      credit_meets_commit = commit_valid && !commit_drop && credit_valid[commit_acc];
      ports_ask_together = $countones(admit_req_valid) > 1;
      concurrency.sample();
    end
  end

endmodule
