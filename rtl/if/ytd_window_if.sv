// Frame window check at admission, between the tracker and the frame sequencer.
interface ytd_window_if;
  import ytd_pkg::*;

  // REQUEST, answered in the next cycle
  logic req_valid;
  stream_t req_stream;
  frame_t req_frame;

  logic resp_valid;
  window_status_e resp_status;
  time_t resp_deadline;
  frame_seq_t resp_seq;  // sequence number of the request frame, with WINDOW_OK

  modport tracker(
      output req_valid,
      output req_stream,
      output req_frame,
      input resp_valid,
      input resp_status,
      input resp_deadline,
      input resp_seq
  );

  modport sequencer(
      input req_valid,
      input req_stream,
      input req_frame,
      output resp_valid,
      output resp_status,
      output resp_deadline,
      output resp_seq
  );
endinterface
