// Pipelined 32-way minimum and runner-up of signed keys, one comparator level per stage, ties to the lower stream.
module ytd_scheduler_min_tree
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        [NUM_STREAMS-1:0]             leaf_valid,
    input logic        [NUM_STREAMS-1:0]             leaf_saturated,
    input logic        [NUM_STREAMS-1:0][TIME_W-1:0] leaf_key,
    input tag_t        [NUM_STREAMS-1:0]             leaf_tag,
    input tile_cells_t [NUM_STREAMS-1:0]             leaf_cells,

    output logic        winner_valid,
    output stream_t     winner_stream,
    output tag_t        winner_tag,
    output tile_cells_t winner_cells,
    output logic        runner_valid,
    output stream_t     runner_stream,
    output tag_t        runner_tag,
    output tile_cells_t runner_cells
);

  // A saturated key sits at the floor of the signed range. Its key bits are not used, and two of
  // them tie.
  typedef struct packed {
    logic valid;
    logic saturated;
    logic [TIME_W-1:0] key;
  } rank_t;

  typedef struct packed {
    rank_t rank;
    stream_t stream;
    tag_t tag;
    tile_cells_t cells;
  } entry_t;

  typedef struct packed {
    entry_t first;
    entry_t second;
  } node_t;

  localparam int unsigned BYTES = TIME_W / 8;

  // Signed compare as unsigned with the sign bits inverted, byte by byte, so each stage holds an
  // 8-bit chain and a short priority term rather than a full-width chain.
  function automatic logic key_less(input logic [TIME_W-1:0] upper_key,
                                    input logic [TIME_W-1:0] lower_key);
    logic [TIME_W-1:0] upper_biased;
    logic [TIME_W-1:0] lower_biased;
    logic [BYTES-1:0] below;
    logic [BYTES-1:0] equal;

    upper_biased = upper_key ^ {1'b1, {(TIME_W - 1) {1'b0}}};
    lower_biased = lower_key ^ {1'b1, {(TIME_W - 1) {1'b0}}};
    for (int index = 0; index < BYTES; index++) begin
      below[index] = upper_biased[8*index+:8] < lower_biased[8*index+:8];
      equal[index] = upper_biased[8*index+:8] == lower_biased[8*index+:8];
    end
    key_less = 1'b0;
    for (int index = 0; index < BYTES; index++) begin
      key_less = below[index] || (equal[index] && key_less);
    end
  endfunction

  function automatic logic less(input rank_t upper, input rank_t lower);
    less = upper.valid && (!lower.valid || (upper.saturated ? !lower.saturated
        : !lower.saturated && key_less(upper.key, lower.key)));
  endfunction

  // Heap order: node 1 is the winner, node n has children 2n and 2n+1, the leaves sit at 32 to 63.
  node_t node[1:2*NUM_STREAMS-1];

  for (genvar leaf = 0; leaf < NUM_STREAMS; leaf++) begin : g_leaf
    assign node[NUM_STREAMS+leaf] = '{
            first: '{
                rank: '{valid: leaf_valid[leaf], saturated: leaf_saturated[leaf], key: leaf_key[leaf]},
                stream: stream_t'(leaf),
                tag: leaf_tag[leaf],
                cells: leaf_cells[leaf]
            },
            second: '0
        };
  end

  // The three comparisons of a merge run side by side, so a stage still holds one comparator level.
  for (genvar index = 1; index < NUM_STREAMS; index++) begin : g_node
    node_t lower;
    node_t upper;
    logic  take_upper;
    logic  upper_before_lower_second;
    logic  upper_second_before_lower;

    assign lower = node[2*index];
    assign upper = node[2*index+1];
    assign take_upper = less(upper.first.rank, lower.first.rank);
    assign upper_before_lower_second = less(upper.first.rank, lower.second.rank);
    assign upper_second_before_lower = less(upper.second.rank, lower.first.rank);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        node[index] <= '0;
      end else if (take_upper) begin
        node[index] <= '{
            first: upper.first,
            second: upper_second_before_lower ? upper.second : lower.first
        };
      end else begin
        node[index] <= '{
            first: lower.first,
            second: upper_before_lower_second ? upper.first : lower.second
        };
      end
    end
  end

  assign winner_valid  = node[1].first.rank.valid;
  assign winner_stream = node[1].first.stream;
  assign winner_tag    = node[1].first.tag;
  assign winner_cells  = node[1].first.cells;
  assign runner_valid  = node[1].second.rank.valid;
  assign runner_stream = node[1].second.stream;
  assign runner_tag    = node[1].second.tag;
  assign runner_cells  = node[1].second.cells;

endmodule
