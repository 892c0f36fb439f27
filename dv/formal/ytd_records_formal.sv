// Frame sequencer under a writer that sends a tile outcome only for a write in flight and a
// record B only for a record taken, software that moves the ring read index up to the write index,
// and a tracker whose frames move by less than 4,096 between requests of a stream.
module ytd_records_formal
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    window_valid,
    input stream_t window_stream,
    input frame_t  window_frame,

    input logic       check_valid,
    input stream_t    check_stream,
    input frame_seq_t check_seq,
    input logic       done_valid,
    input context_t   done_context,
    input tile_idx_t  done_tile_index,
    input logic       done_written,
    input logic       record_ready,
    input logic       record_done,
    input logic       record_error,

    input logic [NUM_STREAMS-1:0] ring_catch_up
);

  localparam int unsigned FRAME_STEP = 4096;

  ytd_cfg_if cfg ();
  ytd_window_if window ();
  ytd_frame_if frame ();
  ytd_status_if status ();

  count_vec_t events;

  ytd_frame_sequencer u_sequencer (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.unit),
      .window(window.sequencer),
      .frame (frame.sequencer),
      .status(status.sequencer),
      .events(events)
  );

  // RESET
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (first == !rst_n);
  end

  // CONFIGURATION
  // Registers with no reset or initial value, so the solver picks them, and held. The ring read
  // index is software's, and jumps to the write index when software drains the ring.
  stream_cfg_t [NUM_STREAMS-1:0] stream_cfg;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] ring_read;
  time_t now;

  always_ff @(posedge clk) begin
    stream_cfg <= stream_cfg;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_read <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (ring_catch_up[stream]) begin
          ring_read[stream] <= status.ring_write[stream];
        end
      end
    end
  end

  always_comb begin
    cfg.stream_cfg = stream_cfg;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      cfg.stream_cfg[stream].ring_read = ring_read[stream];
    end
  end

  assign cfg.now = now;
  assign cfg.global_cfg = '0;
  assign cfg.class_cfg = '0;
  assign cfg.acc_cfg = '0;
  assign cfg.level_cfg = '0;
  assign cfg.min_estimate = '0;
  assign cfg.flush_request = '0;

  // TRACKER
  logic   [NUM_STREAMS-1:0] asked;
  frame_t [NUM_STREAMS-1:0] asked_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked <= '0;
    end else if (window_valid) begin
      asked[window_stream] <= 1'b1;
      asked_frame[window_stream] <= window_frame;
    end
  end

  always_comb begin
    if (rst_n && window_valid && asked[window_stream]) begin
      assume ($signed(window_frame - asked_frame[window_stream]) < $signed(FRAME_W'(FRAME_STEP)) &&
              $signed(window_frame - asked_frame[window_stream]) > -$signed(FRAME_W'(FRAME_STEP)));
    end
  end

  assign window.req_valid  = window_valid;
  assign window.req_stream = window_stream;
  assign window.req_frame  = window_frame;

  // WRITER
  localparam int unsigned FLIGHT_W = TAG_COUNT_W + 1;
  localparam int unsigned RECORD_COUNT_W = 5;

  logic [NUM_CONTEXTS-1:0][FLIGHT_W-1:0] in_flight;
  logic [RECORD_COUNT_W-1:0] records_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight   <= '0;
      records_out <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        automatic
        logic
        opened = frame.check_resp_valid && frame.check_resp_ok
            && frame.check_resp_context == context_t'(c);
        automatic logic closed = done_valid && done_context == context_t'(c);
        if (opened && !closed) begin
          in_flight[c] <= in_flight[c] + 1'b1;
        end else if (closed && !opened) begin
          in_flight[c] <= in_flight[c] - 1'b1;
        end
      end
      if (frame.record_valid && record_ready && !record_done) begin
        records_out <= records_out + 1'b1;
      end else if (record_done && !(frame.record_valid && record_ready)) begin
        records_out <= records_out - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!done_valid || in_flight[done_context] != '0);
      assume (!record_done || records_out != '0);
      assume (!check_valid || !(frame.check_resp_valid && frame.check_resp_ok
          && in_flight[frame.check_resp_context] == '1));
    end
  end

  assign frame.check_valid = check_valid;
  assign frame.check_stream = check_stream;
  assign frame.check_seq = check_seq;
  assign frame.done_valid = done_valid;
  assign frame.done_context = done_context;
  assign frame.done_tile_index = done_tile_index;
  assign frame.done_written = done_written;
  assign frame.record_ready = record_ready;
  assign frame.record_done = record_done;
  assign frame.record_error = record_error;

endmodule
