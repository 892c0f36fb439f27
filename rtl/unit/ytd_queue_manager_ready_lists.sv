// Per-stream ready lists in tag space with a head file that prefetches each stream's next entry.
module ytd_queue_manager_ready_lists
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // GRANTS
    input logic        grant_valid,
    input tag_t        grant_tag,
    input stream_t     grant_stream,
    input tile_cells_t grant_cells,
    input model_t      grant_model,
    input class_t      grant_class,
    input frame_seq_t  grant_frame_seq,
    input time_t       grant_deadline,
    input time_t       grant_late_time,
    input time_t       grant_admit_time,

    // ENQUEUE, taken every cycle
    input logic  enq_valid,
    input tag_t  enq_tag,
    input cell_t enq_head_cell,

    // DEQUEUE
    input logic    deq_valid,
    input stream_t deq_stream,

    output head_t [NUM_STREAMS-1:0] head,
    output logic [NUM_STREAMS-1:0] queued,
    output logic [NUM_STREAMS-1:0][TAG_COUNT_W-1:0] count
);

  typedef struct packed {
    tile_cells_t cells;
    model_t model;
    class_t tile_class;
    time_t deadline;
    time_t late_time;
    time_t admit_time;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  entry_t grant_entry;
  entry_t fetch_entry;
  entry_t refill_entry;
  stream_t fetch_stream;
  frame_seq_t fetch_frame_seq;
  frame_seq_t refill_frame_seq;

  assign grant_entry = '{
          cells: grant_cells,
          model: grant_model,
          tile_class: grant_class,
          deadline: grant_deadline,
          late_time: grant_late_time,
          admit_time: grant_admit_time
      };

  // DESCRIPTOR COPIES
  // Enqueue and refill each read a copy of their own, so neither waits for the other. The frame
  // sequence number is kept in RAMs of its own, because with it an entry is wider than two macro
  // columns.
  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(STREAM_W + ENTRY_W)
  ) u_enq_entries (
      .clk       (clk),
      .write     (grant_valid),
      .write_addr(grant_tag),
      .write_data({grant_stream, grant_entry}),
      .read      (enq_valid),
      .read_addr (enq_tag),
      .read_data ({fetch_stream, fetch_entry})
  );

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(FRAME_SEQ_W)
  ) u_enq_frames (
      .clk       (clk),
      .write     (grant_valid),
      .write_addr(grant_tag),
      .write_data(grant_frame_seq),
      .read      (enq_valid),
      .read_addr (enq_tag),
      .read_data (fetch_frame_seq)
  );

  // ENQUEUE STAGES
  // The descriptor read returns in the fetch stage and is registered before it steers the lists.
  // An enqueue therefore joins its list in the append stage, two cycles after it is taken, and
  // every list decision of the append is made from the list as it stands in that cycle.
  logic fetch_valid;
  tag_t fetch_tag;
  cell_t fetch_head_cell;
  logic append_valid;
  tag_t append_tag;
  cell_t append_head_cell;
  stream_t append_stream;
  entry_t append_entry;
  frame_seq_t append_frame_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_tag <= '0;
      fetch_head_cell <= '0;
      append_valid <= 1'b0;
      append_tag <= '0;
      append_head_cell <= '0;
      append_stream <= '0;
    end else begin
      fetch_valid <= enq_valid;
      fetch_tag <= enq_tag;
      fetch_head_cell <= enq_head_cell;
      append_valid <= fetch_valid;
      append_tag <= fetch_tag;
      append_head_cell <= fetch_head_cell;
      append_stream <= fetch_stream;
    end
  end

  always_ff @(posedge clk) begin
    append_entry <= fetch_entry;
    append_frame_seq <= fetch_frame_seq;
  end

  // HEAD CELLS
  // Written from the fetch stage, so that no arbiter output drives the write of every macro. A
  // refill reads a head cell at the earliest two cycles after the append that links its tag.
  logic  refill_read;
  tag_t  refill_tag;
  cell_t refill_head_cell;

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(CELL_W)
  ) u_head_cells (
      .clk       (clk),
      .write     (fetch_valid),
      .write_addr(fetch_tag),
      .write_data(fetch_head_cell),
      .read      (refill_read),
      .read_addr (refill_tag),
      .read_data (refill_head_cell)
  );

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(ENTRY_W)
  ) u_refill_entries (
      .clk       (clk),
      .write     (grant_valid),
      .write_addr(grant_tag),
      .write_data(grant_entry),
      .read      (refill_read),
      .read_addr (refill_tag),
      .read_data (refill_entry)
  );

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(FRAME_SEQ_W)
  ) u_refill_frames (
      .clk       (clk),
      .write     (grant_valid),
      .write_addr(grant_tag),
      .write_data(grant_frame_seq),
      .read      (refill_read),
      .read_addr (refill_tag),
      .read_data (refill_frame_seq)
  );

  // LIST STATE
  // Each stream caches its first two entries, the head and the next one behind it, so a dequeue
  // promotes the next entry and the head is valid again in the following cycle.
  head_t [NUM_STREAMS-1:0] second;
  tag_t [NUM_STREAMS-1:0] tail;
  tag_t [NUM_STREAMS-1:0] front;  // last entry loaded, where a refill follows the list
  logic [NUM_STREAMS-1:0] busy;  // refill in flight
  logic [NUM_STREAMS-1:0][1:0] cached;
  logic link_write;
  head_t append_head;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_cached
    assign cached[stream] = 2'(head[stream].valid) + 2'(second[stream].valid);
  end

  assign link_write = append_valid && (count[append_stream] != '0);
  assign append_head = '{
          valid: 1'b1,
          tag: append_tag,
          head_cell: append_head_cell,
          cells: append_entry.cells,
          model: append_entry.model,
          tile_class: append_entry.tile_class,
          frame_seq: append_frame_seq,
          deadline: append_entry.deadline,
          late_time: append_entry.late_time,
          admit_time: append_entry.admit_time
      };

  // NEXT TAGS
  // Every append to a list that is not empty links the old tail, so the list can be followed from
  // any cached entry. A refill starts only on an entry appended in an earlier cycle, so its link is
  // already written and no forwarding is needed.
  logic request;
  tag_t request_from;
  tag_t next_tag;

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(TAG_W)
  ) u_next_tags (
      .clk       (clk),
      .write     (link_write),
      .write_addr(tail[append_stream]),
      .write_data(append_tag),
      .read      (request),
      .read_addr (request_from),
      .read_data (next_tag)
  );

  // REFILL REQUESTS
  // A stream asks for a refill when its cache has room and the list holds entries beyond it.
  // Requests are served one per cycle, round robin after the last stream served, except that the
  // stream being dequeued goes first. Its link is read before the tag leaves the list, because a
  // released tag can be granted to another stream and relinked there while the refill waits.
  logic [NUM_STREAMS-1:0] need;
  logic [NUM_STREAMS-1:0] need_after;  // streams above the last one served
  logic [NUM_STREAMS-1:0] need_upper;
  logic urgent;  // dequeue of a stream that is waiting for a refill
  stream_t request_first;
  stream_t request_first_upper;
  stream_t request_stream;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_need
    assign need[stream] = !busy[stream] && (cached[stream] != 2'd2)
        && (count[stream] > TAG_COUNT_W'(cached[stream]));
  end

  assign need_upper = need & need_after;
  assign request = need != '0;

  always_comb begin
    request_first = '0;
    request_first_upper = '0;
    for (int stream = NUM_STREAMS - 1; stream >= 0; stream--) begin
      if (need[stream]) begin
        request_first = stream_t'(stream);
      end
      if (need_upper[stream]) begin
        request_first_upper = stream_t'(stream);
      end
    end
  end

  // The front of the dequeued stream and that of the round robin's pick are read side by side,
  // and the late dequeue only picks between them, because a single read behind the request
  // stream put the commit bus, the pick and the front mux in series before the link RAM address.
  stream_t round_stream;
  tag_t dequeue_from;
  tag_t round_from;

  assign urgent = deq_valid && need[deq_stream];
  assign round_stream = (need_upper != '0) ? request_first_upper : request_first;
  assign request_stream = urgent ? deq_stream : round_stream;
  assign dequeue_from = front[deq_stream];
  assign round_from = front[round_stream];
  assign request_from = urgent ? dequeue_from : round_from;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_after <= '0;
    end else if (request) begin
      need_after <= {NUM_STREAMS{1'b1}} << request_stream << 1;
    end
  end

  // REFILL PIPELINE
  logic refill_wait;
  stream_t refill_wait_stream;
  logic land;
  stream_t land_stream;
  tag_t land_tag;
  head_t land_head;

  assign refill_read = refill_wait;
  assign refill_tag  = next_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_wait <= 1'b0;
      land <= 1'b0;
    end else begin
      refill_wait <= request;
      land <= refill_wait;
    end
  end

  always_ff @(posedge clk) begin
    refill_wait_stream <= request_stream;
    land_stream <= refill_wait_stream;
    land_tag <= next_tag;
  end

  assign land_head = '{
          valid: 1'b1,
          tag: land_tag,
          head_cell: refill_head_cell,
          cells: refill_entry.cells,
          model: refill_entry.model,
          tile_class: refill_entry.tile_class,
          frame_seq: refill_frame_seq,
          deadline: refill_entry.deadline,
          late_time: refill_entry.late_time,
          admit_time: refill_entry.admit_time
      };

  // HEAD FILE
  // In one cycle a stream can see a dequeue, a landing refill and an append. They apply in that
  // order, each filling the first free place of the cache. The landing entry is the oldest one
  // outside the cache, so an append goes straight in only when no other entry is outside it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head   <= '0;
      second <= '0;
      tail   <= '0;
      front  <= '0;
      busy   <= '0;
      count  <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        logic dequeue;
        logic landing;
        logic appending;
        logic all_cached;
        logic direct;
        head_t first_entry;
        head_t next_entry;
        logic [TAG_COUNT_W-1:0] flip_up;  // bits that an append flips in the count
        logic [TAG_COUNT_W-1:0] flip_down;  // and a dequeue

        dequeue = deq_valid && (deq_stream == stream_t'(stream));
        landing = land && (land_stream == stream_t'(stream));
        appending = append_valid && (append_stream == stream_t'(stream));
        all_cached = count[stream] == TAG_COUNT_W'(cached[stream]) + TAG_COUNT_W'(landing);

        first_entry = head[stream];
        next_entry = second[stream];
        if (dequeue) begin
          first_entry = second[stream];
          next_entry.valid = 1'b0;
        end
        if (landing) begin
          if (!first_entry.valid) begin
            first_entry = land_head;
          end else begin
            next_entry = land_head;
          end
        end
        direct = appending && all_cached && !(first_entry.valid && next_entry.valid);
        if (direct) begin
          if (!first_entry.valid) begin
            first_entry = append_head;
          end else begin
            next_entry = append_head;
          end
        end

        head[stream]   <= first_entry;
        second[stream] <= next_entry;
        if (appending) begin
          tail[stream] <= append_tag;
        end
        if (direct) begin
          front[stream] <= append_tag;
        end else if (landing) begin
          front[stream] <= land_tag;
        end
        busy[stream] <= (busy[stream] && !landing) || (request && (request_stream == stream_t'(stream)));

        // The append and the dequeue only pick the bits to flip, because synthesis turns a pick
        // between the count and the count plus or minus one into an add behind the late append
        flip_up[0]   = 1'b1;
        flip_down[0] = 1'b1;
        for (int bit_index = 1; bit_index < TAG_COUNT_W; bit_index++) begin
          flip_up[bit_index]   = flip_up[bit_index-1] && count[stream][bit_index-1];
          flip_down[bit_index] = flip_down[bit_index-1] && !count[stream][bit_index-1];
        end
        if (appending && !dequeue) begin
          count[stream] <= count[stream] ^ flip_up;
        end else if (dequeue && !appending) begin
          count[stream] <= count[stream] ^ flip_down;
        end
      end
    end
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_queued
    assign queued[stream] = count[stream] != '0;
  end

endmodule
