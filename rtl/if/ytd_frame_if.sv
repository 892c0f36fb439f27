// Result writer and frame sequencer: frame checks, tile outcomes and completion records.
interface ytd_frame_if;
  import ytd_pkg::*;

  // FRAME CHECK AT RESULT ADMISSION, answered in order
  logic check_valid;
  logic check_ready;
  stream_t check_stream;
  frame_seq_t check_seq;  // sequence number of the result's frame

  logic check_resp_valid;
  logic check_resp_ok;  // writes in flight incremented
  context_t check_resp_context;

  // TILE OUTCOME, releasing the write in flight
  logic done_valid;
  logic done_ready;
  context_t done_context;
  tile_idx_t done_tile_index;
  logic done_written;

  // COMPLETION RECORD WRITE
  logic record_valid;
  logic record_ready;
  addr_t record_addr;
  logic [RECORD_BEATS-1:0][AXI_DATA_W-1:0] record_data;

  // B RESPONSE OF EACH RECORD, in the order they were taken
  logic record_done;
  logic record_error;

  modport writer(
      output check_valid,
      input check_ready,
      output check_stream,
      output check_seq,
      input check_resp_valid,
      input check_resp_ok,
      input check_resp_context,
      output done_valid,
      input done_ready,
      output done_context,
      output done_tile_index,
      output done_written,
      input record_valid,
      output record_ready,
      input record_addr,
      input record_data,
      output record_done,
      output record_error
  );

  modport sequencer(
      input check_valid,
      output check_ready,
      input check_stream,
      input check_seq,
      output check_resp_valid,
      output check_resp_ok,
      output check_resp_context,
      input done_valid,
      output done_ready,
      input done_context,
      input done_tile_index,
      input done_written,
      output record_valid,
      input record_ready,
      output record_addr,
      output record_data,
      input record_done,
      input record_error
  );
endinterface
