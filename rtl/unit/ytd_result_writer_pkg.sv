// Internal sizes and formats of the result writer.
package ytd_result_writer_pkg;
  import ytd_pkg::*;

  // SIZES
  localparam int unsigned IN_BYTES = STREAM_KEEP_W;
  localparam int unsigned OUT_BYTES = AXI_STRB_W;
  localparam int unsigned LANE_W = $clog2(OUT_BYTES);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BUFFER_BEATS = 32;  // two full bursts per port
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_BEATS);
  localparam int unsigned BUFFER_COUNT_W = BUFFER_ADDR_W + 1;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned PACKET_ID_W = $clog2(
      QUEUE_DEPTH
  ) + 1;  // unique over the packets in a queue
  localparam int unsigned NUM_PACKET_IDS = 2 ** PACKET_ID_W;
  localparam int unsigned WRITE_QUEUE_DEPTH = 16;
  localparam int unsigned TABLE_DEPTH = 2 * AXI_OUTSTANDING;  // bursts plus tile end tokens
  localparam int unsigned TOKEN_DEPTH = 32;
  localparam int unsigned BURST_COUNT_W = $clog2(AXI_OUTSTANDING) + 1;
  localparam int unsigned NUM_SOURCES = NUM_ACCS + 1;  // eight ports and the records
  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);
  localparam int unsigned RECORD_SOURCE = NUM_ACCS;

  // WIDTHS
  localparam int unsigned PIXEL_W = DIM_W + 2;  // halo_left + core_width + halo_right
  localparam int unsigned ROW_BYTE_W = PIXEL_W + BPP_W;
  localparam int unsigned ROW_BEAT_W = ROW_BYTE_W - 3;
  localparam int unsigned ROW_COUNT_W = PIXEL_W;
  localparam int unsigned GRID_PIXEL_W = GRID_W + DIM_W;
  localparam int unsigned BEAT_LEN_W = $clog2(AXI_MAX_BEATS);

  // ADMISSION OUTCOMES for a port
  typedef enum logic [1:0] {
    DECIDE_START = 2'd0,
    DECIDE_STALE = 2'd1,
    DECIDE_LATE  = 2'd2
  } decide_e;

  // PORT STATES of a row engine
  typedef enum logic [2:0] {
    PORT_IDLE,
    PORT_CHECK,
    PORT_ROWS,
    PORT_FINAL,
    PORT_TOKEN,
    PORT_DISCARD
  } port_state_e;

  // DESCRIPTOR COPY, written at grant and read at result admission
  typedef struct packed {
    stream_t stream;
    frame_seq_t frame_seq;  // its low bits pick the frame buffer, as the frame number's would
    level_t level;
    logic [GRID_W-1:0] tile_x;
    logic [GRID_W-1:0] tile_y;
    logic [HALO_W-1:0] halo_left;
    logic [HALO_W-1:0] halo_right;
    logic [HALO_W-1:0] halo_top;
    logic [HALO_W-1:0] halo_bottom;
    logic [DIM_W-1:0] core_width;
    logic [DIM_W-1:0] core_height;
    tile_idx_t tile_index;
  } tile_desc_t;

  // TILE GEOMETRY, loaded into a row engine at admission
  typedef struct packed {
    addr_t row_origin;  // destination of row byte 0 of the first core row
    logic [STRIDE_W-1:0] stride;
    logic [ROW_BYTE_W-1:0] core_start;  // first core byte of a row
    logic [ROW_BYTE_W-1:0] core_end;  // first right halo byte of a row
    logic [ROW_BEAT_W-1:0] row_beats;
    logic [ROW_COUNT_W-1:0] rows;
    logic [ROW_COUNT_W-1:0] core_row_start;
    logic [ROW_COUNT_W-1:0] core_row_end;
  } tile_geom_t;

  // TILE OUTCOME carried by an end token
  typedef struct packed {
    tag_id_t tag_id;
    context_t context_id;
    tile_idx_t tile_index;
    logic send_end;  // result.end to the tracker
    logic send_done;  // frame.done to the sequencer
    logic written;
  } tile_end_t;

  // PORT QUEUE ENTRY, a complete burst in the port buffer or a tile end token
  typedef struct packed {
    logic token;
    logic [PACKET_ID_W-1:0] packet_id;  // to drop the bursts of an abandoned packet
    addr_t addr;
    logic [BEAT_LEN_W-1:0] len;
    tile_end_t tile;
  } burst_entry_t;

  // OUTSTANDING TABLE ENTRY
  typedef struct packed {
    logic token;
    logic record;
    acc_t port;
    tile_end_t tile;
  } table_entry_t;

  // W BEAT JOB, one per issued or dropped burst
  typedef struct packed {
    logic [SOURCE_W-1:0] source;
    logic [BEAT_LEN_W-1:0] len;
    logic discard;
  } write_job_t;

  // OUTPUT BEAT CHOICES of a row engine
  typedef enum logic [1:0] {
    EMIT_OPEN,    // the open beat
    EMIT_MERGED,  // the open beat merged with the low lanes of the input
    EMIT_NEXT     // the beat that the take would leave open
  } emit_select_e;

  typedef enum logic [1:0] {
    NEXT_HOLD,
    NEXT_MERGED,
    NEXT_HIGH  // the high lanes of the input
  } next_select_e;

  // ROW ADDRESS STEP
  // The low bits of an address plus a stride, with the carry out, in carry-select halves,
  // because synthesis builds a ripple carry chain that would take most of the period over
  // the stride's 24 bits.
  localparam int unsigned STEP_LOW_W = STRIDE_W / 2;
  localparam int unsigned STEP_MIDDLE_W = STRIDE_W - STEP_LOW_W;
  localparam int unsigned STEP_HIGH_W = AXI_ADDR_W - STRIDE_W;

  function automatic logic [STRIDE_W:0] add_stride(logic [STRIDE_W-1:0] base,
                                                   logic [STRIDE_W-1:0] stride);
    logic [STEP_LOW_W:0] low;
    logic [STEP_MIDDLE_W:0] middle;
    /* verilator lint_off UNUSEDSIGNAL */  // bit 0 only makes the carry in
    logic [STEP_MIDDLE_W+1:0] middle_plus;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [STEP_MIDDLE_W:0] middle_carried;
    low = {1'b0, base[STEP_LOW_W-1:0]} + {1'b0, stride[STEP_LOW_W-1:0]};
    middle = {1'b0, base[STRIDE_W-1:STEP_LOW_W]} + {1'b0, stride[STRIDE_W-1:STEP_LOW_W]};
    middle_plus = {1'b0, base[STRIDE_W-1:STEP_LOW_W], 1'b1} +
        {1'b0, stride[STRIDE_W-1:STEP_LOW_W], 1'b1};
    middle_carried = middle_plus[STEP_MIDDLE_W+1:1];
    return {low[STEP_LOW_W] ? middle_carried : middle, low[STEP_LOW_W-1:0]};
  endfunction

  // ADDRESS INCREMENT
  // Plus one in carry-select halves, because synthesis builds a ripple chain for an
  // incrementer this wide.
  localparam int unsigned INCREMENT_LOW_W = AXI_ADDR_W / 2;
  localparam int unsigned INCREMENT_HIGH_W = AXI_ADDR_W - INCREMENT_LOW_W;

  function automatic addr_t add_one(addr_t value);
    logic [INCREMENT_LOW_W:0] low;
    logic [INCREMENT_HIGH_W-1:0] high;
    logic [INCREMENT_HIGH_W-1:0] high_carried;
    low = {1'b0, value[INCREMENT_LOW_W-1:0]} + 1'b1;
    high = value[AXI_ADDR_W-1:INCREMENT_LOW_W];
    high_carried = high + 1'b1;
    return {low[INCREMENT_LOW_W] ? high_carried : high, low[INCREMENT_LOW_W-1:0]};
  endfunction

  // Result beat as written into a port buffer
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } out_beat_t;

endpackage
