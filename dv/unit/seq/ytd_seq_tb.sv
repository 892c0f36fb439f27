// Frame sequencer with its interfaces, brought out to flat ports for the testbench.
module ytd_seq_tb
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic [NUM_STREAMS-1:0] stream_enable,
    input time_t [NUM_STREAMS-1:0] stream_budget,
    input time_t [NUM_STREAMS-1:0] stream_grace,
    input addr_t [NUM_STREAMS-1:0] ring_base,
    input logic [NUM_STREAMS-1:0][RING_LOG2_W-1:0] ring_log2,
    input logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] ring_read,
    input logic [NUM_STREAMS-1:0][TILE_COUNT_W-1:0] expected_tiles,
    input time_t now_start,  // loaded into now during reset
    output time_t now,

    // WINDOW CHECK
    input  logic           window_req_valid,
    input  stream_t        window_req_stream,
    input  frame_t         window_req_frame,
    output logic           window_resp_valid,
    output logic     [2:0] window_resp_status,
    output time_t          window_resp_deadline,
    output frame_seq_t     window_resp_seq,

    // RESULT FRAME CHECK
    input  logic     check_valid,
    input  stream_t  check_stream,
    input  frame_seq_t check_seq,
    output logic     check_resp_valid,
    output logic     check_resp_ok,
    output context_t check_resp_context,

    // TILE OUTCOMES
    input logic      done_valid,
    input context_t  done_context,
    input tile_idx_t done_tile_index,
    input logic      done_written,

    // RECORDS
    output logic                                     record_valid,
    input  logic                                     record_ready,
    output addr_t                                    record_addr,
    output logic  [RECORD_BEATS-1:0][AXI_DATA_W-1:0] record_data,
    input  logic                                     record_done,

    // STATUS
    output logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] ring_write,
    output logic [NUM_STREAMS-1:0] irq_set,
    output frame_t [NUM_STREAMS-1:0] window_start,
    output frame_seq_t [NUM_STREAMS-1:0] window_seq,
    output logic [NUM_STREAMS-1:0][CONTEXTS_PER_STREAM-1:0] context_busy,
    output logic [NUM_CONTEXTS-1:0] frame_closed,

    output count_vec_t events
);

  // UNIT INTERFACES
  ytd_cfg_if cfg ();
  ytd_window_if window ();
  ytd_frame_if frame ();
  ytd_status_if status ();

  // TIME BASE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= now_start;
    end else begin
      now <= now + 1'b1;
    end
  end

  // CONFIGURATION
  assign cfg.global_cfg = '0;
  assign cfg.class_cfg = '0;
  assign cfg.acc_cfg = '0;
  assign cfg.level_cfg = '0;
  assign cfg.min_estimate = '0;
  assign cfg.flush_request = '0;
  assign cfg.now = now;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    always_comb begin
      cfg.stream_cfg[stream] = '0;
      cfg.stream_cfg[stream].enable = stream_enable[stream];
      cfg.stream_cfg[stream].budget = stream_budget[stream];
      cfg.stream_cfg[stream].grace = stream_grace[stream];
      cfg.stream_cfg[stream].ring_base = ring_base[stream];
      cfg.stream_cfg[stream].ring_log2 = ring_log2[stream];
      cfg.stream_cfg[stream].ring_read = ring_read[stream];
      cfg.stream_cfg[stream].expected_tiles = expected_tiles[stream];
    end
  end

  // TRACKER SIDE
  assign window.req_valid = window_req_valid;
  assign window.req_stream = window_req_stream;
  assign window.req_frame = window_req_frame;
  assign window_resp_valid = window.resp_valid;
  assign window_resp_status = window.resp_status;
  assign window_resp_deadline = window.resp_deadline;
  assign window_resp_seq = window.resp_seq;

  // WRITER SIDE
  assign frame.check_valid = check_valid;
  assign frame.check_stream = check_stream;
  assign frame.check_seq = check_seq;
  assign check_resp_valid = frame.check_resp_valid;
  assign check_resp_ok = frame.check_resp_ok;
  assign check_resp_context = frame.check_resp_context;

  assign frame.done_valid = done_valid;
  assign frame.done_context = done_context;
  assign frame.done_tile_index = done_tile_index;
  assign frame.done_written = done_written;

  assign record_valid = frame.record_valid;
  assign frame.record_ready = record_ready;
  assign record_addr = frame.record_addr;
  assign record_data = frame.record_data;
  assign frame.record_done = record_done;
  assign frame.record_error = 1'b0;

  // REGISTER SIDE
  assign ring_write = status.ring_write;
  assign irq_set = status.irq_set;
  assign window_start = status.window_start;
  assign window_seq = status.window_seq;
  assign context_busy = status.context_busy;
  assign frame_closed = status.frame_closed;
  assign status.axi_idle = 1'b1;

  // UNIT
  ytd_frame_sequencer u_frame_sequencer (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .window(window),
      .frame (frame),
      .status(status),
      .events(events)
  );

endmodule
