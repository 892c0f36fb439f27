// Burst queue of one result port, with the kill flags of its packets and a registered head.
module ytd_result_writer_port_queue
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
#(
    localparam int unsigned ADDR_W  = $clog2(QUEUE_DEPTH),
    localparam int unsigned COUNT_W = ADDR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // ROW ENGINE
    input  logic                           queue_push,
    input  burst_entry_t                   queue_entry,
    output logic                           stored_full,
    output logic         [    COUNT_W-1:0] queue_stored,
    input  logic                           kill_set,
    input  logic         [PACKET_ID_W-1:0] kill_id,

    // ISSUE STAGE
    output burst_entry_t                      queue_head,
    output logic                              queue_valid,
    input  logic                              queue_pop,
    output logic                              head_killed,
    output logic         [NUM_PACKET_IDS-1:0] kill
);

  burst_entry_t entries[QUEUE_DEPTH];
  logic [ADDR_W-1:0] write_ptr;
  logic [ADDR_W-1:0] read_ptr;

  assign queue_valid = queue_stored != '0;
  assign stored_full = queue_stored == COUNT_W'(QUEUE_DEPTH);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      queue_stored <= '0;
    end else begin
      if (queue_push) begin
        write_ptr <= (write_ptr == ADDR_W'(QUEUE_DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (queue_pop) begin
        read_ptr <= (read_ptr == ADDR_W'(QUEUE_DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      if (queue_push && !queue_pop) begin
        queue_stored <= queue_stored + 1'b1;
      end else if (queue_pop && !queue_push) begin
        queue_stored <= queue_stored - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (queue_push) begin
      entries[write_ptr] <= queue_entry;
    end
  end

  // HEAD
  // The head is read from the storage at the read pointer, so a pop only moves the pointer.
  // Its token flag, which the issue arbiter reads first, is also held in a register of its
  // own. A pop selects that flag from the entry behind the head, or from the push when the
  // one stored entry leaves, and a push into an empty queue loads it.
  logic [ADDR_W-1:0] next_ptr;
  /* verilator lint_off UNUSEDSIGNAL */  // only the token flag and the packet id are read
  burst_entry_t following_head;  // the head after a pop
  burst_entry_t held_head;  // the head without a pop
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_token;

  assign next_ptr = (read_ptr == ADDR_W'(QUEUE_DEPTH - 1)) ? '0 : read_ptr + 1'b1;
  assign following_head = (queue_stored == COUNT_W'(1)) ? queue_entry : entries[next_ptr];
  assign held_head = queue_valid ? entries[read_ptr] : queue_entry;

  always_comb begin
    queue_head = entries[read_ptr];
    queue_head.token = head_token;
  end

  always_ff @(posedge clk) begin
    head_token <= queue_pop ? following_head.token : held_head.token;
  end

  // KILL FLAGS
  // A packet's flag is set when the packet is abandoned and cleared when its token leaves.
  // A set in the same cycle as the clear of the same packet wins.
  logic [NUM_PACKET_IDS-1:0] kill_cleared;  // the flags after a pop, before the set

  always_comb begin
    kill_cleared = kill;
    if (queue_head.token) begin
      kill_cleared[queue_head.packet_id] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill <= '0;
    end else begin
      if (queue_pop) begin
        kill <= kill_cleared;
      end
      if (kill_set) begin
        kill[kill_id] <= 1'b1;
      end
    end
  end

  // The issue stage reads the head's flag from a register of its own, which takes the flag of
  // the next cycle's head under the next cycle's flags, so the kill lookup stays off the issue
  // arbiter. A kill set in the cycle in which its packet reaches the head is seen, and the pop
  // and the set only select at the end.
  logic flag_after_pop;
  logic flag_after_hold;
  logic set_after_pop;
  logic set_after_hold;

  assign flag_after_pop  = kill_cleared[following_head.packet_id];
  assign flag_after_hold = kill[held_head.packet_id];
  assign set_after_pop   = kill_id == following_head.packet_id;
  assign set_after_hold  = kill_id == held_head.packet_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_killed <= 1'b0;
    end else if (queue_pop) begin
      head_killed <= flag_after_pop || (kill_set && set_after_pop);
    end else begin
      head_killed <= flag_after_hold || (kill_set && set_after_hold);
    end
  end

endmodule
