// Per-accelerator state shared by the tracker, the dispatcher, the scheduler and the writer.
interface ytd_acc_status_if;
  import ytd_pkg::*;

  // FROM THE DISPATCHER
  logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] job_credits;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits_shown;  // with the return being added
  logic [NUM_ACCS-1:0] queue_room;

  // FROM THE TRACKER
  logic [NUM_ACCS-1:0] flushing;
  logic [NUM_ACCS-1:0] flush_next;  // a flush starts in the next cycle
  logic [NUM_ACCS-1:0] slot_free;

  modport dispatcher(
      output job_credits,
      output cell_credits,
      output cell_credits_shown,
      output queue_room,
      input flushing,
      input flush_next
  );

  modport tracker(
      output flushing,
      output flush_next,
      output slot_free,
      input job_credits,
      input cell_credits
  );

  modport scheduler(
      input job_credits,
      input cell_credits,
      input queue_room,
      input flushing,
      input flush_next,
      input slot_free
  );

  modport observer(
      input job_credits,
      input cell_credits,
      input cell_credits_shown,
      input queue_room,
      input flushing,
      input flush_next,
      input slot_free
  );
endinterface
