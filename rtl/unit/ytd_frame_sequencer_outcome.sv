// Result frame checks, tile outcomes and the tile bitmaps of the frame sequencer.
module ytd_frame_sequencer_outcome
  import ytd_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(CONTEXTS_PER_STREAM),
    localparam int unsigned SEQ_HIGH_W = FRAME_SEQ_W - SLOT_W,
    localparam int unsigned BITMAP_WORD_W = 32,
    localparam int unsigned WORDS_PER_FRAME = TILES_PER_FRAME / BITMAP_WORD_W,
    localparam int unsigned BITMAP_ADDR_W = $clog2(NUM_CONTEXTS * WORDS_PER_FRAME)
) (
    input logic clk,
    input logic rst_n,

    // FRAME CHECK
    input  logic       check_valid,
    output logic       check_ready,
    input  stream_t    check_stream,
    input  frame_seq_t check_seq,
    output logic       check_resp_valid,
    output logic       check_resp_ok,
    output context_t   check_resp_context,

    // TILE OUTCOME
    input  logic      done_valid,
    output logic      done_ready,
    input  context_t  done_context,
    input  tile_idx_t done_tile_index,
    input  logic      done_written,

    // CONTEXT STATE AND THE PENDING OPEN
    input logic    [       NUM_CONTEXTS-1:0]                   ctx_open,
    input logic    [       NUM_CONTEXTS-1:0][  SEQ_HIGH_W-1:0] ctx_seq_high,
    input logic    [       NUM_CONTEXTS-1:0][TILE_COUNT_W-1:0] ctx_expected,
    input logic    [       NUM_CONTEXTS-1:0][TILE_COUNT_W-1:0] ctx_written,
    input logic                                                opening,
    input stream_t                                             opening_stream,
    input logic    [CONTEXTS_PER_STREAM-1:0]                   opening_mask,
    input logic    [CONTEXTS_PER_STREAM-1:0][  SEQ_HIGH_W-1:0] opening_seq_high,
    input logic    [       NUM_CONTEXTS-1:0]                   ctx_opening,

    // COUNT UPDATES
    output logic [NUM_CONTEXTS-1:0] check_counted,  // accepted check, counted in this cycle
    output logic [NUM_CONTEXTS-1:0] d1_here,
    output logic                    d2_valid,
    output logic                    d2_full,
    output logic [NUM_CONTEXTS-1:0] d2_here,

    // BITMAP WRITES AND WORD FLAGS, for the record engine
    output logic                                          ram_write,
    output logic [BITMAP_ADDR_W-1:0]                      ram_write_addr,
    output logic [BITMAP_WORD_W-1:0]                      ram_write_data,
    output logic [ NUM_CONTEXTS-1:0][WORDS_PER_FRAME-1:0] word_valid       // written since open
);

  localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_FRAME);
  localparam int unsigned BIT_IDX_W = $clog2(BITMAP_WORD_W);
  localparam int unsigned BITMAP_DEPTH = NUM_CONTEXTS * WORDS_PER_FRAME;

  typedef logic [BITMAP_WORD_W-1:0] bitmap_word_t;

  // RESULT FRAME CHECK
  context_t c_context;
  logic [NUM_CONTEXTS-1:0] c_here;  // check of an open context and its frame, one-hot
  logic [SEQ_HIGH_W-1:0] c_seq_high;
  logic [CONTEXTS_PER_STREAM-1:0] c_opening_same;  // check of the frame that the open gives a slot

  assign check_ready = 1'b1;
  assign c_context   = {check_stream, check_seq[SLOT_W-1:0]};
  assign c_seq_high  = check_seq[FRAME_SEQ_W-1:SLOT_W];

  for (genvar slot = 0; slot < CONTEXTS_PER_STREAM; slot++) begin : g_opening_same
    assign c_opening_same[slot] = opening_seq_high[slot] == c_seq_high;
  end

  // Each context compares its own sequence number, because a read through the context mux
  // comes too late for the count of writes in flight. A context whose open is being written
  // takes the check as open.
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_check
    assign c_here[c] = check_valid && c_context == context_t'(c) && (
        (ctx_open[c] && ctx_seq_high[c] == c_seq_high)
        || (ctx_opening[c] && c_opening_same[c%CONTEXTS_PER_STREAM]));
  end

  // An accepted check is counted into the writes in flight in the cycle of its answer, one
  // cycle after the check, because the frame comes late from the writer's descriptor RAM. Until
  // then its context is kept from a record by check_counted. The answer is the OR of the
  // registered one-hot check, formed after the register for the same reason.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_resp_valid <= 1'b0;
      check_resp_context <= '0;
      check_counted <= '0;
    end else begin
      check_resp_valid <= check_valid;
      check_resp_context <= c_context;
      check_counted <= c_here;
    end
  end

  assign check_resp_ok = check_counted != '0;

  // BITMAP RAM
  logic                             ram_read;
  logic         [BITMAP_ADDR_W-1:0] ram_read_addr;
  bitmap_word_t                     ram_read_data;

  ytd_ram_1r1w #(
      .DEPTH(BITMAP_DEPTH),
      .WIDTH(BITMAP_WORD_W)
  ) u_bitmap (
      .clk       (clk),
      .write     (ram_write),
      .write_addr(ram_write_addr),
      .write_data(ram_write_data),
      .read      (ram_read),
      .read_addr (ram_read_addr),
      .read_data (ram_read_data)
  );

  // TILE OUTCOME, READ STAGE
  logic                        done_fire;
  logic                        d1_valid;
  context_t                    d1_context;
  logic     [  WORD_IDX_W-1:0] d1_word;
  logic     [   BIT_IDX_W-1:0] d1_bit;
  logic                        d1_written;
  logic                        d1_word_valid;
  logic                        d1_forward;
  logic     [  WORD_IDX_W-1:0] done_word;
  logic                        done_open;
  logic     [TILE_COUNT_W-1:0] d1_written_count;  // of the context, as read with the outcome
  logic     [TILE_COUNT_W-1:0] d1_expected;
  logic                        d1_behind;  // tile of the context counted at the end of the read
  logic                        d1_reopened;

  assign done_ready = 1'b1;
  assign done_fire = done_valid;
  assign done_word = done_tile_index[TILE_IDX_W-1:BIT_IDX_W];
  assign ram_read = done_fire;
  assign ram_read_addr = {done_context, done_word};

  // The word valid bit, the forward match and the context's counts are looked up a cycle early.
  // An open in this cycle clears the valid bit, a bitmap write in this cycle is taken over by the
  // forward path, and a tile counted in this cycle is added to the written count read.
  assign done_open = opening && opening_stream == done_context[CONTEXT_W-1:SLOT_W] &&
      opening_mask[done_context[SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d1_context <= '0;
      d1_word <= '0;
      d1_bit <= '0;
      d1_written <= 1'b0;
      d1_word_valid <= 1'b0;
      d1_written_count <= '0;
      d1_expected <= '0;
      d1_behind <= 1'b0;
      d1_reopened <= 1'b0;
      d1_here <= '0;
    end else begin
      d1_valid <= done_fire;
      d1_context <= done_context;
      d1_word <= done_word;
      d1_bit <= done_tile_index[BIT_IDX_W-1:0];
      d1_written <= done_written;
      d1_word_valid <= word_valid[done_context][done_word] && !done_open;
      d1_written_count <= ctx_written[done_context];
      d1_expected <= ctx_expected[done_context];
      d1_behind <= d2_valid && d2_here[done_context];
      d1_reopened <= done_open;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        d1_here[c] <= done_fire && done_context == context_t'(c);
      end
    end
  end

  // TILE OUTCOME, MODIFY AND WRITE STAGE
  bitmap_word_t                     forward_data;
  logic         [BITMAP_ADDR_W-1:0] d1_addr;
  bitmap_word_t                     d1_old_word;
  bitmap_word_t                     d1_mask;
  logic                             d1_set;
  logic                             d1_open;
  logic                             d1_counted;  // previous tile of this context not yet counted
  logic         [ TILE_COUNT_W-1:0] d1_count_step;

  assign d1_addr = {d1_context, d1_word};
  assign d1_open = opening && opening_stream == d1_context[CONTEXT_W-1:SLOT_W] &&
      opening_mask[d1_context[SLOT_W-1:0]];
  assign d1_mask = bitmap_word_t'(1) << d1_bit;
  assign d1_counted = d2_valid && ((d2_here & d1_here) != '0);
  assign d1_count_step = TILE_COUNT_W'(1) + TILE_COUNT_W'(d1_behind) + TILE_COUNT_W'(d1_counted);

  // The RAM returns the old word when the previous cycle wrote the same address
  always_comb begin
    if (d1_forward) begin
      d1_old_word = forward_data;
    end else if (d1_word_valid) begin
      d1_old_word = ram_read_data;
    end else begin
      d1_old_word = '0;
    end
  end

  assign d1_set = d1_valid && d1_written && ((d1_old_word & d1_mask) == '0);
  assign ram_write = d1_set;
  assign ram_write_addr = d1_addr;
  assign ram_write_data = d1_old_word | d1_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_forward <= 1'b0;
      forward_data <= '0;
      d2_valid <= 1'b0;
      d2_full <= 1'b0;
      d2_here <= '0;
    end else begin
      d1_forward <= d1_set && d1_addr == {done_context, done_word};
      forward_data <= ram_write_data;
      d2_valid <= d1_set;
      d2_full <= d1_written_count + d1_count_step == d1_expected && !d1_open && !d1_reopened;
      d2_here <= d1_here;
    end
  end

  // BITMAP WORD VALID FLAGS
  // A written tile marks its word without waiting for the bit test on the RAM data, because a
  // bit that is already set means that the word was written since the open.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (ctx_opening[c]) begin
          word_valid[c] <= '0;
        end
        if (d1_here[c] && d1_written) begin
          word_valid[c][d1_word] <= 1'b1;
        end
      end
    end
  end

endmodule
