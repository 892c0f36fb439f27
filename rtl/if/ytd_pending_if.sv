// Contexts with tiles admitted and not yet dispatched or dropped, from the queue manager to the sequencer.
interface ytd_pending_if;
  import ytd_pkg::*;

  logic [NUM_CONTEXTS-1:0] tiles_pending;

  modport queue(output tiles_pending);

  modport sequencer(input tiles_pending);
endinterface
