// Enqueue and abort arbitration, ready lists, class accounting and reclaim jobs of the cell buffer.
module ytd_queue_manager
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ytd_cfg_if.unit           cfg,
    ytd_enq_if.queue          enq         [NUM_PORTS],
    ytd_reserve_if.queue      reserve,
    ytd_grant_if.unit         grant,
    ytd_head_if.queue         head,
    ytd_commit_if.unit        commit,
    ytd_buffer_queue_if.queue buffer_queue,

    output count_vec_t events
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_FILL_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH);

  typedef struct packed {
    cell_t head_cell;
    tile_cells_t cells;
    class_t tile_class;
  } job_t;

  // PORT UNPACK
  logic [NUM_PORTS-1:0] enq_valid;
  tag_t [NUM_PORTS-1:0] enq_tag;
  cell_t [NUM_PORTS-1:0] enq_head_cell;
  logic [NUM_PORTS-1:0] enq_grant;
  logic [NUM_PORTS-1:0] abort_valid;
  class_t [NUM_PORTS-1:0] abort_class;
  cell_t [NUM_PORTS-1:0] abort_head_cell;
  tile_cells_t [NUM_PORTS-1:0] abort_written;
  tile_cells_t [NUM_PORTS-1:0] abort_unwritten;
  logic [NUM_PORTS-1:0] abort_grant;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_unpack
    assign enq_valid[port] = enq[port].enq_valid;
    assign enq_tag[port] = enq[port].enq_tag;
    assign enq_head_cell[port] = enq[port].enq_head_cell;
    assign enq[port].enq_ready = enq_grant[port];
    assign abort_valid[port] = enq[port].abort_valid;
    assign abort_class[port] = enq[port].abort_class;
    assign abort_head_cell[port] = enq[port].abort_head_cell;
    assign abort_written[port] = enq[port].abort_written;
    assign abort_unwritten[port] = enq[port].abort_unwritten;
    assign enq[port].abort_ready = abort_grant[port];
  end

  // RECLAIM JOB FIFO
  job_t [JOB_DEPTH-1:0] jobs;
  logic [JOB_PTR_W-1:0] job_read;
  logic [JOB_PTR_W-1:0] job_write;
  logic [JOB_FILL_W-1:0] job_count;
  logic drop_push;
  logic abort_push;
  logic job_pop;
  logic abort_room;
  job_t drop_job;
  job_t abort_job;

  // A drop must never wait, so an abort is taken only with room left for a drop in the same cycle
  assign head.drop_room = job_count < JOB_FILL_W'(JOB_DEPTH);
  assign abort_room = job_count < JOB_FILL_W'(JOB_DEPTH - 1);
  assign drop_push = commit.valid && commit.drop;
  assign drop_job = '{
          head_cell: commit.head_cell,
          cells: commit.cells,
          tile_class: commit.tile_class
      };
  assign job_pop = buffer_queue.walk_valid && buffer_queue.walk_ready;

  // An abort job takes its place and its count in the cycle of the abort, and is written in the
  // next one, because the abort arbiter is too late for the write of every entry. The walk
  // waits while the entry at its read pointer is that place.
  logic abort_held;
  logic [JOB_PTR_W-1:0] abort_place;
  job_t abort_job_held;

  // The pointer and count are summed without the abort, and the abort picks the sum plus one,
  // because the arbiter leaves no time for a carry behind it.
  logic [JOB_PTR_W-1:0] write_kept;
  logic [JOB_FILL_W-1:0] count_kept;

  assign write_kept = job_write + JOB_PTR_W'(drop_push);
  assign count_kept = job_count + JOB_FILL_W'(drop_push) - JOB_FILL_W'(job_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_read  <= '0;
      job_write <= '0;
      job_count <= '0;
      abort_held <= 1'b0;
      abort_place <= '0;
    end else begin
      job_read <= job_read + JOB_PTR_W'(job_pop);
      job_write <= abort_push ? write_kept + 1'b1 : write_kept;
      job_count <= abort_push ? count_kept + 1'b1 : count_kept;
      abort_held <= abort_push;
      abort_place <= write_kept;
    end
  end

  always_ff @(posedge clk) begin
    abort_job_held <= abort_job;
    if (drop_push) begin
      jobs[job_write] <= drop_job;
    end
    if (abort_held) begin
      jobs[abort_place] <= abort_job_held;
    end
  end

  assign buffer_queue.walk_valid = (job_count != '0) && !(abort_held && (abort_place == job_read));
  assign buffer_queue.walk_head_cell = jobs[job_read].head_cell;
  assign buffer_queue.walk_cells = jobs[job_read].cells;
  assign buffer_queue.walk_class = jobs[job_read].tile_class;

  // ENQUEUE AND ABORT ARBITERS
  // A port is served only once the chain link of its last taken cell is written.
  logic [NUM_PORTS-1:0] enq_request;
  logic [NUM_PORTS-1:0] abort_request;
  logic [NUM_PORTS-1:0] abort_writes;  // the abort has written cells
  port_t enq_last;
  port_t abort_last;
  port_t candidate;
  logic enq_any;
  port_t enq_port;
  logic abort_any;
  port_t abort_port;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_abort_writes
    assign abort_writes[port] = abort_written[port] != '0;
  end

  always_comb begin
    enq_request   = enq_valid & ~buffer_queue.link_pending;
    abort_request = abort_valid & ~buffer_queue.link_pending;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (abort_writes[port] && !abort_room) begin
        abort_request[port] = 1'b0;
      end
    end

    enq_any = 1'b0;
    enq_port = '0;
    abort_any = 1'b0;
    abort_port = '0;
    for (int step = NUM_PORTS; step >= 1; step--) begin
      candidate = enq_last + port_t'(step);
      if (enq_request[candidate]) begin
        enq_any  = 1'b1;
        enq_port = candidate;
      end
      candidate = abort_last + port_t'(step);
      if (abort_request[candidate]) begin
        abort_any  = 1'b1;
        abort_port = candidate;
      end
    end

    enq_grant = '0;
    enq_grant[enq_port] = enq_any;
    abort_grant = '0;
    abort_grant[abort_port] = abort_any;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_last   <= port_t'(NUM_PORTS - 1);
      abort_last <= port_t'(NUM_PORTS - 1);
    end else begin
      if (enq_any) begin
        enq_last <= enq_port;
      end
      if (abort_any) begin
        abort_last <= abort_port;
      end
    end
  end

  // Taken from the grants, so that no written count is picked in front of the push
  assign abort_push = (abort_grant & abort_writes) != '0;
  assign abort_job = '{
          head_cell: abort_head_cell[abort_port],
          cells: abort_written[abort_port],
          tile_class: abort_class[abort_port]
      };

  // READY LISTS
  // Entry counts and used cells are observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_STREAMS-1:0][ TAG_COUNT_W-1:0] list_count;
  logic [NUM_CLASSES-1:0][CELL_COUNT_W-1:0] used;
  /* verilator lint_on UNUSEDSIGNAL */

  ytd_queue_manager_ready_lists u_ready_lists (
      .clk                (clk),
      .rst_n              (rst_n),
      .grant_valid        (grant.valid),
      .grant_tag          (grant.tag_id.tag),
      .grant_stream       (grant.desc.stream),
      .grant_cells        (grant.desc.cells),
      .grant_model        (grant.desc.model),
      .grant_class        (grant.desc.tile_class),
      .grant_frame_seq    (grant.frame_seq),
      .grant_deadline     (grant.deadline),
      .grant_late_time    (grant.late_time),
      .grant_admit_time   (grant.admit_time),
      .enq_valid          (enq_any),
      .enq_tag            (enq_tag[enq_port]),
      .enq_head_cell      (enq_head_cell[enq_port]),
      .deq_valid          (commit.valid),
      .deq_stream         (commit.stream),
      .head               (head.head),
      .queued             (head.queued),
      .count              (list_count)
  );

  // CLASS ACCOUNTING

  ytd_queue_manager_accounting u_accounting (
      .clk          (clk),
      .rst_n        (rst_n),
      .class_cfg    (cfg.class_cfg),
      .req_valid    (reserve.req_valid),
      .req_class    (reserve.req_class),
      .req_cells    (reserve.req_cells),
      .resp_valid   (reserve.resp_valid),
      .resp_status  (reserve.resp_status),
      .release_valid(reserve.release_valid),
      .release_class(reserve.release_class),
      .release_cells(reserve.release_cells),
      .abort_valid  (abort_any && (abort_unwritten[abort_port] != '0)),
      .abort_class  (abort_class[abort_port]),
      .abort_cells  (abort_unwritten[abort_port]),
      .free_valid   (buffer_queue.free_valid),
      .free_class   (buffer_queue.free_class),
      .used         (used)
  );

  // No counter of the package belongs to this unit
  assign events = '0;

endmodule
