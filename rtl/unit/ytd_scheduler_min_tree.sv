// Pipelined 32-way minimum and runner-up of the scheduler's leaf ranks, one comparator level per stage, ties to the lower stream.
module ytd_scheduler_min_tree
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        [NUM_STREAMS-1:0]             leaf_valid,
    input logic        [NUM_STREAMS-1:0]             leaf_saturated,
    input logic        [NUM_STREAMS-1:0][TIME_W-1:0] leaf_key,  // signed slack
    input tile_cells_t [NUM_STREAMS-1:0] root_cells,  // leaf cells as of the nodes below the root

    output logic                   winner_valid,
    output stream_t                winner_stream,
    output logic [NUM_STREAMS-1:0] winner_select,  // one-hot of winner_stream
    output tile_cells_t            winner_cells,
    output logic                   runner_valid,
    output stream_t                runner_stream,
    output logic [NUM_STREAMS-1:0] runner_select,
    output tile_cells_t            runner_cells
);

  // The rank of an entry is one unsigned number: invalid, then not saturated, then the slack with
  // its sign bit inverted. An invalid entry ranks above every valid one, and a saturated one below
  // every other valid one. Entries of equal rank keep the lower one, which is the lower stream.
  localparam int unsigned ORDER_W = TIME_W + 1;
  localparam int unsigned RANK_W = ORDER_W + 1;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = (RANK_W + GROUP_W - 1) / GROUP_W;

  typedef struct packed {
    logic invalid;
    logic [ORDER_W-1:0] order;
  } rank_t;

  typedef struct packed {
    rank_t rank;
    stream_t stream;
  } entry_t;

  typedef struct packed {
    entry_t first;
    entry_t second;
  } node_t;

  localparam entry_t EMPTY = '{rank: '{invalid: 1'b1, order: '0}, stream: '0};

  // Compared group by group, so each stage holds an 8-bit chain and a short priority term rather
  // than a full-width chain. A plain compare missed the clock by 79.4 ps.
  function automatic logic less(input rank_t upper, input rank_t lower);
    logic [GROUPS*GROUP_W-1:0] upper_bits;
    logic [GROUPS*GROUP_W-1:0] lower_bits;
    logic [GROUPS-1:0] below;
    logic [GROUPS-1:0] equal;

    upper_bits = (GROUPS * GROUP_W)'(upper);
    lower_bits = (GROUPS * GROUP_W)'(lower);
    for (int index = 0; index < GROUPS; index++) begin
      below[index] = upper_bits[GROUP_W*index+:GROUP_W] < lower_bits[GROUP_W*index+:GROUP_W];
      equal[index] = upper_bits[GROUP_W*index+:GROUP_W] == lower_bits[GROUP_W*index+:GROUP_W];
    end
    less = 1'b0;
    for (int index = 0; index < GROUPS; index++) begin
      less = below[index] || (equal[index] && less);
    end
  endfunction

  // Heap order: node 1 is the winner, node n has children 2n and 2n+1, the leaves sit at 32 to 63.
  node_t node[1:2*NUM_STREAMS-1];
  rank_t [NUM_STREAMS-1:0] leaf_rank;  // key bits kept when saturated

  // Saturated slacks tie with each other, so their key bits are cleared before the first level
  // stores them. That level compares the kept keys with a tie term instead, which keeps the clear
  // beside its compare rather than ahead of it.
  for (genvar leaf = 0; leaf < NUM_STREAMS; leaf++) begin : g_leaf
    assign leaf_rank[leaf] = '{
            invalid: !leaf_valid[leaf],
            order: {!leaf_saturated[leaf], !leaf_key[leaf][TIME_W-1], leaf_key[leaf][TIME_W-2:0]}
        };
    assign node[NUM_STREAMS+leaf] = '{
            first: '{
                rank: '{
                    invalid: !leaf_valid[leaf],
                    order: leaf_saturated[leaf] ? '0 : leaf_rank[leaf].order
                },
                stream: stream_t'(leaf)
            },
            second: EMPTY
        };
  end

  // The three comparisons of a merge run side by side, so a stage still holds one comparator level.
  for (genvar index = 1; index < NUM_STREAMS; index++) begin : g_node
    node_t lower;
    node_t upper;
    node_t merged;
    logic  take_upper;
    logic  upper_before_lower_second;
    logic  upper_second_before_lower;

    assign lower = node[2*index];
    assign upper = node[2*index+1];

    if (index >= NUM_STREAMS / 2) begin : g_first_level
      assign take_upper = less(leaf_rank[2*index+1-NUM_STREAMS], leaf_rank[2*index-NUM_STREAMS])
          && !(leaf_saturated[2*index+1-NUM_STREAMS] && leaf_saturated[2*index-NUM_STREAMS]);
    end else begin : g_upper_level
      assign take_upper = less(upper.first.rank, lower.first.rank);
    end
    assign upper_before_lower_second = less(upper.first.rank, lower.second.rank);
    assign upper_second_before_lower = less(upper.second.rank, lower.first.rank);

    assign merged = take_upper ? '{
            first: upper.first,
            second: upper_second_before_lower ? upper.second : lower.first
        } : '{
            first: lower.first,
            second: upper_before_lower_second ? upper.first : lower.second
        };

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        node[index] <= '{first: EMPTY, second: EMPTY};
      end else begin
        node[index] <= merged;
      end
    end

    // The root also keeps its streams one-hot, for the tag fetch that follows the tree. The cells
    // of its four inputs are looked up beside the compares and follow the same selects, so the
    // charge sums after the tree start at a register.
    if (index == 1) begin : g_root
      tile_cells_t lower_first_cells;
      tile_cells_t lower_second_cells;
      tile_cells_t upper_first_cells;
      tile_cells_t upper_second_cells;

      assign lower_first_cells  = root_cells[lower.first.stream];
      assign lower_second_cells = root_cells[lower.second.stream];
      assign upper_first_cells  = root_cells[upper.first.stream];
      assign upper_second_cells = root_cells[upper.second.stream];

      always_ff @(posedge clk) begin
        winner_select <= NUM_STREAMS'(1) << merged.first.stream;
        runner_select <= NUM_STREAMS'(1) << merged.second.stream;
        if (take_upper) begin
          winner_cells <= upper_first_cells;
          runner_cells <= upper_second_before_lower ? upper_second_cells : lower_first_cells;
        end else begin
          winner_cells <= lower_first_cells;
          runner_cells <= upper_before_lower_second ? upper_first_cells : lower_second_cells;
        end
      end
    end
  end

  assign winner_valid  = !node[1].first.rank.invalid;
  assign winner_stream = node[1].first.stream;
  assign runner_valid  = !node[1].second.rank.invalid;
  assign runner_stream = node[1].second.stream;

endmodule
