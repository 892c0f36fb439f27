// Configuration from the register block to every unit.
interface ytd_cfg_if;
  import ytd_pkg::*;

  global_cfg_t global_cfg;
  class_cfg_t [NUM_CLASSES-1:0] class_cfg;
  acc_cfg_t [NUM_ACCS-1:0] acc_cfg;
  stream_cfg_t [NUM_STREAMS-1:0] stream_cfg;
  level_cfg_t [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_cfg;
  estimate_t [NUM_MODELS-1:0] min_estimate;  // smallest estimate over enabled accelerators
  logic [NUM_ACCS-1:0] flush_request;  // one-cycle pulse per register flush
  time_t now;

  modport regs(
      output global_cfg,
      output class_cfg,
      output acc_cfg,
      output stream_cfg,
      output level_cfg,
      output min_estimate,
      output flush_request,
      output now
  );

  modport unit(
      input global_cfg,
      input class_cfg,
      input acc_cfg,
      input stream_cfg,
      input level_cfg,
      input min_estimate,
      input flush_request,
      input now
  );
endinterface
