// Stream head file from the queue manager to the scheduler.
interface ytd_head_if;
  import ytd_pkg::*;

  head_t [NUM_STREAMS-1:0] head;
  logic [NUM_STREAMS-1:0] queued;  // entry count above zero

  modport queue(output head, output queued);
  modport scheduler(input head, input queued);
endinterface
