// Proof checker of one ready list: its count equals its entries, which leave in order.
module ytd_queue_manager_ready_list_proof_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                       grant_valid,
    input tag_t                                       grant_tag,
    input stream_t                                    grant_stream,
    input logic                                       enq_valid,
    input tag_t                                       enq_tag,
    input logic                                       deq_valid,
    input stream_t                                    deq_stream,
    input head_t   [NUM_STREAMS-1:0]                  head,
    input logic    [NUM_STREAMS-1:0]                  queued,
    input logic    [NUM_STREAMS-1:0][TAG_COUNT_W-1:0] count
);

  // WATCHED STREAM
  // In a proof the watched stream is a register with no reset or initial value, which the solver
  // picks freely. A simulation draws one in every reset.
  stream_t watch;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    watch <= watch;
  end
`else
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= STREAM_W'($urandom);
    end
  end
`endif

  // STREAM OF EACH GRANTED TAG
  stream_t [NUM_TAGS-1:0] tag_stream;

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      tag_stream[grant_tag] <= grant_stream;
    end
  end

  // GHOST LIST
  // An enqueue is counted in the list two cycles after it is presented, in the append stage.
  logic fetch;
  tag_t fetch_tag;
  logic arrive;
  tag_t arrive_tag;
  logic leave;
  tag_t [NUM_TAGS-1:0] entries;
  logic [TAG_COUNT_W-1:0] entry_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch <= 1'b0;
      fetch_tag <= '0;
      arrive <= 1'b0;
      arrive_tag <= '0;
    end else begin
      fetch <= enq_valid && (tag_stream[enq_tag] == watch);
      fetch_tag <= enq_tag;
      arrive <= fetch;
      arrive_tag <= fetch_tag;
    end
  end

  assign leave = deq_valid && (deq_stream == watch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_count <= '0;
    end else begin
      entry_count <= entry_count + TAG_COUNT_W'(arrive) - TAG_COUNT_W'(leave);
      for (int entry = 0; entry < NUM_TAGS; entry++) begin
        logic [TAG_COUNT_W-1:0] place;
        place = entry_count - TAG_COUNT_W'(leave);
        if (leave && entry < NUM_TAGS - 1) begin
          entries[entry] <= entries[entry+1];
        end
        if (arrive && TAG_COUNT_W'(entry) == place) begin
          entries[entry] <= arrive_tag;
        end
      end
    end
  end

  // PROPERTIES
  p_list_count :
  assert property (@(posedge clk) disable iff (!rst_n) count[watch] == entry_count);

  p_list_queued :
  assert property (@(posedge clk) disable iff (!rst_n) queued[watch] == (entry_count != '0));

  p_list_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !leave || (head[watch].valid && entry_count != '0 && head[watch].tag == entries[0]));

endmodule
