// Queue manager under a tracker that grants free tags, ports that close each tile once on a head
// cell that is not held, and a scheduler that commits only a valid head with its own fields.
module ytd_handover_formal
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        grant_valid,
    input tag_t        grant_tag,
    input stream_t     grant_stream,
    input tile_cells_t grant_cells,

    input logic        [NUM_PORTS-1:0] enq_valid,
    input tag_t        [NUM_PORTS-1:0] enq_tag,
    input cell_t       [NUM_PORTS-1:0] enq_head_cell,
    input logic        [NUM_PORTS-1:0] abort_valid,
    input class_t      [NUM_PORTS-1:0] abort_class,
    input cell_t       [NUM_PORTS-1:0] abort_head_cell,
    input tile_cells_t [NUM_PORTS-1:0] abort_written,
    input tile_cells_t [NUM_PORTS-1:0] abort_unwritten,
    input logic        [NUM_PORTS-1:0] link_pending,

    input logic    commit_valid,
    input logic    commit_drop,
    input stream_t commit_stream,
    input logic    walk_ready
);

  ytd_cfg_if cfg ();
  ytd_enq_if enq[NUM_PORTS] ();
  ytd_reserve_if reserve ();
  ytd_grant_if grant ();
  ytd_head_if head ();
  ytd_commit_if commit ();
  ytd_buffer_queue_if buffer_queue ();

  count_vec_t events;

  ytd_queue_manager u_queue_manager (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg.unit),
      .enq         (enq),
      .reserve     (reserve.queue),
      .grant       (grant.unit),
      .head        (head.queue),
      .commit      (commit.unit),
      .buffer_queue(buffer_queue.queue),
      .events      (events)
  );

  // RESET
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (first == !rst_n);
  end

  // CONFIGURATION AND CLASS ACCOUNTING
  // Class limits and reservations do not steer the hand-over, so they stay at zero.
  assign cfg.global_cfg = '0;
  assign cfg.class_cfg = '0;
  assign cfg.acc_cfg = '0;
  assign cfg.stream_cfg = '0;
  assign cfg.level_cfg = '0;
  assign cfg.min_estimate = '0;
  assign cfg.flush_request = '0;
  assign cfg.now = '0;

  assign reserve.req_valid = 1'b0;
  assign reserve.req_class = '0;
  assign reserve.req_cells = '0;
  assign reserve.release_valid = 1'b0;
  assign reserve.release_class = '0;
  assign reserve.release_cells = '0;

  assign buffer_queue.free_valid = '0;
  assign buffer_queue.free_class = '0;
  assign buffer_queue.link_pending = link_pending;
  assign buffer_queue.walk_ready = walk_ready;

  // TRACKER
  typedef enum logic [1:0] {
    LIFE_FREE,
    LIFE_GRANTED,
    LIFE_QUEUED
  } life_e;

  life_e [NUM_TAGS-1:0] life;

  assign grant.valid = grant_valid;
  assign grant.tag_id = '{gen: '0, tag: grant_tag};
  assign grant.desc = '{stream: grant_stream, cells: grant_cells, default: '0};
  assign grant.frame_seq = '0;
  assign grant.deadline = '0;
  assign grant.late_time = '0;
  assign grant.admit_time = '0;

  // PORTS
  logic [NUM_PORTS-1:0] enq_ready;
  logic [NUM_PORTS-1:0] abort_ready;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign enq[port].enq_valid = enq_valid[port];
    assign enq[port].enq_tag = enq_tag[port];
    assign enq[port].enq_head_cell = enq_head_cell[port];
    assign enq[port].abort_valid = abort_valid[port];
    assign enq[port].abort_class = abort_class[port];
    assign enq[port].abort_head_cell = abort_head_cell[port];
    assign enq[port].abort_written = abort_written[port];
    assign enq[port].abort_unwritten = abort_unwritten[port];
    assign enq_ready[port] = enq[port].enq_ready;
    assign abort_ready[port] = enq[port].abort_ready;
  end

  // SCHEDULER
  head_t commit_head;

  assign commit_head = head.head[commit_stream];
  assign commit.valid = commit_valid;
  assign commit.drop = commit_drop;
  assign commit.late = commit_drop;
  assign commit.acc = '0;
  assign commit.stream = commit_stream;
  assign commit.tag = commit_head.tag;
  assign commit.head_cell = commit_head.head_cell;
  assign commit.cells = commit_head.cells;
  assign commit.tile_class = commit_head.tile_class;

  // HEAD CELLS HELD
  // A head cell enters with its tile and leaves with a dispatch or a finished walk. The cell buffer
  // frees a head cell only after its follower, so a port never closes a tile on a cell held.
  logic [NUM_CELLS-1:0] held;
  logic [NUM_PORTS-1:0] enq_fire;
  logic [NUM_PORTS-1:0] abort_fire;

  assign enq_fire = enq_valid & enq_ready;
  assign abort_fire = abort_valid & abort_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      life <= '{default: LIFE_FREE};
    end else begin
      if (commit_valid && !commit_drop) begin
        held[commit_head.head_cell] <= 1'b0;
      end
      if (buffer_queue.walk_valid && walk_ready) begin
        held[buffer_queue.walk_head_cell] <= 1'b0;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (enq_fire[port]) begin
          held[enq_head_cell[port]] <= 1'b1;
          life[enq_tag[port]] <= LIFE_QUEUED;
        end
        if (abort_fire[port] && abort_written[port] != '0) begin
          held[abort_head_cell[port]] <= 1'b1;
        end
      end
      if (grant_valid) begin
        life[grant_tag] <= LIFE_GRANTED;
      end
      if (commit_valid) begin
        life[commit_head.tag] <= LIFE_FREE;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!grant_valid || life[grant_tag] == LIFE_FREE);
      assume (!(grant_valid && commit_valid && commit_head.tag == grant_tag));
      assume (!commit_valid || commit_head.valid);
      assume (!(commit_valid && commit_drop) || head.drop_room);
      for (int port = 0; port < NUM_PORTS; port++) begin
        assume (!enq_valid[port] || (life[enq_tag[port]] == LIFE_GRANTED && !held[enq_head_cell[port]]));
        assume (!abort_valid[port] || (!enq_valid[port] && !held[abort_head_cell[port]]));
        for (int other = port + 1; other < NUM_PORTS; other++) begin
          assume (!(enq_valid[port] && enq_valid[other] && enq_tag[port] == enq_tag[other]));
          assume (!((enq_valid[port] || abort_valid[port]) && (enq_valid[other] || abort_valid[other])
              && (enq_valid[port] ? enq_head_cell[port] : abort_head_cell[port])
              == (enq_valid[other] ? enq_head_cell[other] : abort_head_cell[other])));
        end
      end
    end
  end

endmodule
