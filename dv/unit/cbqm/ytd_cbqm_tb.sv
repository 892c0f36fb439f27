// Cell buffer and queue manager joined through their interfaces, with flat ports for the testbench.
module ytd_cbqm_tb
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input  global_cfg_t                                   global_cfg,
    input  class_cfg_t  [NUM_CLASSES-1:0]                 class_cfg,
    input  acc_cfg_t    [   NUM_ACCS-1:0]                 acc_cfg,
    input  stream_cfg_t [NUM_STREAMS-1:0]                 stream_cfg,
    input  level_cfg_t  [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_cfg,
    input  estimate_t   [ NUM_MODELS-1:0]                 min_estimate,
    output time_t                                         now,

    // CELL WRITES PER PORT
    input  logic   [NUM_PORTS-1:0]                  wr_cell_valid,
    input  logic   [NUM_PORTS-1:0]                  wr_cell_first,
    input  class_t [NUM_PORTS-1:0]                  wr_cell_class,
    input  logic   [NUM_PORTS-1:0][CELL_DATA_W-1:0] wr_cell_data,
    output logic   [NUM_PORTS-1:0]                  wr_cell_take,
    output cell_t  [NUM_PORTS-1:0]                  wr_cell_id,

    // ENQUEUE AND ABORT PER PORT
    input  logic        [NUM_PORTS-1:0] enq_valid,
    output logic        [NUM_PORTS-1:0] enq_ready,
    input  tag_t        [NUM_PORTS-1:0] enq_tag,
    input  cell_t       [NUM_PORTS-1:0] enq_head_cell,
    input  logic        [NUM_PORTS-1:0] abort_valid,
    output logic        [NUM_PORTS-1:0] abort_ready,
    input  class_t      [NUM_PORTS-1:0] abort_class,
    input  cell_t       [NUM_PORTS-1:0] abort_head_cell,
    input  tile_cells_t [NUM_PORTS-1:0] abort_written,
    input  tile_cells_t [NUM_PORTS-1:0] abort_unwritten,

    // RESERVATIONS
    input  logic          reserve_req_valid,
    input  class_t        reserve_req_class,
    input  tile_cells_t   reserve_req_cells,
    output logic          reserve_resp_valid,
    output admit_status_e reserve_resp_status,
    input  logic          reserve_release_valid,
    input  class_t        reserve_release_class,
    input  tile_cells_t   reserve_release_cells,

    // GRANT BUS
    input logic       grant_valid,
    input tag_id_t    grant_tag_id,
    input desc_t      grant_desc,
    input frame_seq_t grant_frame_seq,
    input time_t      grant_deadline,
    input time_t      grant_late_time,
    input time_t      grant_admit_time,

    // STREAM HEADS
    output head_t [NUM_STREAMS-1:0] head,
    output logic  [NUM_STREAMS-1:0] head_queued,
    output logic                    head_drop_room,

    // COMMITS
    input logic        commit_valid,
    input logic        commit_drop,
    input logic        commit_late,
    input acc_t        commit_acc,
    input stream_t     commit_stream,
    input tag_t        commit_tag,
    input cell_t       commit_head_cell,
    input tile_cells_t commit_cells,
    input class_t      commit_class,

    // CELL READS PER ACCELERATOR
    input  logic        [NUM_ACCS-1:0]                    rd_start_valid,
    output logic        [NUM_ACCS-1:0]                    rd_start_ready,
    input  cell_t       [NUM_ACCS-1:0]                    rd_start_head_cell,
    input  tile_cells_t [NUM_ACCS-1:0]                    rd_start_cells,
    input  class_t      [NUM_ACCS-1:0]                    rd_start_class,
    input  logic        [NUM_ACCS-1:0]                    rd_room,
    output logic        [NUM_ACCS-1:0]                    rd_cell_issue,
    output logic        [NUM_ACCS-1:0]                    rd_word_valid,
    output logic        [NUM_ACCS-1:0][STREAM_DATA_W-1:0] rd_word_data,
    output logic        [NUM_ACCS-1:0]                    rd_word_last,

    output count_vec_t events
);

  // UNIT INTERFACES
  ytd_cfg_if cfg ();
  ytd_cell_wr_if cell_wr[NUM_PORTS] ();
  ytd_enq_if enq[NUM_PORTS] ();
  ytd_cell_rd_if cell_rd[NUM_ACCS] ();
  ytd_reserve_if reserve ();
  ytd_grant_if grant ();
  ytd_head_if head_bus ();
  ytd_commit_if commit ();
  ytd_buffer_queue_if buffer_queue ();

  // TIME BASE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  assign cfg.global_cfg = global_cfg;
  assign cfg.class_cfg = class_cfg;
  assign cfg.acc_cfg = acc_cfg;
  assign cfg.stream_cfg = stream_cfg;
  assign cfg.level_cfg = level_cfg;
  assign cfg.min_estimate = min_estimate;
  assign cfg.flush_request = '0;
  assign cfg.now = now;

  // INGRESS SIDE
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign cell_wr[port].cell_valid = wr_cell_valid[port];
    assign cell_wr[port].cell_first = wr_cell_first[port];
    assign cell_wr[port].cell_class = wr_cell_class[port];
    assign cell_wr[port].cell_data = wr_cell_data[port];
    assign wr_cell_take[port] = cell_wr[port].cell_take;
    assign wr_cell_id[port] = cell_wr[port].cell_id;

    assign enq[port].enq_valid = enq_valid[port];
    assign enq_ready[port] = enq[port].enq_ready;
    assign enq[port].enq_tag = enq_tag[port];
    assign enq[port].enq_head_cell = enq_head_cell[port];
    assign enq[port].abort_valid = abort_valid[port];
    assign abort_ready[port] = enq[port].abort_ready;
    assign enq[port].abort_class = abort_class[port];
    assign enq[port].abort_head_cell = abort_head_cell[port];
    assign enq[port].abort_written = abort_written[port];
    assign enq[port].abort_unwritten = abort_unwritten[port];
  end

  // EGRESS SIDE
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc
    assign cell_rd[acc].start_valid = rd_start_valid[acc];
    assign rd_start_ready[acc] = cell_rd[acc].start_ready;
    assign cell_rd[acc].start_head_cell = rd_start_head_cell[acc];
    assign cell_rd[acc].start_cells = rd_start_cells[acc];
    assign cell_rd[acc].start_class = rd_start_class[acc];
    assign cell_rd[acc].room = rd_room[acc];
    assign rd_cell_issue[acc] = cell_rd[acc].cell_issue;
    assign rd_word_valid[acc] = cell_rd[acc].word_valid;
    assign rd_word_data[acc] = cell_rd[acc].word_data;
    assign rd_word_last[acc] = cell_rd[acc].word_last;
  end

  // TRACKER SIDE
  assign reserve.req_valid = reserve_req_valid;
  assign reserve.req_class = reserve_req_class;
  assign reserve.req_cells = reserve_req_cells;
  assign reserve_resp_valid = reserve.resp_valid;
  assign reserve_resp_status = reserve.resp_status;
  assign reserve.release_valid = reserve_release_valid;
  assign reserve.release_class = reserve_release_class;
  assign reserve.release_cells = reserve_release_cells;

  assign grant.valid = grant_valid;
  assign grant.tag_id = grant_tag_id;
  assign grant.desc = grant_desc;
  assign grant.frame_seq = grant_frame_seq;
  assign grant.deadline = grant_deadline;
  assign grant.late_time = grant_late_time;
  assign grant.admit_time = grant_admit_time;

  // SCHEDULER SIDE
  assign head = head_bus.head;
  assign head_queued = head_bus.queued;
  assign head_drop_room = head_bus.drop_room;

  assign commit.valid = commit_valid;
  assign commit.drop = commit_drop;
  assign commit.late = commit_late;
  assign commit.acc = commit_acc;
  assign commit.stream = commit_stream;
  assign commit.tag = commit_tag;
  assign commit.head_cell = commit_head_cell;
  assign commit.cells = commit_cells;
  assign commit.tile_class = commit_class;

  // UNITS
  ytd_cell_buffer u_cell_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .cell_wr     (cell_wr),
      .cell_rd     (cell_rd),
      .buffer_queue(buffer_queue)
  );

  ytd_queue_manager u_queue_manager (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .enq         (enq),
      .reserve     (reserve),
      .grant       (grant),
      .head        (head_bus),
      .commit      (commit),
      .buffer_queue(buffer_queue),
      .events      (events)
  );

endmodule
