// Head and kill flag assertions of a result port queue.
module ytd_result_writer_port_queue_checker
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                              queue_push,
    input burst_entry_t                      queue_entry,
    input logic         [       COUNT_W-1:0] queue_stored,
    input logic                              queue_pop,
    input logic                              queue_valid,
    input burst_entry_t                      queue_head,
    input logic                              stored_token,  // of the entry at the read pointer
    input logic                              head_killed,
    input logic         [NUM_PACKET_IDS-1:0] kill,
    input logic                              kill_set,
    input logic         [   PACKET_ID_W-1:0] kill_id
);

  // REGISTERED HEAD FIELDS
  head_token_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid |-> queue_head.token == stored_token);

  head_killed_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid |-> head_killed == kill[queue_head.packet_id]);

  // POP AND PUSH IN ONE CYCLE
  pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_valid);

  last_entry_replaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop && queue_push && (queue_stored == COUNT_W'(1)) |=>
      queue_valid && (queue_head == $past(
      queue_entry
  )) && (queue_stored == COUNT_W'(1)));

  empty_push_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && !queue_valid |=> queue_valid && (queue_head == $past(
      queue_entry
  )));

  // A kill set while its packet's entry reaches the head is seen at once
  kill_at_new_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_set && (queue_push && !queue_valid) && (queue_entry.packet_id == kill_id) |=>
      head_killed);

endmodule
