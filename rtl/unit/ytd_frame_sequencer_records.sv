// Completion records of the frame sequencer, read from their own copy of the tile bitmaps.
module ytd_frame_sequencer_records
  import ytd_pkg::*;
#(
    localparam int unsigned BITMAP_WORD_W = 32,
    localparam int unsigned WORDS_PER_FRAME = TILES_PER_FRAME / BITMAP_WORD_W,
    localparam int unsigned BITMAP_ADDR_W = $clog2(NUM_CONTEXTS * WORDS_PER_FRAME),
    parameter int unsigned RECORD_FIFO_DEPTH = 16,
    localparam int unsigned RECORD_FIFO_W = $clog2(RECORD_FIFO_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // STREAM AND CONTEXT STATE
    input stream_cfg_t [NUM_STREAMS-1:0] stream_cfg,
    input frame_t [NUM_STREAMS-1:0] record_frame,
    input frame_t [NUM_STREAMS-1:0] next_frame,
    input logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] ring_issue,
    input logic [NUM_CONTEXTS-1:0] ctx_quiet,  // closing with no write in flight
    input logic [NUM_CONTEXTS-1:0][TILE_COUNT_W-1:0] ctx_expected,
    input logic [NUM_CONTEXTS-1:0][TILE_COUNT_W-1:0] ctx_written,
    input close_reason_e [NUM_CONTEXTS-1:0] ctx_reason,
    input time_t [NUM_CONTEXTS-1:0] ctx_close_time,
    input logic [NUM_CONTEXTS-1:0][WORDS_PER_FRAME-1:0] word_valid,

    // BITMAP WRITES, copied from the tile outcome path
    input logic                     bitmap_write,
    input logic [BITMAP_ADDR_W-1:0] bitmap_write_addr,
    input logic [BITMAP_WORD_W-1:0] bitmap_write_data,

    // RECORD START
    output logic     rec_start,
    output stream_t  rec_stream,
    output context_t rec_context,

    // RECORD WRITE AND ITS B
    output logic                                        record_valid,
    input  logic                                        record_ready,
    output addr_t                                       record_addr,
    output logic     [RECORD_BEATS-1:0][AXI_DATA_W-1:0] record_data,
    input  logic                                        record_done,
    output context_t                                    done_context,

    output logic [NUM_STREAMS-1:0] record_stall
);

  localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM);
  localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_FRAME);
  localparam int unsigned BIT_IDX_W = $clog2(BITMAP_WORD_W);
  localparam int unsigned COPY_BANKS = 4;
  localparam int unsigned BANK_W = $clog2(COPY_BANKS);
  localparam int unsigned READ_STEPS = WORDS_PER_FRAME / COPY_BANKS;
  localparam int unsigned STEP_W = $clog2(READ_STEPS);
  localparam int unsigned BANK_DEPTH = NUM_CONTEXTS * READ_STEPS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned ADDR_LOW_W = AXI_ADDR_W / 2;

  typedef enum logic [1:0] {
    REC_IDLE = 2'd0,
    REC_READ = 2'd1,
    REC_SEND = 2'd2
  } record_state_e;

  typedef logic [BITMAP_WORD_W-1:0] bitmap_word_t;
  typedef logic [TILE_COUNT_W-1:0] tile_count_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  typedef struct packed {
    logic [127:0]      zero;        // 255:128
    time_t             close_time;  // 127:96
    logic [20:0]       spare_75;    // 95:75
    tile_count_t       expected;    // 74:64
    logic [4:0]        spare_59;    // 63:59
    tile_count_t       missing;     // 58:48
    logic [4:0]        spare_43;    // 47:43
    tile_count_t       written;     // 42:32
    logic [6:0]        spare_25;    // 31:25
    close_reason_e     reason;      // 24
    logic [SLOT_W-1:0] buffer;      // 23:22
    logic              spare_21;    // 21
    stream_t           stream;      // 20:16
    frame_t            frame;       // 15:0
  } record_header_t;

  // RECORD CANDIDATES
  logic [NUM_STREAMS-1:0] record_waiting;
  logic [NUM_STREAMS-1:0] record_room;
  logic [NUM_STREAMS-1:0] record_ready_stream;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      automatic context_t  candidate = {stream_t'(s), record_frame[s][SLOT_W-1:0]};
      automatic ring_idx_t used = ring_issue[s] - stream_cfg[s].ring_read;
      record_waiting[s] = record_frame[s] != next_frame[s] && ctx_quiet[candidate];
      record_room[s] = {1'b0, used} < (17'(1) << stream_cfg[s].ring_log2);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_ready_stream <= '0;
      record_stall <= '0;
    end else begin
      record_ready_stream <= record_waiting & record_room;
      record_stall <= record_waiting & ~record_room;
    end
  end

  // PICK AND FETCH
  // A record is fetched in three steps, each ending in a register: a stream is picked by round
  // robin, the four contexts of that stream are read through a 32-way select, and the slot of
  // the stream's oldest unrecorded frame is taken from those four.
  typedef struct packed {
    time_t         close_time;
    tile_count_t   expected;
    tile_count_t   written;
    close_reason_e reason;
  } slot_fields_t;

  record_state_e                            rec_state;
  logic           [        NUM_STREAMS-1:0] rec_above_last;  // streams after the last start
  logic                                     rec_choice_valid;
  stream_t                                  rec_choice;
  logic                                     rec_pick_valid;
  stream_t                                  rec_pick;
  logic                                     rec_slots_valid;
  slot_fields_t   [CONTEXTS_PER_STREAM-1:0] rec_slots;
  stream_t                                  rec_slots_stream;
  frame_t                                   rec_slots_frame;
  logic                                     rec_started;
  logic                                     rec_fetch_valid;
  record_header_t                           rec_fetch_header;
  addr_t                                    rec_fetch_base;
  ring_idx_t                                rec_fetch_slot;
  ring_idx_t                                rec_slot_mask;

  // Lowest stream of a set and whether the set has one, by a tree of pairs
  function automatic logic [STREAM_W:0] lowest_stream(logic [NUM_STREAMS-1:0] streams);
    logic    [NUM_STREAMS-1:0] found;
    stream_t [NUM_STREAMS-1:0] lowest;

    for (int s = 0; s < NUM_STREAMS; s++) begin
      found[s]  = streams[s];
      lowest[s] = stream_t'(s);
    end
    for (int span = 1; span < NUM_STREAMS; span = span * 2) begin
      for (int s = 0; s + span < NUM_STREAMS; s = s + 2 * span) begin
        if (!found[s]) begin
          lowest[s] = lowest[s+span];
        end
        found[s] = found[s] || found[s+span];
      end
    end
    return {found[0], lowest[0]};
  endfunction

  // round robin after the stream started last
  logic [STREAM_W:0] rec_after_last;
  logic [STREAM_W:0] rec_any;

  assign rec_after_last = lowest_stream(record_ready_stream & rec_above_last);
  assign rec_any = lowest_stream(record_ready_stream);
  assign rec_choice = rec_after_last[STREAM_W] ? rec_after_last[STREAM_W-1:0]
                                               : rec_any[STREAM_W-1:0];

  assign rec_choice_valid = rec_any[STREAM_W];

  // The next record is picked and fetched while the previous one is read or sent. The ready
  // flags are a cycle old, so no pick is made in the cycle after a start, when the stream just
  // started still looks ready. A fetched context keeps its fields because it is closing with no
  // write in flight or counted, and only a record start takes it out of that state.
  assign rec_start = rec_state == REC_IDLE && rec_fetch_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_above_last <= ~NUM_STREAMS'(1);
      rec_pick_valid <= 1'b0;
      rec_pick <= '0;
      rec_slots_valid <= 1'b0;
      rec_started <= 1'b0;
      rec_fetch_valid <= 1'b0;
    end else begin
      if (rec_start) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          rec_above_last[s] <= stream_t'(s) > rec_stream;
        end
      end
      rec_pick_valid <= rec_choice_valid && !rec_pick_valid && !rec_slots_valid &&
          !rec_fetch_valid && !rec_started;
      rec_pick <= rec_choice;
      rec_slots_valid <= rec_pick_valid;
      rec_started <= rec_start;
      rec_fetch_valid <= rec_slots_valid || (rec_fetch_valid && !rec_start);
    end
  end

  assign rec_slot_mask = ring_idx_t'((17'(1) << stream_cfg[rec_pick].ring_log2) - 1'b1);

  // stream step
  always_ff @(posedge clk) begin
    if (rec_pick_valid) begin
      for (int slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin
        rec_slots[slot] <= '{
            close_time: ctx_close_time[{rec_pick, SLOT_W'(slot)}],
            expected: ctx_expected[{rec_pick, SLOT_W'(slot)}],
            written: ctx_written[{rec_pick, SLOT_W'(slot)}],
            reason: ctx_reason[{rec_pick, SLOT_W'(slot)}]
        };
      end
      rec_slots_stream <= rec_pick;
      rec_slots_frame  <= record_frame[rec_pick];
      rec_fetch_base   <= stream_cfg[rec_pick].ring_base;
      rec_fetch_slot   <= ring_issue[rec_pick] & rec_slot_mask;
    end
  end

  // slot step
  always_ff @(posedge clk) begin
    if (rec_slots_valid) begin
      rec_stream <= rec_slots_stream;
      rec_context <= {rec_slots_stream, rec_slots_frame[SLOT_W-1:0]};
      rec_fetch_header <= '{
          close_time: rec_slots[rec_slots_frame[SLOT_W-1:0]].close_time,
          expected: rec_slots[rec_slots_frame[SLOT_W-1:0]].expected,
          written: rec_slots[rec_slots_frame[SLOT_W-1:0]].written,
          reason: rec_slots[rec_slots_frame[SLOT_W-1:0]].reason,
          buffer: rec_slots_frame[SLOT_W-1:0],
          stream: rec_slots_stream,
          frame: rec_slots_frame,
          default: '0
      };
    end
  end

  // BITMAP COPY
  // Every bitmap write also goes to four banks split by the low bits of the word index, so a
  // record reads four words a cycle on ports that no tile outcome uses.
  logic         [ COPY_BANKS-1:0] copy_write;
  logic         [BANK_ADDR_W-1:0] copy_write_addr;
  logic                           rec_read_fire;
  logic         [BANK_ADDR_W-1:0] copy_read_addr;
  bitmap_word_t [ COPY_BANKS-1:0] copy_read_data;
  context_t                       rec_read_context;
  logic         [       STEP_W:0] rec_issued;

  assign copy_write_addr = bitmap_write_addr[BITMAP_ADDR_W-1:BANK_W];
  assign copy_read_addr  = {rec_read_context, rec_issued[STEP_W-1:0]};

  for (genvar bank = 0; bank < COPY_BANKS; bank++) begin : g_copy
    assign copy_write[bank] = bitmap_write && bitmap_write_addr[BANK_W-1:0] == BANK_W'(bank);

    ytd_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(BITMAP_WORD_W)
    ) u_copy (
        .clk       (clk),
        .write     (copy_write[bank]),
        .write_addr(copy_write_addr),
        .write_data(bitmap_write_data),
        .read      (rec_read_fire),
        .read_addr (copy_read_addr),
        .read_data (copy_read_data[bank])
    );
  end

  // RECORD ENGINE
  logic                                                    rec_take;
  logic                                                    rec_fifo_full;
  logic           [    RECORD_FIFO_W:0]                    rec_fifo_count;
  logic           [           STEP_W:0]                    rec_received;
  logic                                                    rec_data_valid;
  logic           [         STEP_W-1:0]                    rec_data_step;
  logic           [WORDS_PER_FRAME-1:0]                    rec_word_valid;
  logic           [WORDS_PER_FRAME-1:0][BITMAP_WORD_W-1:0] rec_missing;
  record_header_t                                          rec_header;
  addr_t                                                   rec_base;
  addr_t                                                   rec_offset;
  addr_t                                                   rec_addr;
  logic           [       ADDR_LOW_W:0]                    rec_addr_low;  // with its carry
  tile_count_t                                             rec_expected;
  bitmap_word_t   [     COPY_BANKS-1:0]                    rec_expect_mask;
  bitmap_word_t   [     COPY_BANKS-1:0]                    rec_word;

  assign rec_read_fire = rec_state == REC_READ && rec_issued != (STEP_W + 1)'(READ_STEPS);
  assign rec_fifo_full = rec_fifo_count == (RECORD_FIFO_W + 1)'(RECORD_FIFO_DEPTH);
  assign rec_take = record_valid && record_ready;

  // missing = expected and not written
  always_comb begin
    for (int bank = 0; bank < COPY_BANKS; bank++) begin
      automatic logic [WORD_IDX_W:0] word = {1'b0, rec_data_step, BANK_W'(bank)};
      if (word < rec_expected[TILE_COUNT_W-1:BIT_IDX_W]) begin
        rec_expect_mask[bank] = '1;
      end else if (word == rec_expected[TILE_COUNT_W-1:BIT_IDX_W]) begin
        rec_expect_mask[bank] = (bitmap_word_t'(1) << rec_expected[BIT_IDX_W-1:0]) - 1'b1;
      end else begin
        rec_expect_mask[bank] = '0;
      end
      rec_word[bank] = rec_word_valid[{rec_data_step, BANK_W'(bank)}] ? copy_read_data[bank] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_state <= REC_IDLE;
      rec_read_context <= '0;
      rec_issued <= '0;
      rec_received <= '0;
      rec_data_valid <= 1'b0;
      rec_data_step <= '0;
      rec_word_valid <= '0;
      rec_missing <= '0;
      rec_header <= '0;
      rec_base <= '0;
      rec_offset <= '0;
      rec_addr <= '0;
      rec_addr_low <= '0;
      rec_expected <= '0;
      record_valid <= 1'b0;
    end else begin
      rec_data_valid <= rec_read_fire;
      rec_data_step <= rec_issued[STEP_W-1:0];

      // The address is added in two halves over two cycles, which the bitmap reads cover
      rec_addr_low   <= (ADDR_LOW_W + 1)'(rec_base[ADDR_LOW_W-1:0])
          + (ADDR_LOW_W + 1)'(rec_offset[ADDR_LOW_W-1:0]);
      rec_addr <= {
        rec_base[AXI_ADDR_W-1:ADDR_LOW_W] + rec_offset[AXI_ADDR_W-1:ADDR_LOW_W]
            + (AXI_ADDR_W - ADDR_LOW_W)'(rec_addr_low[ADDR_LOW_W]),
        rec_addr_low[ADDR_LOW_W-1:0]
      };

      if (rec_data_valid) begin
        for (int bank = 0; bank < COPY_BANKS; bank++) begin
          rec_missing[{rec_data_step, BANK_W'(bank)}] <= ~rec_word[bank] & rec_expect_mask[bank];
        end
        rec_received <= rec_received + 1'b1;
      end

      unique case (rec_state)
        REC_IDLE: begin
          if (rec_start) begin
            rec_state <= REC_READ;
            rec_read_context <= rec_context;
            rec_issued <= '0;
            rec_received <= '0;
            rec_word_valid <= word_valid[rec_context];
            rec_expected <= rec_fetch_header.expected;
            rec_base <= rec_fetch_base;
            rec_offset <= {(AXI_ADDR_W - RING_IDX_W)'(0), rec_fetch_slot} << RECORD_SHIFT;
            rec_header <= rec_fetch_header;
            rec_header.missing <= rec_fetch_header.expected - rec_fetch_header.written;
          end
        end
        REC_READ: begin
          if (rec_read_fire) begin
            rec_issued <= rec_issued + 1'b1;
          end
          if (rec_received == (STEP_W + 1)'(READ_STEPS) && !rec_fifo_full) begin
            rec_state <= REC_SEND;
            record_valid <= 1'b1;
          end
        end
        REC_SEND: begin
          if (rec_take) begin
            rec_state <= REC_IDLE;
            record_valid <= 1'b0;
          end
        end
        default: rec_state <= REC_IDLE;
      endcase
    end
  end

  assign record_addr = rec_addr;
  assign record_data[0] = rec_header;
  for (genvar beat = 1; beat < RECORD_BEATS; beat++) begin : g_record_beat
    assign record_data[beat] =
        rec_missing[(beat-1)*(AXI_DATA_W/BITMAP_WORD_W)+:(AXI_DATA_W/BITMAP_WORD_W)];
  end

  // OUTSTANDING RECORDS
  context_t [RECORD_FIFO_DEPTH-1:0] rec_fifo;
  logic     [    RECORD_FIFO_W-1:0] rec_fifo_head;
  logic     [    RECORD_FIFO_W-1:0] rec_fifo_tail;

  assign done_context = rec_fifo[rec_fifo_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_fifo <= '0;
      rec_fifo_head <= '0;
      rec_fifo_tail <= '0;
      rec_fifo_count <= '0;
    end else begin
      if (rec_take) begin
        rec_fifo[rec_fifo_tail] <= rec_read_context;
        rec_fifo_tail <= rec_fifo_tail + 1'b1;
      end
      if (record_done) begin
        rec_fifo_head <= rec_fifo_head + 1'b1;
      end
      // The writer's ready arrives late, so it selects between counts added ahead
      if (rec_take && !record_done) begin
        rec_fifo_count <= rec_fifo_count + 1'b1;
      end else if (record_done && !rec_take) begin
        rec_fifo_count <= rec_fifo_count - 1'b1;
      end
    end
  end

endmodule
