// Pipelined 32-way minimum of signed keys, one comparator level per stage, ties to the lower stream.
module ytd_scheduler_min_tree
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_STREAMS-1:0]             leaf_valid,
    input logic [NUM_STREAMS-1:0][TIME_W-1:0] leaf_key,
    input tag_t [NUM_STREAMS-1:0]             leaf_tag,

    output logic                 winner_valid,
    output logic    [TIME_W-1:0] winner_key,
    output stream_t              winner_stream,
    output tag_t                 winner_tag
);

  typedef struct packed {
    logic valid;
    logic [TIME_W-1:0] key;
    stream_t stream;
    tag_t tag;
  } node_t;

  // Heap order: node 1 is the winner, node n has children 2n and 2n+1, the leaves sit at 32 to 63.
  node_t node[1:2*NUM_STREAMS-1];

  for (genvar leaf = 0; leaf < NUM_STREAMS; leaf++) begin : g_leaf
    assign node[NUM_STREAMS+leaf] = '{
            valid: leaf_valid[leaf],
            key: leaf_key[leaf],
            stream: stream_t'(leaf),
            tag: leaf_tag[leaf]
        };
  end

  for (genvar index = 1; index < NUM_STREAMS; index++) begin : g_node
    node_t lower;
    node_t upper;
    logic  take_upper;

    assign lower = node[2*index];
    assign upper = node[2*index+1];
    assign take_upper = upper.valid && (!lower.valid || ($signed(upper.key) < $signed(lower.key)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        node[index] <= '0;
      end else begin
        node[index] <= take_upper ? upper : lower;
      end
    end
  end

  assign winner_valid  = node[1].valid;
  assign winner_key    = node[1].key;
  assign winner_stream = node[1].stream;
  assign winner_tag    = node[1].tag;

endmodule
