// Stream, cell read and queue assertions of one egress engine.
module ytd_egress_engine_checker
  import ytd_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH   = 16,
    localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic       push_valid,
    input logic [1:0] jobs_held,
    input logic       job_free,

    input logic        start_valid,
    input logic        start_ready,
    input cell_t       start_head_cell,
    input tile_cells_t start_cells,
    input logic        cell_issue,
    input logic        word_valid,
    input logic        sink_found,

    input logic                    fifo_push,
    input logic                    fifo_pop,
    input logic [FIFO_COUNT_W-1:0] fifo_count,
    input logic [FIFO_COUNT_W-1:0] words_in_flight,

    input logic                     tvalid,
    input logic                     tready,
    input logic [STREAM_DATA_W-1:0] tdata,
    input logic [STREAM_KEEP_W-1:0] tkeep,
    input logic                     tlast,
    input logic                     acc_reset,
    input logic                     flushing,

    input logic sent_valid,
    input logic sent_ready,
    input tag_t sent_tag,
    input logic discard_valid,
    input logic discard_ready,
    input tag_t discard_tag,
    input gen_t discard_gen
);

  // TILE STREAM
  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready
      |=> acc_reset || (tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  )));

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) acc_reset |-> !tvalid);

  // HEADER BEATS IN A FLUSH
  // A header beat that was presented before the flush started stays presented until it is taken,
  // and no other header beat may appear during the flush.
  logic packet_start;  // the next beat presented is a header beat
  logic header_waiting;  // a header beat was presented and not taken

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_start   <= 1'b1;
      header_waiting <= 1'b0;
    end else begin
      if (acc_reset) begin
        packet_start <= 1'b1;
      end else if (tvalid && tready) begin
        packet_start <= tlast;
      end
      header_waiting <= tvalid && !tready && packet_start;
    end
  end

  a_no_header_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && packet_start && flushing |-> header_waiting);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> tkeep != '0 && ((tkeep & (tkeep + STREAM_KEEP_W'(1))) == '0));

  a_keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == '1);

  // JOB QUEUE
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> jobs_held < 2'd2 || job_free);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_held <= 2'd2);

  // CELL READS
  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready
      |=> start_valid && $stable(
      start_head_cell
  ) && $stable(
      start_cells
  ));

  a_word_expected :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> sink_found);

  a_words_issued :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> words_in_flight != '0);

  a_issue_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_issue |-> 32'(fifo_count) + 32'(words_in_flight) <= FIFO_DEPTH - WORDS_PER_CELL);

  // EGRESS FIFO
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && !fifo_pop |-> 32'(fifo_count) < FIFO_DEPTH);

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count != '0);

  // REPORTS
  a_sent_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid && !sent_ready |=> sent_valid && $stable(
      sent_tag
  ));

  a_discard_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_valid && !discard_ready |=> discard_valid && $stable(
      {discard_tag, discard_gen}
  ));

endmodule
