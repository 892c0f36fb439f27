// Pipelined 32-way minimum and runner-up of signed keys, one comparator level per stage, ties to the lower stream.
module ytd_scheduler_min_tree
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_STREAMS-1:0]             leaf_valid,
    input logic [NUM_STREAMS-1:0][TIME_W-1:0] leaf_key,
    input tag_t [NUM_STREAMS-1:0]             leaf_tag,

    output logic    winner_valid,
    output stream_t winner_stream,
    output tag_t    winner_tag,
    output logic    runner_valid,
    output stream_t runner_stream,
    output tag_t    runner_tag
);

  typedef struct packed {
    logic valid;
    logic [TIME_W-1:0] key;
    stream_t stream;
    tag_t tag;
  } entry_t;

  typedef struct packed {
    entry_t first;
    entry_t second;
  } node_t;

  function automatic logic less(input logic upper_valid, input logic [TIME_W-1:0] upper_key,
                                input logic lower_valid, input logic [TIME_W-1:0] lower_key);
    less = upper_valid && (!lower_valid || ($signed(upper_key) < $signed(lower_key)));
  endfunction

  // Heap order: node 1 is the winner, node n has children 2n and 2n+1, the leaves sit at 32 to 63.
  node_t node[1:2*NUM_STREAMS-1];

  for (genvar leaf = 0; leaf < NUM_STREAMS; leaf++) begin : g_leaf
    assign node[NUM_STREAMS+leaf] = '{
            first: '{
                valid: leaf_valid[leaf],
                key: leaf_key[leaf],
                stream: stream_t'(leaf),
                tag: leaf_tag[leaf]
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
    assign take_upper = less(
        upper.first.valid, upper.first.key, lower.first.valid, lower.first.key
    );
    assign upper_before_lower_second = less(
        upper.first.valid, upper.first.key, lower.second.valid, lower.second.key
    );
    assign upper_second_before_lower = less(
        upper.second.valid, upper.second.key, lower.first.valid, lower.first.key
    );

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

  assign winner_valid  = node[1].first.valid;
  assign winner_stream = node[1].first.stream;
  assign winner_tag    = node[1].first.tag;
  assign runner_valid  = node[1].second.valid;
  assign runner_stream = node[1].second.stream;
  assign runner_tag    = node[1].second.tag;

endmodule
