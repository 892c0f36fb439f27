// Proof checker that follows one cell from its free list through a tile chain and a walk.
module ytd_cell_buffer_cells_proof_checker
  import ytd_pkg::*;
#(
    localparam int unsigned NUM_FOLLOWERS = NUM_ACCS + NUM_WALKERS,
    localparam int unsigned FOLLOWER_W = $clog2(NUM_FOLLOWERS)
) (
    input logic clk,
    input logic rst_n,

    // WRITER TAKES
    input logic  [NUM_PORTS-1:0] take,
    input cell_t [NUM_PORTS-1:0] take_cell,
    input logic  [NUM_PORTS-1:0] port_first,

    // FREE LIST HEADS
    input logic [NUM_QUARTERS-1:0]            free_head_valid,
    input logic [NUM_QUARTERS-1:0][ROW_W-1:0] free_head_row,

    // READERS AND WALKERS
    input logic  [NUM_FOLLOWERS-1:0]                follower_start_valid,
    input logic  [NUM_FOLLOWERS-1:0]                follower_start_ready,
    input cell_t [NUM_FOLLOWERS-1:0]                follower_head_cell,
    input logic  [NUM_FOLLOWERS-1:0]                follower_free,
    input logic  [NUM_FOLLOWERS-1:0][QUARTER_W-1:0] follower_free_quarter,
    input logic  [NUM_FOLLOWERS-1:0][    ROW_W-1:0] follower_free_row
);

  typedef enum logic [1:0] {
    CELL_FREE,
    CELL_CHAIN,  // taken into a tile chain, the tile not yet started
    CELL_WALK    // the tile started on a reader or walker
  } cell_state_e;

  // TILE HEADS OF THE PORTS
  cell_t [NUM_PORTS-1:0] tile_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_head <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (take[port] && port_first[port]) begin
          tile_head[port] <= take_cell[port];
        end
      end
    end
  end

  // EVENTS ON THE WATCHED CELL
  cell_t watch;
  cell_state_e state;
  cell_t watch_head;  // head cell of the tile that holds the watched cell
  logic [FOLLOWER_W-1:0] watch_follower;
  logic walk_done;  // the follower has issued the last cell of the tile
  logic [1:0] done_age;

  logic watch_take;
  logic [NUM_PORTS-1:0] watch_takes;
  logic [PORT_W-1:0] take_port;
  cell_t take_head;
  logic watch_start;
  logic [FOLLOWER_W-1:0] start_follower;
  logic [NUM_FOLLOWERS-1:0] freeing;
  logic watch_free;
  logic [NUM_FOLLOWERS-1:0] started;

  always_comb begin
    take_port = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      watch_takes[port] = take[port] && take_cell[port] == watch;
      if (watch_takes[port]) begin
        take_port = PORT_W'(port);
      end
    end
    watch_take = |watch_takes;
    take_head = port_first[take_port] ? watch : tile_head[take_port];

    started = follower_start_valid & follower_start_ready;
    watch_start = 1'b0;
    start_follower = '0;
    for (int follower = 0; follower < NUM_FOLLOWERS; follower++) begin
      if (started[follower] && follower_head_cell[follower] == watch_head) begin
        watch_start = 1'b1;
        start_follower = FOLLOWER_W'(follower);
      end
      freeing[follower] = follower_free[follower]
          && follower_free_quarter[follower] == watch[QUARTER_W-1:0]
          && follower_free_row[follower] == watch[CELL_W-1:QUARTER_W];
    end
    watch_free = |freeing;
  end

  // WATCHED CELL
  // In a proof the watched cell is a register with no reset or initial value, which the solver
  // picks freely. A simulation starts on cell 0 at reset, then moves to the head of a random
  // free list at random cycles whenever its cell is free and not at a head, so that a run
  // follows many cells from before their take.
