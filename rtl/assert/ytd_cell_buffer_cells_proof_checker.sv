// Proof checker of the cells: one cell is followed from its free list through a tile chain and a walk.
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
  logic [PORT_W-1:0] take_port;
  cell_t take_head;
  logic watch_start;
  logic [FOLLOWER_W-1:0] start_follower;
  logic [NUM_FOLLOWERS-1:0] freeing;
  logic watch_free;
  logic [NUM_FOLLOWERS-1:0] started;

  always_comb begin
    watch_take = 1'b0;
    take_port  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (take[port] && take_cell[port] == watch) begin
        watch_take = 1'b1;
        take_port  = PORT_W'(port);
      end
    end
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
  // picks freely. A simulation watches no cell after reset, then picks the cell of a take at
  // random whenever its watched cell is free, so a run samples many cells.
  logic watching;
  logic watch_pick;

`ifdef FORMAL
  assign watching   = 1'b1;
  assign watch_pick = 1'b0;

  always_ff @(posedge clk) begin
    watch <= watch;
  end
`else
  logic [PORT_W-1:0] pick_port;
  logic [2:0] coin;

  always_ff @(posedge clk) begin
    coin <= 3'($urandom);
  end

  always_comb begin
    watch_pick = 1'b0;
    pick_port  = '0;
    if (state == CELL_FREE || !watching) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (take[port] && (coin == '0 || !watching)) begin
          watch_pick = 1'b1;
          pick_port  = PORT_W'(port);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watch <= '0;
    end else if (watch_pick) begin
      watching <= 1'b1;
      watch <= take_cell[pick_port];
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
`ifndef FORMAL
      if (watch_pick) begin
        state <= CELL_CHAIN;
        watch_head <= port_first[pick_port] ? take_cell[pick_port] : tile_head[pick_port];
      end
`endif
    end
  end

  // PROPERTIES
  p_cell_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watching || !watch_take || state == CELL_FREE);

  p_cell_head_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watching || !(free_head_valid[watch[QUARTER_W-1:0]]
        && free_head_row[watch[QUARTER_W-1:0]] == watch[CELL_W-1:QUARTER_W])
      || state == CELL_FREE);

  p_cell_free_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watching || !watch_free || (state == CELL_WALK && freeing == NUM_FOLLOWERS'(1) << watch_follower));

  // The last cell of a walk is freed three cycles after its issue, and the follower shows
  // ready from the cycle after that issue.
  p_cell_walk_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watching || !(state == CELL_WALK && walk_done && done_age == 2'd3));

`ifndef FORMAL
  // A start of the watched tile is checked in simulation only, because the proof's wrapper
  // assumes that every tile is started once.
  logic [NUM_FOLLOWERS-1:0] start_watch;

  always_comb begin
    for (int follower = 0; follower < NUM_FOLLOWERS; follower++) begin
      start_watch[follower] = started[follower] && follower_head_cell[follower] == watch;
    end
  end

  p_cell_start_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watching || start_watch == '0 || (state == CELL_CHAIN && watch_head == watch
                                         && $onehot(start_watch)))
  else $error("tile of head cell %0d started while the cell is not the head of a waiting chain",
              watch);
`endif

endmodule
