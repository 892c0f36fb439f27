// Status from the sequencer and the writer, shown by the registers and read by the scheduler.
interface ytd_status_if;
  import ytd_pkg::*;

  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] ring_write;
  logic [NUM_STREAMS-1:0] irq_set;
  logic [NUM_STREAMS-1:0][FRAME_W-1:0] window_start;
  frame_seq_t [NUM_STREAMS-1:0] window_seq;  // sequence number of the window start, registered
  logic [NUM_STREAMS-1:0][CONTEXTS_PER_STREAM-1:0] context_busy;
  logic [NUM_CONTEXTS-1:0] frame_closed;  // context not open, a free one included
  logic axi_idle;

  modport sequencer(
      output ring_write,
      output irq_set,
      output window_start,
      output window_seq,
      output context_busy,
      output frame_closed
  );

  modport scheduler(
      input window_seq,
      input frame_closed
  );

  modport writer(output axi_idle);

  modport regs(
      input ring_write,
      input irq_set,
      input window_start,
      input context_busy,
      input axi_idle
  );
endinterface
