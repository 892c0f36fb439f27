// Proof checker of record order: a stream's records leave in frame order, each after every tile outcome of its frame.
module ytd_frame_sequencer_order_proof_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input stream_cfg_t [NUM_STREAMS-1:0] stream_cfg,
    input logic [NUM_STREAMS-1:0][CONTEXTS_PER_STREAM-1:0] context_busy,

    input logic     check_resp_valid,
    input logic     check_resp_ok,
    input context_t check_resp_context,
    input logic     done_valid,
    input logic     done_ready,
    input context_t done_context,

    input logic    record_valid,
    input logic    record_ready,
    input stream_t record_stream,  // beat 0 of the record
    input frame_t  record_frame
);

  localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM);
  localparam int unsigned FLIGHT_W = TAG_COUNT_W + 1;

  // WATCHED STREAM
  // In a proof the watched stream is a register with no reset or initial value, which the solver
  // picks freely. A simulation draws one in every reset.
  stream_t watch;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    watch <= watch;
  end
`else
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= STREAM_W'($urandom);
    end
  end
`endif

  // RECORD ON THE PORT
  logic take;
  frame_t take_frame;
  logic [SLOT_W-1:0] take_slot;

  assign take = record_valid && record_ready && record_stream == watch;
  assign take_frame = record_frame;
  assign take_slot = take_frame[SLOT_W-1:0];

  // WRITES IN FLIGHT PER CONTEXT
  // An accepted frame check opens a write, and its tile outcome closes it.
  logic [CONTEXTS_PER_STREAM-1:0][FLIGHT_W-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin
        automatic context_t here = {watch, SLOT_W'(slot)};
        automatic logic opened = check_resp_valid && check_resp_ok && check_resp_context == here;
        automatic logic closed = done_valid && done_ready && done_context == here;
        if (opened && !closed) begin
          in_flight[slot] <= in_flight[slot] + 1'b1;
        end else if (closed && !opened) begin
          in_flight[slot] <= in_flight[slot] - 1'b1;
        end
      end
    end
  end

  // LAST RECORD
  // A stream enabled again may start from any frame, so the order restarts with it. A stream that
  // holds no context may restart its window up to 0x7FFF frames past the one after its last record,
  // so a record after such a gap is only checked to lie in that range.
  logic   last_valid;
  frame_t last_frame;
  logic   restart;  // no context held since the last record

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_frame <= '0;
      restart <= 1'b0;
    end else if (!stream_cfg[watch].enable) begin
      last_valid <= 1'b0;
    end else if (take) begin
      last_valid <= 1'b1;
      last_frame <= take_frame;
      restart <= 1'b0;
    end else if (context_busy[watch] == '0) begin
      restart <= 1'b1;
    end
  end

  frame_t step;  // frames past the one after the last record

  assign step = take_frame - last_frame - 1'b1;

  // REACH
  // The proof's covers are immediate, because its reader drops a cover property. They are taken
  // from registered copies, because a clocked assertion sees a cycle one step later in a proof.
`ifdef FORMAL
  logic take_seen;
  logic pair_seen;

  always_ff @(posedge clk) begin
    take_seen <= rst_n && take;
    pair_seen <= rst_n && take && last_valid;
  end

  always_comb begin
    if (rst_n) begin
      c_record_after_outcomes : cover (take_seen);
      c_record_frame_order : cover (pair_seen);
    end
  end
`else
  c_record_after_outcomes :
  cover property (@(posedge clk) disable iff (!rst_n) take);

  c_record_frame_order :
  cover property (@(posedge clk) disable iff (!rst_n) take && last_valid);
`endif

  // PROPERTIES
  p_record_after_outcomes :
  assert property (@(posedge clk) disable iff (!rst_n) !take || in_flight[take_slot] == '0);

  p_record_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && last_valid) || (restart ?
      !step[FRAME_W-1] : $signed(take_frame - last_frame) > 0));

endmodule