`ifdef FORMAL
  always_ff @(posedge clk) begin
    watch <= watch;
  end
`else
  logic [QUARTER_W-1:0] pick_quarter;
  cell_t pick_cell;
  logic pick_taken;
  logic watch_at_head;
  logic watch_pick;
  logic [3:0] coin;

  always_ff @(posedge clk) begin
    coin <= 4'($urandom);
  end

  always_comb begin
    pick_quarter = coin[QUARTER_W-1:0];
    pick_cell = {free_head_row[pick_quarter], pick_quarter};
    pick_taken = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (take[port] && take_cell[port] == pick_cell) begin
        pick_taken = 1'b1;
      end
    end
    watch_at_head = free_head_valid[watch[QUARTER_W-1:0]]
        && free_head_row[watch[QUARTER_W-1:0]] == watch[CELL_W-1:QUARTER_W];
    watch_pick = state == CELL_FREE && !watch_at_head && !watch_take && coin[3:2] == '0
        && free_head_valid[pick_quarter] && !pick_taken;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= '0;
    end else if (watch_pick) begin
      watch <= pick_cell;
    end
  end
`endif

  // GHOST STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CELL_FREE;
      watch_head <= '0;
      watch_follower <= '0;
      walk_done <= 1'b0;
      done_age <= '0;
    end else begin
      case (state)
        CELL_FREE: begin
          if (watch_take) begin
            state <= CELL_CHAIN;
            watch_head <= take_head;
          end
        end
        CELL_CHAIN: begin
          if (watch_start) begin
            state <= CELL_WALK;
            watch_follower <= start_follower;
            walk_done <= 1'b0;
            done_age <= '0;
          end
        end
        default: begin
          if (watch_free) begin
            state <= CELL_FREE;
          end
          if (walk_done) begin
            done_age <= done_age + 2'(done_age != 2'd3);
          end else if (follower_start_ready[watch_follower]) begin
            walk_done <= 1'b1;
          end
        end
      endcase
    end
  end

  // PROPERTIES
  p_cell_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watch_take || (state == CELL_FREE && (watch_takes & (watch_takes - 1'b1)) == '0));

  p_cell_head_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(free_head_valid[watch[QUARTER_W-1:0]]
        && free_head_row[watch[QUARTER_W-1:0]] == watch[CELL_W-1:QUARTER_W])
      || state == CELL_FREE);

  p_cell_free_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watch_free || (state == CELL_WALK && freeing == NUM_FOLLOWERS'(1) << watch_follower));

  // The last cell of a walk is freed three cycles after its issue, and the follower shows
  // ready from the cycle after that issue.
  p_cell_walk_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state == CELL_WALK && walk_done && done_age == 2'd3));

`ifndef FORMAL
  // Starts of the watched tile are checked in simulation only, because the proof's wrapper
  // assumes that every tile is started once. The head cell names the tile until it is freed.
  logic [NUM_FOLLOWERS-1:0] start_watch;
  logic [NUM_FOLLOWERS-1:0] start_tile;
  logic head_freed;

  always_comb begin
    for (int follower = 0; follower < NUM_FOLLOWERS; follower++) begin
      start_watch[follower] = started[follower] && follower_head_cell[follower] == watch;
      start_tile[follower] = started[follower] && follower_head_cell[follower] == watch_head;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_freed <= 1'b0;
    end else if (state == CELL_CHAIN) begin
      head_freed <= 1'b0;
    end else if (state == CELL_WALK) begin
      for (int follower = 0; follower < NUM_FOLLOWERS; follower++) begin
        if (follower_free[follower]
            && {follower_free_row[follower], follower_free_quarter[follower]} == watch_head) begin
          head_freed <= 1'b1;
        end
      end
    end
  end

  p_cell_start_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_watch == '0 || (state == CELL_CHAIN && watch_head == watch))
      && (state != CELL_CHAIN || $onehot0(start_tile))
      && (state != CELL_WALK || head_freed || start_tile == '0))
  else $error("tile of head cell %0d started while it was not a waiting chain", watch_head);
`endif

endmodule
