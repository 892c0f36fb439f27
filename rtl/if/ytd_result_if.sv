// Result admission and tag end between the result writer and the tracker.
interface ytd_result_if;
  import ytd_pkg::*;

  // CHECK OF A RESULT HEADER, answered in order
  logic check_valid;
  logic check_ready;
  tag_id_t check_tag_id;
  acc_t check_acc;

  logic check_resp_valid;
  logic check_resp_ok;  // the tag moved to writing

  // END OF A TAG THAT THE WRITER HELD
  logic end_valid;
  logic end_ready;
  tag_id_t end_tag_id;
  tag_end_e end_reason;

  // TILES THE TRACKER ENDED AS MISSING WHILE THEIR RESULT WAS IN PROGRESS
  logic [NUM_ACCS-1:0] abandon;
  tag_id_t abandon_tag_id;  // the tile of the abandon, for one port at a time

  // RESULT PORT ACTIVITY FOR THE TIMEOUTS, one cycle after the port
  logic [NUM_ACCS-1:0] port_ready;  // res_tready
  logic [NUM_ACCS-1:0] header_valid;  // a header beat presented to an idle port
  tag_id_t [NUM_ACCS-1:0] header_tag_id;

  modport writer(
      output check_valid,
      input check_ready,
      output check_tag_id,
      output check_acc,
      input check_resp_valid,
      input check_resp_ok,
      output end_valid,
      input end_ready,
      output end_tag_id,
      output end_reason,
      input abandon,
      input abandon_tag_id,
      output port_ready,
      output header_valid,
      output header_tag_id
  );

  modport tracker(
      input check_valid,
      output check_ready,
      input check_tag_id,
      input check_acc,
      output check_resp_valid,
      output check_resp_ok,
      input end_valid,
      output end_ready,
      input end_tag_id,
      input end_reason,
      output abandon,
      output abandon_tag_id,
      input port_ready,
      input header_valid,
      input header_tag_id
  );
endinterface
