// Egress events per accelerator from the dispatcher to the tracker.
interface ytd_sent_if;
  import ytd_pkg::*;

  // LAST BEAT OF A TILE ACCEPTED BY THE ACCELERATOR
  logic [NUM_ACCS-1:0] sent_valid;
  logic [NUM_ACCS-1:0] sent_ready;
  tag_t [NUM_ACCS-1:0] sent_tag;
  gen_t [NUM_ACCS-1:0] sent_gen;

  // TILE DISCARDED BY A FLUSH, WHOLE OR IN PART
  logic [NUM_ACCS-1:0] discard_valid;
  logic [NUM_ACCS-1:0] discard_ready;
  tag_t [NUM_ACCS-1:0] discard_tag;
  gen_t [NUM_ACCS-1:0] discard_gen;

  modport dispatcher(
      output sent_valid,
      input sent_ready,
      output sent_tag,
      output sent_gen,
      output discard_valid,
      input discard_ready,
      output discard_tag,
      output discard_gen
  );

  modport tracker(
      input sent_valid,
      output sent_ready,
      input sent_tag,
      input sent_gen,
      input discard_valid,
      output discard_ready,
      input discard_tag,
      input discard_gen
  );
endinterface
