// Stream head file from the queue manager to the scheduler.
interface ytd_head_if;
  import ytd_pkg::*;

  head_t [NUM_STREAMS-1:0] head;
  logic [NUM_STREAMS-1:0] queued;  // entry count above zero
  logic drop_room;  // a late drop may be committed this cycle

  modport queue(
      output head,
      output queued,
      output drop_room
  );

  modport scheduler(
      input head,
      input queued,
      input drop_room
  );
endinterface
