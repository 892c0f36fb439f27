// Stream, cell read and queue assertions of one egress engine.
module ytd_egress_engine_checker
  import ytd_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH    = 16,
    parameter  int unsigned JOBS          = 5,
    parameter  int unsigned SLOT_W        = 3,
    parameter  int unsigned PLACE_COUNT_W = 3,
    localparam int unsigned FIFO_COUNT_W  = $clog2(FIFO_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                     push_valid,
    input logic [              1:0] jobs_queued,
    input logic [PLACE_COUNT_W-1:0] places_free,
    input logic [         JOBS-1:0] job_queued,
    input logic                     job_free,
    input logic [         JOBS-1:0] job_valid,
    input logic [         JOBS-1:0] job_opened,
    input logic [         JOBS-1:0] job_started,
    input logic [         JOBS-1:0] job_read,
    input logic [         JOBS-1:0] job_loaded,
    input logic [         JOBS-1:0] job_finished,
    input logic [         JOBS-1:0] job_discard,
    input logic                     oldest_done,
    input logic [       SLOT_W-1:0] oldest,
    input logic [         JOBS-1:0] push_select,
    input logic [       SLOT_W-1:0] start_slot,
    input logic [       SLOT_W-1:0] sink_slot,
    input logic                     load_beat,
    input logic                     load_header,
    input logic [        LEN_W-1:0] load_left,
    input logic                     load_final,

    input logic        start_valid,
    input logic        start_ready,
    input cell_t       start_head_cell,
    input tile_cells_t start_cells,
    input logic        cell_issue,
    input logic        word_valid,
    input logic        sink_found,

    input logic                    fifo_push,
    input logic                    fifo_pop,
    input logic [FIFO_COUNT_W-1:0] fifo_count,
    input logic [FIFO_COUNT_W-1:0] words_in_flight,

    input logic                     tvalid,
    input logic                     tready,
    input logic [STREAM_DATA_W-1:0] tdata,
    input logic [STREAM_KEEP_W-1:0] tkeep,
    input logic                     tlast,
    input logic                     acc_reset,
    input logic                     flushing,
    input logic                     flush_view,

    input logic sent_valid,
    input logic sent_ready,
    input tag_t sent_tag,
    input logic discard_valid,
    input logic discard_ready,
    input tag_t discard_tag,
    input gen_t discard_gen
);

  // TILE STREAM
  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready
      |=> acc_reset || (tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  )));

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) acc_reset |-> !tvalid);

  // HEADER BEATS IN A FLUSH
  // A header beat that was presented before the flush started stays presented until it is taken,
  // and no other header beat may appear during the flush.
  logic packet_start;  // the next beat presented is a header beat
  logic header_waiting;  // a header beat was presented and not taken

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_start   <= 1'b1;
      header_waiting <= 1'b0;
    end else begin
      if (acc_reset) begin
        packet_start <= 1'b1;
      end else if (tvalid && tready) begin
        packet_start <= tlast;
      end
      header_waiting <= tvalid && !tready && packet_start;
    end
  end

  a_no_header_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && packet_start && flushing |-> header_waiting);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> tkeep != '0 && ((tkeep & (tkeep + STREAM_KEEP_W'(1))) == '0));

  a_keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == '1);

  // JOB SLOTS
  // Slots held, counted from pushes and frees
  logic [PLACE_COUNT_W-1:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      held_count <= held_count + PLACE_COUNT_W'(push_valid) - PLACE_COUNT_W'(job_free);
    end
  end

  // Slot order from the oldest job, and the first job that still needs a cell read start or words,
  // found by search
  logic [JOBS-1:0][SLOT_W-1:0] order;
  logic [JOBS-1:0] ring_valid;
  logic [JOBS-1:0] others_opened;
  logic start_any;
  logic [SLOT_W-1:0] start_first;
  logic sink_any;
  logic [SLOT_W-1:0] sink_first;

  always_comb begin
    logic [SLOT_W-1:0] slot;
    slot = oldest;
    for (int step = 0; step < JOBS; step++) begin
      order[step] = slot;
      slot = (slot == SLOT_W'(JOBS - 1)) ? '0 : slot + SLOT_W'(1);
    end
    start_any = 1'b0;
    start_first = '0;
    sink_any = 1'b0;
    sink_first = '0;
    for (int step = JOBS - 1; step >= 0; step--) begin
      ring_valid[step] = 32'(step) < 32'(held_count);
      if (job_valid[order[step]] && !job_started[order[step]]) begin
        start_any   = 1'b1;
        start_first = order[step];
      end
      if (job_valid[order[step]] && job_started[order[step]] && !job_read[order[step]]) begin
        sink_any   = 1'b1;
        sink_first = order[step];
      end
    end
    others_opened = job_valid & job_opened;
    others_opened[oldest] = 1'b0;
  end

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(oldest) < JOBS && 32'(start_slot) < JOBS
      && 32'(sink_slot) < JOBS);

  for (genvar step = 0; step < JOBS; step++) begin : g_ring
    a_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[order[step]] == ring_valid[step]);
  end

  a_push_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_select == JOBS'(1) << (32'(held_count) == JOBS ? oldest : order[held_count]));

  a_start_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) start_any |-> start_slot == start_first);

  a_sink_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) sink_any |-> sink_slot == sink_first);

  // The dispatcher gives a turn only with a slot free beside the push in flight, so a push never
  // lands on a held slot, not even one that is freed in the same cycle.
  a_push_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> (push_select & job_valid) == '0);

  a_places_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(places_free) == JOBS - 32'(held_count));

  // Besides the oldest job only the next one can have its header beat presented, and only once the
  // oldest is finished and read, so that it leaves its slot in this cycle.
  a_presented_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      others_opened == '0 || (others_opened == JOBS'(1) << order[1] && job_finished[oldest]
      && job_read[oldest]));

  // The registered flag equals the state of the oldest job that it stands for
  a_oldest_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      oldest_done == (job_valid[oldest] && job_loaded[oldest] && job_read[oldest]
      && !job_discard[oldest]));

  // With the words of a tile arrived, the header beat of the next tile is loaded in the cycle its
  // last beat is taken.
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && tready && tlast && job_read[oldest] && job_valid[order[1]] && !job_discard[order[1]]
      && !flush_view |-> load_beat && load_header);

  a_load_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      !load_header |-> load_final == (load_left <= LEN_W'(STREAM_DATA_W / 8)));

  // DISPATCH QUEUE
  // Jobs pushed outside a reset or flush, less header beats loaded and less the queued jobs that a
  // reset or flush discards, counted apart. A push lands one cycle after its commit, so a reset in
  // the cycle before also discards it.
  logic reset_before;
  logic [2:0] queue_count;
  logic [2:0] queue_discards;

  always_comb begin
    queue_discards = '0;
    for (int slot = 0; slot < JOBS; slot++) begin
      queue_discards = queue_discards
          + 3'((acc_reset || flush_view) && job_valid[slot] && !job_opened[slot]
          && !job_discard[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_before <= 1'b0;
      queue_count  <= '0;
    end else begin
      reset_before <= acc_reset;
      queue_count <= queue_count
          + 3'(push_valid && !acc_reset && !reset_before && !flush_view)
          - 3'(load_beat && load_header) - queue_discards;
    end
  end

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(jobs_queued) == queue_count);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'd2);

  a_discard_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (job_queued & job_discard) == '0);

  // DISCARDED JOBS
  // In a flush every held job whose header beat is not loaded is discarded.
  a_flush_discards :
  assert property (@(posedge clk) disable iff (!rst_n)
      flushing |-> (job_valid & ~job_opened & ~job_discard) == '0);

  // A discarded job waits only on the cell buffer, the tracker, the accelerator and the tile in
  // progress ahead of it. Cycles without any of these waits are counted per slot, and the engine's
  // own steps (a report of two cycles and a free of one for each job) must end the job within the
  // bound.
  localparam int unsigned LEAVE_LIMIT = 4 * JOBS;
  localparam int unsigned LEAVE_W = 5;

  logic outside_wait;
  logic [JOBS-1:0][LEAVE_W-1:0] leave_wait;

  assign outside_wait = (start_valid && !start_ready) || sink_found
      || (discard_valid && !discard_ready) || (sent_valid && !sent_ready) || (tvalid && !tready)
      || (job_valid[oldest] && !job_discard[oldest] && !job_finished[oldest]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leave_wait <= '0;
    end else begin
      for (int slot = 0; slot < JOBS; slot++) begin
        if (!job_valid[slot] || !job_discard[slot]) begin
          leave_wait[slot] <= '0;
        end else if (!outside_wait && leave_wait[slot] != '1) begin
          leave_wait[slot] <= leave_wait[slot] + 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < JOBS; slot++) begin : g_leave
    a_discard_leaves :
    assert property (@(posedge clk) disable iff (!rst_n)
        leave_wait[slot] <= LEAVE_W'(LEAVE_LIMIT))
    else $error("discarded job in slot %0d held %0d cycles with nothing outside to wait on", slot,
                leave_wait[slot]);
  end

  // CELL READS
  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready
      |=> start_valid && $stable(
      start_head_cell
  ) && $stable(
      start_cells
  ));

  a_word_expected :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> sink_found);

  a_words_issued :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> words_in_flight != '0);

  a_issue_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_issue |-> 32'(fifo_count) + 32'(words_in_flight) <= FIFO_DEPTH - WORDS_PER_CELL);

  // EGRESS FIFO
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && !fifo_pop |-> 32'(fifo_count) < FIFO_DEPTH);

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count != '0);

  // REPORTS
  a_sent_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid && !sent_ready |=> sent_valid && $stable(
      sent_tag
  ));

  a_discard_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_valid && !discard_ready |=> discard_valid && $stable(
      {discard_tag, discard_gen}
  ));

endmodule
