// Proof checker of tile hand-over: a closed tile leaves the queue manager once, as a dispatch or as a walk job.
module ytd_queue_manager_handover_proof_checker
  import ytd_pkg::*;
#(
    parameter int unsigned JOB_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic        grant_valid,
    input tag_t        grant_tag,
    input stream_t     grant_stream,
    input tile_cells_t grant_cells,

    input logic        [NUM_PORTS-1:0] enq_valid,
    input logic        [NUM_PORTS-1:0] enq_grant,
    input tag_t        [NUM_PORTS-1:0] enq_tag,
    input cell_t       [NUM_PORTS-1:0] enq_head_cell,
    input logic        [NUM_PORTS-1:0] abort_valid,
    input logic        [NUM_PORTS-1:0] abort_grant,
    input cell_t       [NUM_PORTS-1:0] abort_head_cell,
    input tile_cells_t [NUM_PORTS-1:0] abort_written,

    input logic    commit_valid,
    input logic    commit_drop,
    input stream_t commit_stream,

    input head_t [NUM_STREAMS-1:0] head,
    input logic  [NUM_STREAMS-1:0] queued,

    input logic        walk_valid,
    input logic        walk_ready,
    input cell_t       walk_head_cell,
    input tile_cells_t walk_cells
);

  localparam int unsigned FILL_W = $clog2(JOB_DEPTH + 1);

  typedef enum logic [1:0] {
    TILE_OUT,     // not in the queue manager
    TILE_LISTED,  // in a ready list
    TILE_WALK     // in the reclaim job queue
  } place_e;

  // TILE SIZE AND STREAM PER TAG
  tile_cells_t [NUM_TAGS-1:0] tag_cells;
  stream_t     [NUM_TAGS-1:0] tag_stream;

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      tag_cells[grant_tag]  <= grant_cells;
      tag_stream[grant_tag] <= grant_stream;
    end
  end

  // ENTRIES
  logic        [NUM_PORTS-1:0] enq_fire;
  logic        [NUM_PORTS-1:0] abort_fire;
  logic                        entry_any;
  cell_t                       entry_cell;

  assign enq_fire   = enq_valid & enq_grant;
  assign abort_fire = abort_valid & abort_grant;

  always_comb begin
    entry_any  = 1'b0;
    entry_cell = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (enq_fire[port]) begin
        entry_any  = 1'b1;
        entry_cell = enq_head_cell[port];
      end
      if (abort_fire[port] && abort_written[port] != '0) begin
        entry_any  = 1'b1;
        entry_cell = abort_head_cell[port];
      end
    end
  end

  // WATCHED TILE
  // In a proof the watched head cell is a register with no reset or initial value, which the solver
  // picks freely. A simulation moves it at random to a tile that enters while none is watched, and
  // checks nothing before the first such tile, because the cell drawn at reset may head a tile that
  // is already inside.
  place_e place;
  cell_t  watch;
  cell_t  watch_now;
  logic   watching;

`ifdef FORMAL
  assign watch_now = watch;
  assign watching  = 1'b1;
`else
  logic catch_next;
  logic caught;

  always_ff @(posedge clk) begin
    catch_next <= 1'($urandom);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      caught <= 1'b0;
    end else if (place == TILE_OUT && catch_next && entry_any) begin
      caught <= 1'b1;
    end
  end

  assign watch_now = (place == TILE_OUT && catch_next && entry_any) ? entry_cell : watch;
  assign watching  = caught;
`endif

  always_ff @(posedge clk) begin
    watch <= watch_now;
  end

  logic        listed_in;
  logic        abort_in;
  tile_cells_t in_cells;
  stream_t     in_stream;

  always_comb begin
    listed_in = 1'b0;
    abort_in  = 1'b0;
    in_cells  = '0;
    in_stream = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (enq_fire[port] && enq_head_cell[port] == watch_now) begin
        listed_in = 1'b1;
        in_cells  = tag_cells[enq_tag[port]];
        in_stream = tag_stream[enq_tag[port]];
      end
      if (abort_fire[port] && abort_written[port] != '0 && abort_head_cell[port] == watch_now) begin
        abort_in = 1'b1;
        in_cells = abort_written[port];
      end
    end
  end

  // EXITS
  // A commit dequeues the head of its stream. A drop moves it to the job queue ahead of an abort
  // job pushed in the same cycle.
  logic  commit_watched;
  logic  dispatch_out;
  logic  drop_move;
  logic  walk_fire;
  logic  walk_out;
  logic  drop_push;
  logic  abort_push;

  assign commit_watched = commit_valid && head[commit_stream].valid
      && head[commit_stream].head_cell == watch_now;
  assign dispatch_out = commit_watched && !commit_drop;
  assign drop_move = commit_watched && commit_drop;
  assign walk_fire = walk_valid && walk_ready;
  assign walk_out = walk_fire && walk_head_cell == watch_now;
  assign drop_push = commit_valid && commit_drop;

  always_comb begin
    abort_push = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      abort_push |= abort_fire[port] && abort_written[port] != '0;
    end
  end

  // PLACE OF THE WATCHED TILE
  // The jobs ahead of it are counted from the port events, independent of the job queue.
  tile_cells_t             cells;
  stream_t                 stream;
  logic        [FILL_W-1:0] jobs;
  logic        [FILL_W-1:0] ahead;
  logic                    settled;
  logic        [1:0]       unsettled;  // cycles until the place shows at the ports

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place <= TILE_OUT;
      cells <= '0;
      stream <= '0;
      jobs <= '0;
      ahead <= '0;
      unsettled <= '0;
    end else begin
      jobs <= jobs + FILL_W'(drop_push) + FILL_W'(abort_push) - FILL_W'(walk_fire);
      if (unsettled != '0) begin
        unsettled <= unsettled - 1'b1;
      end
      if (place == TILE_WALK && walk_fire && ahead != '0) begin
        ahead <= ahead - 1'b1;
      end
      if (place == TILE_OUT && listed_in) begin
        place <= TILE_LISTED;
        cells <= in_cells;
        stream <= in_stream;
        unsettled <= 2'd2;
      end else if (place == TILE_OUT && abort_in) begin
        place <= TILE_WALK;
        cells <= in_cells;
        ahead <= jobs + FILL_W'(drop_push) - FILL_W'(walk_fire);
        unsettled <= 2'd1;
      end else if (place == TILE_LISTED && dispatch_out) begin
        place <= TILE_OUT;
      end else if (place == TILE_LISTED && drop_move) begin
        place <= TILE_WALK;
        ahead <= jobs - FILL_W'(walk_fire);
        unsettled <= 2'd1;
      end else if (place == TILE_WALK && walk_out && ahead == '0) begin
        place <= TILE_OUT;
      end
    end
  end

  // An enqueue shows in queued three cycles after it is taken, a job in the walk two cycles
  assign settled = unsettled == '0;

  // HEADS SHOWING THE WATCHED TILE
  logic [NUM_STREAMS-1:0] shown;

  for (genvar index = 0; index < NUM_STREAMS; index++) begin : g_shown
    assign shown[index] = head[index].valid && head[index].head_cell == watch_now;
  end

  // REACH
  // A tile of the watched cell has left once and another has entered on it, by either route.
  logic left_once;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_once <= 1'b0;
    end else if ((place == TILE_LISTED && dispatch_out) || (place == TILE_WALK && walk_out)) begin
      left_once <= 1'b1;
    end
  end

  // The proof's covers are immediate, because its reader drops a cover property. They are taken
  // from registered copies, because a clocked assertion sees a cycle one step later in a proof.
`ifdef FORMAL
  logic dispatch_again;
  logic walk_again;

  always_ff @(posedge clk) begin
    dispatch_again <= rst_n && left_once && place == TILE_LISTED && dispatch_out;
    walk_again <= rst_n && left_once && place == TILE_WALK && walk_out;
  end

  always_comb begin
    if (rst_n) begin
      c_handover_dispatch_again : cover (dispatch_again);
      c_handover_walk_again : cover (walk_again);
    end
  end
`else
  c_handover_dispatch_again :
  cover property (@(posedge clk) disable iff (!rst_n || !watching)
      left_once && place == TILE_LISTED && dispatch_out);

  c_handover_walk_again :
  cover property (@(posedge clk) disable iff (!rst_n || !watching)
      left_once && place == TILE_WALK && walk_out);
`endif

  // PROPERTIES

  p_handover_listed :
  assert property (@(posedge clk) disable iff (!rst_n || !watching) !(shown != '0) || place == TILE_LISTED);

  p_handover_one_head :
  assert property (@(posedge clk) disable iff (!rst_n || !watching) !(shown != '0) || shown == (NUM_STREAMS'(1) << stream));

  p_handover_head_cells :
  assert property (@(posedge clk) disable iff (!rst_n || !watching) !(shown != '0) || head[stream].cells == cells);

  p_handover_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !watching) !(place == TILE_LISTED && settled) || queued[stream]);

  p_handover_walk_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !watching) !(place == TILE_WALK && settled) || walk_valid);

  p_handover_walk_once :
  assert property (@(posedge clk) disable iff (!rst_n || !watching) !walk_out || (place == TILE_WALK && ahead == '0));

  p_handover_walk_turn :
  assert property (@(posedge clk) disable iff (!rst_n || !watching)
      !(place == TILE_WALK && ahead == '0 && walk_fire) || walk_head_cell == watch_now);

  p_handover_walk_cells :
  assert property (@(posedge clk) disable iff (!rst_n || !watching) !walk_out || walk_cells == cells);

endmodule
