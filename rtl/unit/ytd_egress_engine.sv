// Egress engine of one accelerator: job queue, cell reads and the tile stream.
module ytd_egress_engine
  import ytd_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH    = 16,
    localparam int unsigned FIFO_ADDR_W   = $clog2(FIFO_DEPTH),
    localparam int unsigned FIFO_COUNT_W  = FIFO_ADDR_W + 1,
    localparam int unsigned JOBS          = 5,
    localparam int unsigned PLACE_COUNT_W = $clog2(JOBS + 1)
) (
    input logic clk,
    input logic rst_n,

    // JOB PUSH
    input  logic                            push_valid,
    input  acc_header_t                     push_header,
    input  cell_t                           push_head_cell,
    input  tile_cells_t                     push_cells,
    input  class_t                          push_class,
    output logic        [              1:0] jobs_queued,
    output logic        [PLACE_COUNT_W-1:0] places_free,

    // CELL READS
    output logic                            start_valid,
    input  logic                            start_ready,
    output cell_t                           start_head_cell,
    output tile_cells_t                     start_cells,
    output class_t                          start_class,
    output logic                            room,
    input  logic                            cell_issue,
    input  logic                            word_valid,
    input  logic        [STREAM_DATA_W-1:0] word_data,
    input  logic                            word_last,

    // TILE STREAM
    output logic                     tvalid,
    input  logic                     tready,
    output logic [STREAM_DATA_W-1:0] tdata,
    output logic [STREAM_KEEP_W-1:0] tkeep,
    output logic                     tlast,
    input  logic                     acc_reset,
    input  logic                     flushing,
    input  logic                     flush_next,

    // SENT AND DISCARDED TILES
    output logic sent_valid,
    input  logic sent_ready,
    output tag_t sent_tag,
    output gen_t sent_gen,
    output logic discard_valid,
    input  logic discard_ready,
    output tag_t discard_tag,
    output gen_t discard_gen
);

  localparam int unsigned SLOT_W = $clog2(JOBS);
  localparam int unsigned BEAT_BYTES = STREAM_DATA_W / 8;

  typedef logic [SLOT_W-1:0] slot_t;

  function automatic slot_t next_slot(slot_t slot);
    return (slot == slot_t'(JOBS - 1)) ? '0 : slot + slot_t'(1);
  endfunction

  // Slots are read through one-hot selects, so the unused pointer code reads zero and not an
  // undefined entry.
  function automatic logic [JOBS-1:0] one_hot(slot_t slot);
    logic [JOBS-1:0] select;
    for (int index = 0; index < JOBS; index++) begin
      select[index] = slot == slot_t'(index);
    end
    return select;
  endfunction

  // JOB QUEUE
  logic [JOBS-1:0] job_valid;
  acc_header_t job_header[JOBS];
  cell_t job_head_cell[JOBS];
  tile_cells_t job_cells[JOBS];
  class_t job_class[JOBS];
  logic [JOBS-1:0] job_opened;  // header beat in the output register
  logic [JOBS-1:0] job_started;  // start taken by the cell buffer
  logic [JOBS-1:0] job_read;  // last word arrived
  logic [JOBS-1:0] job_loaded;  // last beat in the output register
  logic [JOBS-1:0] job_finished;  // last beat accepted, or discard reported
  logic [JOBS-1:0] job_discard;
  logic [JOBS-1:0] job_queued;  // decided, header beat not loaded, not discarded
  slot_t oldest;
  logic [JOBS-1:0] oldest_select;  // one-hot copy of oldest
  logic [JOBS-1:0] push_select;  // one-hot slot of the next push
  logic [PLACE_COUNT_W-1:0] jobs_held;
  logic job_free;
  logic oldest_done;  // last beat loaded and every word read
  logic [JOBS-1:0] read_next;
  logic [JOBS-1:0] done_keep;
  logic done_next;
  logic reset_last;
  logic flush_view;
  logic [JOBS-1:0] discard_now;
  logic [JOBS-1:0] at_oldest;
  logic [JOBS-1:0] at_after;
  logic [JOBS-1:0] at_start;
  logic [JOBS-1:0] at_sink;
  logic [JOBS-1:0] at_load;
  logic [JOBS-1:0] at_out;
  logic [JOBS-1:0] at_discard;


  // ROLE SELECTS
  logic start_found;
  slot_t start_slot;
  logic sink_found;
  slot_t sink_slot;
  logic load_found;
  slot_t load_slot;
  logic discard_found;
  slot_t discard_slot;

  // WORD SINK
  logic [LEN_W-1:0] sink_length;  // payload length of the sink's job
  logic sink_first;
  logic [LEN_W-1:0] sink_left;
  logic [LEN_W-1:0] sink_bytes;
  logic sink_more;  // bytes left after the last word
  logic sink_keep;

  // EGRESS FIFO
  logic [STREAM_DATA_W-1:0] fifo_data[FIFO_DEPTH];
  logic [FIFO_ADDR_W-1:0] fifo_write_ptr;
  logic [FIFO_ADDR_W-1:0] fifo_read_ptr;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [FIFO_COUNT_W-1:0] words_in_flight;
  logic fifo_push;
  logic fifo_pop;

  // BEAT LOADER AND OUTPUT REGISTER
  logic load_header;
  acc_header_t load_header_word;
  logic [LEN_W-1:0] load_left;
  logic load_final;  // one beat or less left
  logic load_last;
  logic load_open;
  logic load_beat;
  logic out_valid;
  logic [STREAM_DATA_W-1:0] out_data;
  logic [STREAM_KEEP_W-1:0] out_keep;
  logic out_last;
  tag_id_t out_tag_id;
  tag_id_t discard_tag_id;
  slot_t out_slot;
  logic handshake;
  logic [STREAM_KEEP_W-1:0] last_keep;

  // QUEUE ORDER
  // Jobs take the slots in turn, from oldest up to push_select. Cell reads start and end in that
  // order, so start_slot and sink_slot are pointers that step on. Beats are loaded from the oldest
  // job, and from the next one once the oldest has its last beat loaded and every word read. The
  // oldest then leaves its slot in the cycle after its last handshake. A discarded job keeps its
  // slot until its cells are read and its discard is reported, but it leaves the queue at once.
  // Three slots take the tile being sent and two decided tiles, and the other two take what one
  // flush can discard.
  assign at_oldest = oldest_select;
  assign at_after = {oldest_select[JOBS-2:0], oldest_select[JOBS-1]};
  assign at_start = one_hot(start_slot);
  assign at_sink = one_hot(sink_slot);
  assign at_out = one_hot(out_slot);
  assign at_discard = one_hot(discard_slot);

  assign start_found = |(job_valid & ~job_started & at_start);
  assign sink_found = |(job_valid & job_started & ~job_read & at_sink);
  assign load_slot = oldest_done ? next_slot(oldest) : oldest;
  assign at_load = oldest_done ? at_after : at_oldest;
  assign load_found = |(job_valid & ~job_loaded & ~job_discard & ~job_finished & at_load);

  // A flush or a reset can mark any held job as discarded, so the reports take the first from the
  // oldest.
  always_comb begin
    discard_found = 1'b0;
    discard_slot  = oldest;
    for (int step = JOBS - 1; step >= 0; step--) begin
      automatic slot_t slot = oldest;
      for (int turn = 0; turn < step; turn++) begin
        slot = next_slot(slot);
      end
      if (|(job_valid & job_discard & ~job_finished & one_hot(slot))) begin
        discard_found = 1'b1;
        discard_slot  = slot;
      end
    end
  end

  assign job_free = |(job_valid & job_finished & job_read & at_oldest);

  // QUEUE AND FREE SLOTS
  always_comb begin
    jobs_held   = '0;
    jobs_queued = '0;
    for (int slot = 0; slot < JOBS; slot++) begin
      job_queued[slot] = job_valid[slot] && !job_opened[slot] && !job_discard[slot];
      jobs_held = jobs_held + PLACE_COUNT_W'(job_valid[slot]);
      jobs_queued = jobs_queued + 2'(job_queued[slot]);
    end
  end

  assign places_free = PLACE_COUNT_W'(JOBS) - jobs_held;

  // OLDEST DONE
  // The flag is registered from the next state of the job that will be oldest, so it rises in the
  // cycle the last beat enters the output register and the next header beat can follow with no
  // gap. The load decision enters only at the last gate to keep it short.
  assign read_next = job_read | ({JOBS{word_valid && sink_found && word_last}} & at_sink);
  assign done_keep = job_valid & read_next & ~job_discard & ~discard_now
      & (job_free ? at_after : at_oldest);
  assign done_next = |(done_keep & job_loaded) || (load_beat && load_last && |(done_keep & at_load));

  // JOB STORAGE
  // The push slot is kept one-hot because each slot enable fans out to the whole job.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < JOBS; slot++) begin
      if (push_valid && push_select[slot]) begin
        job_header[slot] <= push_header;
        job_head_cell[slot] <= push_head_cell;
        job_cells[slot] <= push_cells;
        job_class[slot] <= push_class;
      end
    end
  end

  // DISCARDS
  // A reset of the accelerator discards every tile not yet taken whole. From the cycle before a
  // flush starts no header beat is loaded, so a job whose header beat is not in the output register
  // by then is never presented and is discarded, while the tile in progress goes on.
  assign flush_view = flushing || flush_next;
  assign discard_now = ({JOBS{acc_reset}} & job_valid & ~job_finished)
      | ({JOBS{flush_view}} & job_valid & ~job_opened);

  // JOB STATE

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= '0;
      job_opened <= '0;
      job_started <= '0;
      job_read <= '0;
      job_loaded <= '0;
      job_finished <= '0;
      job_discard <= '0;
      oldest <= '0;
      oldest_select <= JOBS'(1);
      push_select <= JOBS'(1);
      start_slot <= '0;
      sink_slot <= '0;
      reset_last <= 1'b0;
      oldest_done <= 1'b0;
    end else begin
      reset_last <= acc_reset;
      oldest_done <= done_next;

      if (job_free) begin
        job_valid[oldest] <= 1'b0;
        oldest <= next_slot(oldest);
        oldest_select <= at_after;
      end

      if (load_beat && load_header) begin
        job_opened[load_slot] <= 1'b1;
      end
      if (start_valid && start_ready) begin
        job_started[start_slot] <= 1'b1;
        start_slot <= next_slot(start_slot);
      end
      if (word_valid && sink_found && word_last) begin
        job_read[sink_slot] <= 1'b1;
        sink_slot <= next_slot(sink_slot);
      end
      if (load_beat && load_last) begin
        job_loaded[load_slot] <= 1'b1;
      end
      if (handshake && out_last) begin
        job_finished[out_slot] <= 1'b1;
      end
      if (discard_found && !discard_valid) begin
        job_finished[discard_slot] <= 1'b1;
      end

      job_discard <= job_discard | discard_now;

      if (push_valid) begin
        push_select <= {push_select[JOBS-2:0], push_select[JOBS-1]};
      end
      for (int slot = 0; slot < JOBS; slot++) begin
        if (push_valid && push_select[slot]) begin
          job_valid[slot] <= 1'b1;
          job_opened[slot] <= 1'b0;
          job_started[slot] <= 1'b0;
          job_read[slot] <= 1'b0;
          job_loaded[slot] <= 1'b0;
          job_finished[slot] <= 1'b0;
          // A push lands one cycle after its commit, so a reset in the commit
          // cycle also discards it.
          job_discard[slot] <= acc_reset || reset_last || flush_view;
        end
      end
    end
  end

  // CELL READ START
  assign start_valid = start_found;
  // SLOT READS
  always_comb begin
    start_head_cell = '0;
    start_cells = '0;
    start_class = '0;
    sink_length = '0;
    load_header_word = '0;
    out_tag_id = '0;
    discard_tag_id = '0;
    for (int slot = 0; slot < JOBS; slot++) begin
      if (at_start[slot]) begin
        start_head_cell = job_head_cell[slot];
        start_cells = job_cells[slot];
        start_class = job_class[slot];
      end
      if (at_sink[slot]) begin
        sink_length = job_header[slot].payload_len;
      end
      if (at_load[slot]) begin
        load_header_word = job_header[slot];
      end
      if (at_out[slot]) begin
        out_tag_id = job_header[slot].tag_id;
      end
      if (at_discard[slot]) begin
        discard_tag_id = job_header[slot].tag_id;
      end
    end
  end

  // WORD SINK
  // Words past the payload and words of a discarded tile are dropped. Past the first word the keep
  // decision reads a flag kept beside the length, because the write enable fans out to every FIFO
  // word.
  assign sink_bytes = sink_first ? sink_length : sink_left;
  assign sink_keep = sink_first ? sink_length != '0 : sink_more;
  assign fifo_push = word_valid && sink_found && sink_keep && !(|(job_discard & at_sink))
      && !acc_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sink_first <= 1'b1;
      sink_left  <= '0;
      sink_more  <= 1'b0;
    end else if (word_valid) begin
      sink_first <= word_last;
      sink_left  <= (sink_bytes <= LEN_W'(BEAT_BYTES)) ? '0 : sink_bytes - LEN_W'(BEAT_BYTES);
      sink_more  <= sink_bytes > LEN_W'(BEAT_BYTES);
    end
  end

  // EGRESS FIFO
  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_data[fifo_write_ptr] <= word_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_write_ptr <= '0;
      fifo_read_ptr <= '0;
      fifo_count <= '0;
      words_in_flight <= '0;
    end else begin
      words_in_flight <= words_in_flight + (cell_issue ? FIFO_COUNT_W'(WORDS_PER_CELL) : '0)
          - FIFO_COUNT_W'(word_valid);
      if (acc_reset) begin
        fifo_write_ptr <= '0;
        fifo_read_ptr <= '0;
        fifo_count <= '0;
      end else begin
        if (fifo_push) begin
          fifo_write_ptr <= fifo_write_ptr + FIFO_ADDR_W'(1);
        end
        if (fifo_pop) begin
          fifo_read_ptr <= fifo_read_ptr + FIFO_ADDR_W'(1);
        end
        fifo_count <= fifo_count + FIFO_COUNT_W'(fifo_push) - FIFO_COUNT_W'(fifo_pop);
      end
    end
  end

  assign room = ({1'b0, fifo_count} + {1'b0, words_in_flight})
      <= (FIFO_COUNT_W + 1)'(FIFO_DEPTH - WORDS_PER_CELL);

  // BEAT LOADER
  // The last beat waits while the previous sent report is pending, so that
  // one report register is enough.
  assign handshake = tvalid && tready;
  assign load_open = (!out_valid || handshake) && !acc_reset && load_found;
  assign load_last = !load_header && load_final;
  assign load_beat = load_open && (load_header ? !flush_view
      : (fifo_count != '0 && !(load_last && sent_valid)));
  assign fifo_pop = load_beat && !load_header;

  always_comb begin
    last_keep = '1;
    if (load_left[3:0] != '0) begin
      last_keep = STREAM_KEEP_W'((17'd1 << load_left[3:0]) - 17'd1);
    end
  end

  // The last-beat flag is kept beside the count so that the load decision does not wait on a
  // compare of the count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_header <= 1'b1;
      load_left   <= '0;
      load_final  <= 1'b1;
    end else if (acc_reset) begin
      load_header <= 1'b1;
    end else if (load_beat) begin
      if (load_header) begin
        load_header <= 1'b0;
        load_left   <= load_header_word.payload_len;
        load_final  <= load_header_word.payload_len <= LEN_W'(BEAT_BYTES);
      end else if (load_last) begin
        load_header <= 1'b1;
      end else begin
        load_left  <= load_left - LEN_W'(BEAT_BYTES);
        load_final <= load_left <= LEN_W'(2 * BEAT_BYTES);
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (acc_reset) begin
      out_valid <= 1'b0;
    end else if (load_beat) begin
      out_valid <= 1'b1;
    end else if (handshake) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_beat) begin
      out_slot <= load_slot;
      if (load_header) begin
        out_data <= STREAM_DATA_W'(load_header_word);
        out_keep <= '1;
        out_last <= 1'b0;
      end else begin
        out_data <= fifo_data[fifo_read_ptr];
        out_keep <= load_last ? last_keep : '1;
        out_last <= load_last;
      end
    end
  end

  // Valid falls in the cycle the reset input rises, which puts that input
  // on a path straight to the output.
  assign tvalid = out_valid && !acc_reset;
  assign tdata  = out_data;
  assign tkeep  = out_keep;
  assign tlast  = out_last;

  // REPORTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid <= 1'b0;
      discard_valid <= 1'b0;
    end else begin
      if (handshake && out_last) begin
        sent_valid <= 1'b1;
      end else if (sent_ready) begin
        sent_valid <= 1'b0;
      end
      if (discard_found && !discard_valid) begin
        discard_valid <= 1'b1;
      end else if (discard_ready) begin
        discard_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handshake && out_last) begin
      sent_tag <= out_tag_id.tag;
      sent_gen <= out_tag_id.gen;
    end
    if (discard_found && !discard_valid) begin
      discard_tag <= discard_tag_id.tag;
      discard_gen <= discard_tag_id.gen;
    end
  end

endmodule
