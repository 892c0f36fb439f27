// Dispatcher: descriptor copy, job queues, credit counters and the egress engines.
module ytd_dispatcher
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ytd_cfg_if.unit              cfg,
    ytd_grant_if.unit            grant,
    ytd_commit_if.unit           commit,
    ytd_cell_rd_if.engine        cell_rd   [NUM_ACCS],
    ytd_acc_status_if.dispatcher acc_status,
    ytd_sent_if.dispatcher       sent,

    output logic [NUM_ACCS-1:0]                    acc_tvalid,
    input  logic [NUM_ACCS-1:0]                    acc_tready,
    output logic [NUM_ACCS-1:0][STREAM_DATA_W-1:0] acc_tdata,
    output logic [NUM_ACCS-1:0][STREAM_KEEP_W-1:0] acc_tkeep,
    output logic [NUM_ACCS-1:0]                    acc_tlast,

    input logic [NUM_ACCS-1:0]                   credit_valid,
    input logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] credit_jobs,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] credit_cells,

    input logic [NUM_ACCS-1:0] acc_reset,

    output count_vec_t events
);

  localparam int unsigned JOB_SUM_W = JOB_COUNT_W + 2;
  localparam int unsigned ACC_COUNT_W = $clog2(NUM_ACCS + 1);
  localparam int unsigned PLACE_COUNT_W = 3;

  // COMMIT STAGE
  logic commit_take;
  logic push_pending;
  acc_t push_acc;
  cell_t push_head_cell;
  tile_cells_t push_cells;
  class_t push_class;
  acc_header_t grant_header;
  acc_header_t read_header;

  // ENGINES
  logic [NUM_ACCS-1:0] push_valid;
  logic [NUM_ACCS-1:0][1:0] jobs_queued;  // decided, header beat not presented, not discarded
  logic [NUM_ACCS-1:0][PLACE_COUNT_W-1:0] places_free;
  logic [NUM_ACCS-1:0] queue_room;

  // CREDITS
  logic [NUM_ACCS-1:0] flushing;
  logic [NUM_ACCS-1:0] flushing_last;
  logic [NUM_ACCS-1:0] flush_view;  // in a flush or in its notice cycle
  logic [NUM_ACCS-1:0] return_valid;
  logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] return_jobs;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] return_cells;
  logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] job_credits;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits;
  logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] job_limit;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_limit;
  logic [NUM_ACCS-1:0] take_credit;
  logic [NUM_ACCS-1:0] credit_clamp;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_added;
  logic [NUM_ACCS-1:0] flush_return;

  count_vec_t events_next;

  // DESCRIPTOR COPY
  always_comb begin
    grant_header = '0;
    grant_header.core_height = grant.desc.core_height;
    grant_header.core_width = grant.desc.core_width;
    grant_header.tag_id = grant.tag_id;
    grant_header.halo_bottom = grant.desc.halo_bottom;
    grant_header.halo_top = grant.desc.halo_top;
    grant_header.halo_right = grant.desc.halo_right;
    grant_header.halo_left = grant.desc.halo_left;
    grant_header.payload_len = grant.desc.payload_len;
    grant_header.tile_class = grant.desc.tile_class;
    grant_header.model = grant.desc.model;
    grant_header.tile_y = grant.desc.tile_y;
    grant_header.tile_x = grant.desc.tile_x;
    grant_header.level = grant.desc.level;
    grant_header.stream = grant.desc.stream;
    grant_header.frame = grant.desc.frame;
  end

  assign commit_take = commit.valid && !commit.drop;

  // A tag's grant always precedes its commit by far, so the read never meets
  // the write of the same tag.
  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(acc_header_t))
  ) u_header_ram (
      .clk       (clk),
      .write     (grant.valid),
      .write_addr(grant.tag_id.tag),
      .write_data(grant_header),
      .read      (commit_take),
      .read_addr (commit.tag),
      .read_data (read_header)
  );

  // JOB PUSH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_pending <= 1'b0;
    end else begin
      push_pending <= commit_take;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_take) begin
      push_acc <= commit.acc;
      push_head_cell <= commit.head_cell;
      push_cells <= commit.cells;
      push_class <= commit.tile_class;
    end
  end

  // A turn needs a free place beside the one that the push in flight takes, so every push finds a
  // place.
  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      push_valid[acc] = push_pending && push_acc == acc_t'(acc);
      queue_room[acc] = ((jobs_queued[acc] + 2'(push_valid[acc])) < 2'd2)
          && (places_free[acc] > PLACE_COUNT_W'(push_valid[acc]));
    end
  end

  assign acc_status.queue_room = queue_room;

  // EGRESS ENGINES
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_engine
    ytd_egress_engine u_engine (
        .clk            (clk),
        .rst_n          (rst_n),
        .push_valid     (push_valid[acc]),
        .push_header    (read_header),
        .push_head_cell (push_head_cell),
        .push_cells     (push_cells),
        .push_class     (push_class),
        .jobs_queued    (jobs_queued[acc]),
        .places_free    (places_free[acc]),
        .start_valid    (cell_rd[acc].start_valid),
        .start_ready    (cell_rd[acc].start_ready),
        .start_head_cell(cell_rd[acc].start_head_cell),
        .start_cells    (cell_rd[acc].start_cells),
        .start_class    (cell_rd[acc].start_class),
        .room           (cell_rd[acc].room),
        .cell_issue     (cell_rd[acc].cell_issue),
        .word_valid     (cell_rd[acc].word_valid),
        .word_data      (cell_rd[acc].word_data),
        .word_last      (cell_rd[acc].word_last),
        .tvalid         (acc_tvalid[acc]),
        .tready         (acc_tready[acc]),
        .tdata          (acc_tdata[acc]),
        .tkeep          (acc_tkeep[acc]),
        .tlast          (acc_tlast[acc]),
        .acc_reset      (acc_reset[acc]),
        .flushing       (acc_status.flushing[acc]),
        .flush_next     (acc_status.flush_next[acc]),
        .sent_valid     (sent.sent_valid[acc]),
        .sent_ready     (sent.sent_ready[acc]),
        .sent_tag       (sent.sent_tag[acc]),
        .sent_gen       (sent.sent_gen[acc]),
        .discard_valid  (sent.discard_valid[acc]),
        .discard_ready  (sent.discard_ready[acc]),
        .discard_tag    (sent.discard_tag[acc]),
        .discard_gen    (sent.discard_gen[acc])
    );
  end

  // CREDIT RETURNS
  // Returns are registered first. A return in the notice cycle would be added in the first cycle of
  // the flush, when the counters clear, so it is taken as falling at the start and is dropped and
  // counted with the returns seen during the flush.
  assign flushing   = acc_status.flushing;
  assign flush_view = acc_status.flushing | acc_status.flush_next;

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      take_credit[acc]  = commit_take && commit.acc == acc_t'(acc);
      flush_return[acc] = credit_valid[acc] && flush_view[acc];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid  <= '0;
      flushing_last <= '1;
    end else begin
      return_valid  <= credit_valid & ~flush_view;
      flushing_last <= flushing;
    end
  end

  // The cells of a return are registered as zero when no return is taken, so the valid stays off
  // the clamp sum.
  always_ff @(posedge clk) begin
    return_jobs <= credit_jobs;
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      return_cells[acc] <= (credit_valid[acc] && !flush_view[acc]) ? credit_cells[acc] : '0;
    end
  end

  // ADVERTISED LIMITS
  // The limits follow the registers only during a flush. The counters load them as the flush ends,
  // and both clamps keep them until the next flush, so a live write never moves a bound.
  always_ff @(posedge clk) begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      if (flushing[acc]) begin
        job_limit[acc]  <= cfg.acc_cfg[acc].jobs;
        cell_limit[acc] <= cfg.acc_cfg[acc].cells;
      end
    end
  end

  // CELL TAKE
  // The commit's cells reach the cell counter and the room one cycle after the commit, from a
  // register of their own, because the commit arrives too late in the cycle to go through the
  // adders. The counter and the room then stand before the take, and every view subtracts it.
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_taken <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        cell_taken[acc] <= take_credit[acc] ? CELL_COUNT_W'(commit.cells) : '0;
      end
    end
  end

  // CELL RETURN CLAMP
  // A return is clamped one cycle before it is added to the counter. The clamp is against the
  // room, which is the advertised value less the counter and less the clamped return still to be
  // added, so a return never lifts the counter above the advertised value. The room register
  // lacks the take of the last cycle, and the clamp is the sign of room plus take less return.
  localparam int unsigned ROOM_SUM_W = CELL_COUNT_W + 2;

  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_room;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] room_taken;
  logic [NUM_ACCS-1:0][ROOM_SUM_W-1:0] room_left;
  logic [NUM_ACCS-1:0] cell_over;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_shown;

  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      room_taken[acc] = cell_room[acc] + cell_taken[acc];
      room_left[acc] = ROOM_SUM_W'(cell_room[acc]) + ROOM_SUM_W'(cell_taken[acc])
          - ROOM_SUM_W'(return_cells[acc]);
      cell_over[acc] = room_left[acc][ROOM_SUM_W-1];
      cell_shown[acc] = cell_credits[acc] + cell_added[acc] - cell_taken[acc];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_added <= '0;
      cell_room  <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        if (flushing[acc] || flushing_last[acc]) begin
          cell_room[acc] <= '0;
        end else if (cell_over[acc]) begin
          cell_room[acc] <= '0;
        end else begin
          cell_room[acc] <= CELL_COUNT_W'(room_left[acc]);
        end

        // The added cells read zero without a return, so no sum needs the valid
        if (!return_valid[acc] || flushing[acc]) begin
          cell_added[acc] <= '0;
        end else begin
          cell_added[acc] <= cell_over[acc] ? room_taken[acc] : return_cells[acc];
        end
      end
    end
  end

  // CREDIT COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_credits  <= '0;
      cell_credits <= '0;
      credit_clamp <= '0;
    end else begin
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        logic [JOB_SUM_W-1:0] job_sum;
        logic job_over;
        logic [JOB_COUNT_W-1:0] job_base;

        job_sum = JOB_SUM_W'(job_credits[acc])
            + (return_valid[acc] ? JOB_SUM_W'(return_jobs[acc]) : '0);
        job_over = job_sum > JOB_SUM_W'(job_limit[acc]);
        job_base = job_over ? job_limit[acc] : JOB_COUNT_W'(job_sum);

        credit_clamp[acc] <= 1'b0;
        if (flushing[acc]) begin
          job_credits[acc]  <= '0;
          cell_credits[acc] <= '0;
        end else if (flushing_last[acc]) begin
          job_credits[acc]  <= job_limit[acc];
          cell_credits[acc] <= cell_limit[acc];
        end else begin
          job_credits[acc]  <= job_base - JOB_COUNT_W'(take_credit[acc]);
          cell_credits[acc] <= cell_shown[acc];
          credit_clamp[acc] <= return_valid[acc] && (job_over || cell_over[acc]);
        end
      end
    end
  end

  // Counters read zero from the first cycle of a flush. The scheduler reads the cell counter
  // without the take of the last cycle, which is safe because it reads an accelerator's counter
  // only while that accelerator has no commit of its own in the last cycle. The register view
  // subtracts the take and adds a cell return in the cycle its job credit lands.
  always_comb begin
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      acc_status.job_credits[acc] = flushing[acc] ? '0 : job_credits[acc];
      acc_status.cell_credits[acc] = flushing[acc] ? '0 : cell_credits[acc];
      acc_status.cell_credits_shown[acc] = flushing[acc] ? '0 : cell_shown[acc];
    end
  end

  // EVENTS
  always_comb begin
    logic [ACC_COUNT_W-1:0] clamps;
    logic [ACC_COUNT_W-1:0] flush_returns;

    events_next = '0;
    clamps = '0;
    flush_returns = '0;
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      clamps = clamps + ACC_COUNT_W'(credit_clamp[acc]);
      flush_returns = flush_returns + ACC_COUNT_W'(flush_return[acc]);
    end

    events_next[CNT_CREDIT_ERROR] = COUNT_STEP_W'(clamps);
    events_next[CNT_FLUSH_CREDIT] = COUNT_STEP_W'(flush_returns);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= events_next;
    end
  end

endmodule
