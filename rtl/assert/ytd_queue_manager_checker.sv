// Handshake, ready list and accounting assertions of the queue manager.
module ytd_queue_manager_checker
  import ytd_pkg::*;
#(
    parameter  int unsigned JOB_DEPTH  = 4,
    localparam int unsigned JOB_FILL_W = $clog2(JOB_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] enq_valid,
    input logic [NUM_PORTS-1:0] enq_grant,
    input tag_t [NUM_PORTS-1:0] enq_tag,
    input cell_t [NUM_PORTS-1:0] enq_head_cell,
    input logic [NUM_PORTS-1:0] abort_valid,
    input logic [NUM_PORTS-1:0] abort_grant,
    input tile_cells_t [NUM_PORTS-1:0] abort_written,
    input tile_cells_t [NUM_PORTS-1:0] abort_unwritten,
    input cell_t [NUM_PORTS-1:0] abort_head_cell,
    input logic [NUM_PORTS-1:0] link_pending,

    input logic commit_valid,
    input logic commit_drop,
    input stream_t commit_stream,
    input tag_t commit_tag,
    input cell_t commit_head_cell,
    input head_t [NUM_STREAMS-1:0] head,
    input logic [NUM_STREAMS-1:0] queued,
    input logic drop_room,
    input logic [NUM_STREAMS-1:0][TAG_COUNT_W-1:0] list_count,
    input head_t [NUM_STREAMS-1:0] second,
    input logic [NUM_STREAMS-1:0] refill_busy,
    input logic append_valid,
    input tag_t append_tag,
    input stream_t append_stream,
    input logic link_write,
    input tag_t [NUM_STREAMS-1:0] tail,
    input logic land,
    input stream_t land_stream,
    input logic refill_request,
    input stream_t refill_stream,
    input tag_t refill_from,
    input logic refill_wait,
    input stream_t refill_wait_stream,

    input logic req_valid,
    input logic resp_valid,
    input logic [NUM_CLASSES-1:0][CELL_COUNT_W-1:0] used,

    input logic [JOB_FILL_W-1:0] job_count,
    input logic walk_valid,
    input logic walk_ready,
    input cell_t walk_head_cell
);

  // PORT HANDSHAKES
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && enq_valid[port] && !enq_grant[port]
        |=> enq_valid[port] && $stable(
        enq_tag[port]
    ) && $stable(
        enq_head_cell[port]
    ))
    else $error("port %0d changed its enqueue before it was taken", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && abort_valid[port] && !abort_grant[port]
        |=> abort_valid[port] && $stable(
        abort_written[port]
    ) && $stable(
        abort_unwritten[port]
    ))
    else $error("port %0d changed its abort before it was taken", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        (enq_grant[port] || abort_grant[port]) |-> !link_pending[port])
    else $error("port %0d handed over while its last link was pending", port);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(enq_grant))
  else $error("two enqueues taken in one cycle");

  // COMMITS
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> head[commit_stream].valid && (head[commit_stream].tag == commit_tag))
  else $error("commit of stream %0d tag %0d does not match its head", commit_stream, commit_tag);

  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && commit_drop |-> drop_room)
  else $error("drop committed without drop room");

  // READY LISTS
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    assert property (@(posedge clk) disable iff (!rst_n) head[stream].valid |-> queued[stream])
    else $error("stream %0d shows a head with an empty list", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        list_count[stream] <= TAG_COUNT_W'(NUM_TAGS))
    else $error("stream %0d holds more entries than tags", stream);

    // Prefetched entry
    assert property (@(posedge clk) disable iff (!rst_n)
        second[stream].valid |-> head[stream].valid && (second[stream].tag != head[stream].tag)
        && (list_count[stream] >= TAG_COUNT_W'(2)))
    else $error("stream %0d holds a next entry without a head and a second list entry", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        refill_busy[stream] |-> !second[stream].valid
        && (list_count[stream] > TAG_COUNT_W'(head[stream].valid)))
    else $error("stream %0d refills with a full cache or no entry left to read", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && commit_valid && (commit_stream == stream_t'(stream)) && second[stream].valid
        |=> head[stream].valid && (head[stream].tag == $past(
        second[stream].tag
    )))
    else $error("stream %0d did not promote its prefetched entry at a dequeue", stream);
  end

  // REFILL LINKS
  // A tag is listed from its append to its dequeue. A refill that reads the link of a tag already
  // dequeued can follow a list that the tag joined after its release.
  logic [NUM_TAGS-1:0] listed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed <= '0;
    end else begin
      if (commit_valid) begin
        listed[commit_tag] <= 1'b0;
      end
      if (append_valid) begin
        listed[append_tag] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) refill_request |-> listed[refill_from])
  else
    $error(
        "stream %0d refill reads the link of tag %0d, which has left its list",
        refill_stream,
        refill_from
    );

  // One refill in flight per stream. A second request before the landing would read the same
  // link again and land one entry twice.
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_one_refill
    assert property (@(posedge clk) disable iff (!rst_n)
        refill_request && (refill_stream == stream_t'(stream))
        |-> !(refill_wait && (refill_wait_stream == stream_t'(stream)))
        && !(land && (land_stream == stream_t'(stream))))
    else $error("stream %0d asked for a refill with one in flight", stream);
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_front
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid && (commit_stream == stream_t'(stream)) && !second[stream].valid
        && (list_count[stream] > TAG_COUNT_W'(1))
        |-> refill_busy[stream] || (refill_request && (refill_stream == stream_t'(stream))))
    else $error("stream %0d dequeued its last cached entry before its link was read", stream);
  end

  // APPEND STAGE
  // An enqueue joins its list two cycles after it is taken, and the list may have changed in
  // between. The append must act on the list as it stands in its own cycle.
  logic append_dequeued;  // the append's stream is dequeued in the same cycle
  logic append_landing;  // and a refill of it lands
  logic [TAG_COUNT_W-1:0] append_count;

  assign append_dequeued = commit_valid && (commit_stream == append_stream);
  assign append_landing = land && (land_stream == append_stream);
  assign append_count = list_count[append_stream];

  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid && (append_count != '0) |-> link_write && (tail[append_stream] != append_tag))
  else $error("stream %0d append of tag %0d did not link the old tail", append_stream, append_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid && (append_count == '0) |-> !link_write)
  else
    $error(
        "stream %0d append of tag %0d linked a tail of an empty list", append_stream, append_tag
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && append_valid
      && (append_count == TAG_COUNT_W'(append_dequeued))
      |=> head[$past(
      append_stream
  )].valid && (head[$past(
      append_stream
  )].tag == $past(
      append_tag
  )))
  else $error("append to a list emptied in its cycle is not the head in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && append_valid && refill_busy[append_stream] && !append_landing
      |=> !(head[$past(
      append_stream
  )].valid && (head[$past(
      append_stream
  )].tag == $past(
      append_tag
  ))) && !(second[$past(
      append_stream
  )].valid && (second[$past(
      append_stream
  )].tag == $past(
      append_tag
  ))))
  else $error("append went into the head file ahead of a refill in flight");

  // ACCOUNTING
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && req_valid |=> resp_valid)
  else $error("reservation request not answered in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !req_valid |=> !resp_valid)
  else $error("reservation answer without a request");

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    assert property (@(posedge clk) disable iff (!rst_n)
        used[class_index] <= CELL_COUNT_W'(NUM_CELLS))
    else $error("class %0d used cells out of range, released more than it held", class_index);
  end

  // RECLAIM JOBS
  assert property (@(posedge clk) disable iff (!rst_n) job_count <= JOB_FILL_W'(JOB_DEPTH))
  else $error("reclaim job FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && walk_valid && !walk_ready |=> walk_valid)
  else $error("reclaim job withdrawn");

  // Job order from the port events. An abort job is written one cycle after its abort, so the
  // walk may wait one cycle for it and must then hand out the jobs in push order.
  localparam int unsigned SHADOW_DEPTH = 8;

  cell_t shadow_cell[SHADOW_DEPTH];
  logic [2:0] shadow_read;
  logic [2:0] shadow_write;
  logic [3:0] shadow_count;
  logic abort_taken;
  logic abort_taken_last;
  cell_t abort_taken_cell;
  logic drop_taken;

  always_comb begin
    abort_taken = 1'b0;
    abort_taken_cell = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (abort_grant[port] && abort_written[port] != '0) begin
        abort_taken = 1'b1;
        abort_taken_cell = abort_head_cell[port];
      end
    end
  end

  assign drop_taken = commit_valid && commit_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_read <= '0;
      shadow_write <= '0;
      shadow_count <= '0;
      abort_taken_last <= 1'b0;
    end else begin
      abort_taken_last <= abort_taken;
      if (drop_taken) begin
        shadow_cell[shadow_write] <= commit_head_cell;
      end
      if (abort_taken) begin
        shadow_cell[shadow_write+3'(drop_taken)] <= abort_taken_cell;
      end
      shadow_write <= shadow_write + 3'(drop_taken) + 3'(abort_taken);
      shadow_read <= shadow_read + 3'(walk_valid && walk_ready);
      shadow_count <= shadow_count + 4'(drop_taken) + 4'(abort_taken) - 4'(walk_valid && walk_ready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 4'(job_count) == shadow_count)
  else $error("reclaim job count differs from the jobs pushed and walked");

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> walk_head_cell == shadow_cell[shadow_read])
  else $error("reclaim job walked out of push order");

  assert property (@(posedge clk) disable iff (!rst_n)
      (job_count != '0) && !walk_valid |-> abort_taken_last)
  else $error("reclaim job held back but no abort was taken in the last cycle");

endmodule
