// Per-stream ready lists in tag space with the stream head file.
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
    input context_t    grant_frame_context,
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
    context_t frame_context;
    time_t deadline;
    time_t late_time;
    time_t admit_time;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  entry_t  grant_entry;
  entry_t  enq_entry;
  entry_t  refill_entry;
  stream_t enq_stream;

  assign grant_entry = '{
          cells: grant_cells,
          model: grant_model,
          tile_class: grant_class,
          frame_context: grant_frame_context,
          deadline: grant_deadline,
          late_time: grant_late_time,
          admit_time: grant_admit_time
      };

  // DESCRIPTOR COPIES
  // Enqueue and refill each read a copy of their own, so neither waits for the other.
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
      .read_data ({enq_stream, enq_entry})
  );

  // ENQUEUE STAGE
  logic append_valid;
  tag_t append_tag;
  cell_t append_head_cell;
  stream_t append_stream;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_valid <= 1'b0;
      append_tag <= '0;
      append_head_cell <= '0;
    end else begin
      append_valid <= enq_valid;
      append_tag <= enq_tag;
      append_head_cell <= enq_head_cell;
    end
  end

  assign append_stream = enq_stream;

  // HEAD CELLS
  logic  refill_read;
  tag_t  refill_tag;
  cell_t refill_head_cell;

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(CELL_W)
  ) u_head_cells (
      .clk       (clk),
      .write     (enq_valid),
      .write_addr(enq_tag),
      .write_data(enq_head_cell),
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

  // LIST STATE
  tag_t [NUM_STREAMS-1:0] tail;
  logic link_write;
  tag_t link_addr;
  logic direct_load;
  logic refill_start;
  tag_t refill_from;

  always_comb begin
    link_write = 1'b0;
    link_addr = tail[append_stream];
    direct_load = 1'b0;
    refill_start = deq_valid && (count[deq_stream] > TAG_COUNT_W'(1));
    refill_from = head[deq_stream].tag;
    if (append_valid) begin
      if ((count[append_stream] == '0)
          || (deq_valid && (deq_stream == append_stream) && (count[append_stream] == TAG_COUNT_W'(1)))) begin
        direct_load = 1'b1;
      end else begin
        link_write = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail  <= '0;
      count <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (append_valid && (append_stream == stream_t'(stream))) begin
          tail[stream] <= append_tag;
        end
        count[stream] <= count[stream]
            + TAG_COUNT_W'(append_valid && (append_stream == stream_t'(stream)))
            - TAG_COUNT_W'(deq_valid && (deq_stream == stream_t'(stream)));
      end
    end
  end

  // NEXT TAGS
  // A refill reads the dequeued head's next tag, which was written when the list held two entries, so no forwarding is needed here.
  tag_t next_tag;

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(TAG_W)
  ) u_next_tags (
      .clk       (clk),
      .write     (link_write),
      .write_addr(link_addr),
      .write_data(append_tag),
      .read      (refill_start),
      .read_addr (refill_from),
      .read_data (next_tag)
  );

  // REFILL PIPELINE
  logic refill_wait;
  stream_t refill_wait_stream;
  logic refill_load;
  stream_t refill_stream;
  tag_t refill_load_tag;

  assign refill_read = refill_wait;
  assign refill_tag  = next_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_wait <= 1'b0;
      refill_wait_stream <= '0;
      refill_load <= 1'b0;
      refill_stream <= '0;
      refill_load_tag <= '0;
    end else begin
      refill_wait <= refill_start;
      refill_wait_stream <= deq_stream;
      refill_load <= refill_wait;
      refill_stream <= refill_wait_stream;
      refill_load_tag <= next_tag;
    end
  end

  // HEAD FILE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (direct_load && (append_stream == stream_t'(stream))) begin
          head[stream] <= '{
              valid: 1'b1,
              tag: append_tag,
              head_cell: append_head_cell,
              cells: enq_entry.cells,
              model: enq_entry.model,
              tile_class: enq_entry.tile_class,
              frame_context: enq_entry.frame_context,
              deadline: enq_entry.deadline,
              late_time: enq_entry.late_time,
              admit_time: enq_entry.admit_time
          };
        end else if (refill_load && (refill_stream == stream_t'(stream))) begin
          head[stream] <= '{
              valid: 1'b1,
              tag: refill_load_tag,
              head_cell: refill_head_cell,
              cells: refill_entry.cells,
              model: refill_entry.model,
              tile_class: refill_entry.tile_class,
              frame_context: refill_entry.frame_context,
              deadline: refill_entry.deadline,
              late_time: refill_entry.late_time,
              admit_time: refill_entry.admit_time
          };
        end else if (deq_valid && (deq_stream == stream_t'(stream))) begin
          head[stream].valid <= 1'b0;
        end
      end
    end
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_queued
    assign queued[stream] = count[stream] != '0;
  end

endmodule
