// Fetch, record engine and outstanding record assertions of the frame sequencer.
module ytd_frame_sequencer_records_checker
  import ytd_pkg::*;
#(
    parameter int unsigned RECORD_FIFO_DEPTH = 16,
    parameter int unsigned READ_STEPS = 8,
    localparam int unsigned RECORD_FIFO_W = $clog2(RECORD_FIFO_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CONTEXTS-1:0] ctx_quiet,
    input time_t [NUM_CONTEXTS-1:0] ctx_close_time,
    input logic [NUM_CONTEXTS-1:0][TILE_COUNT_W-1:0] ctx_written,

    input logic                        rec_slots_valid,
    input context_t                    rec_slots_context,     // picked slot after the stream step
    input time_t                       rec_slots_close_time,
    input logic     [TILE_COUNT_W-1:0] rec_slots_written,
    input logic                        rec_fetch_valid,
    input logic                        rec_start,
    input context_t                    rec_context,
    input time_t                       rec_close_time,
    input logic     [TILE_COUNT_W-1:0] rec_written,

    input logic record_valid,
    input logic record_ready,
    input logic record_done,
    input logic rec_fifo_full,
    input logic [RECORD_FIFO_W:0] rec_fifo_count
);

  // FETCH
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_slots_valid |-> ctx_quiet[rec_slots_context] &&
      rec_slots_close_time == ctx_close_time[rec_slots_context] &&
      rec_slots_written == ctx_written[rec_slots_context])
  else $error("stream step read a context that is not quiet or changed its fields");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_fetch_valid |-> ctx_quiet[rec_context] && rec_close_time == ctx_close_time[rec_context] &&
      rec_written == ctx_written[rec_context])
  else $error("fetched record whose context left closing or changed its fields");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_fetch_valid && !rec_start |=> rec_fetch_valid && $stable(
      rec_context
  ))
  else $error("fetched record dropped or replaced before its start");

  // The bitmap copy has read ports of its own, so a record is presented a fixed time after its
  // start whatever the tile outcomes do, unless every outstanding record slot is taken.
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_start ##(READ_STEPS + 2) !rec_fifo_full |=> record_valid)
  else $error("record not presented %0d cycles after its start", READ_STEPS + 3);

  assert property (@(posedge clk) disable iff (!rst_n) rec_start |-> !record_valid)
  else $error("record started while another one is presented");

  // OUTSTANDING RECORDS
  assert property (@(posedge clk) disable iff (!rst_n) record_done |-> rec_fifo_count != '0)
  else $error("record B with no record outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record_ready |-> rec_fifo_count < (RECORD_FIFO_W + 1)'(RECORD_FIFO_DEPTH))
  else $error("outstanding record FIFO overflow");

endmodule
