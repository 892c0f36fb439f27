// Shared sizes, fields and formats of the tile dispatch fabric.
package ytd_pkg;

  // SIZES
  // The formal build defines YTD_FORMAL_SIZES to shrink the sizes that set state and index
  // widths, so that its proofs close. Every other build takes the shipped sizes.
`ifdef YTD_FORMAL_SIZES
  localparam int unsigned NUM_ACCS = 2;
  localparam int unsigned NUM_STREAMS = 4;
  localparam int unsigned NUM_TAGS = 4;
  localparam int unsigned NUM_CELLS = 16;
  localparam int unsigned ROWS_PER_QUARTER = 4;
  localparam int unsigned NUM_CONTEXTS = 16;
  localparam int unsigned MAX_JOBS = 4;
  localparam int unsigned TILES_PER_FRAME = 256;
`else
  localparam int unsigned NUM_ACCS = 8;
  localparam int unsigned NUM_STREAMS = 32;
  localparam int unsigned NUM_TAGS = 1024;
  localparam int unsigned NUM_CELLS = 16384;
  localparam int unsigned ROWS_PER_QUARTER = 4096;
  localparam int unsigned NUM_CONTEXTS = 128;
  localparam int unsigned MAX_JOBS = 16;
  localparam int unsigned TILES_PER_FRAME = 1024;
`endif
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned NUM_LEVELS = 4;
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned NUM_MODELS = 16;
  localparam int unsigned NUM_QUARTERS = 4;
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned NUM_SLOTS = 16;
  localparam int unsigned NUM_WALKERS = 4;
  localparam int unsigned WORDS_PER_CELL = 4;
  localparam int unsigned CONTEXTS_PER_STREAM = 4;
  localparam int unsigned MAX_GRID = 32;

  // WIDTHS
  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned ACC_W = $clog2(NUM_ACCS);
  localparam int unsigned STREAM_W = $clog2(NUM_STREAMS);
  localparam int unsigned LEVEL_W = $clog2(NUM_LEVELS);
  localparam int unsigned CLASS_W = $clog2(NUM_CLASSES);
  localparam int unsigned MODEL_W = $clog2(NUM_MODELS);
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned GEN_W = 6;
  localparam int unsigned TAG_ID_W = TAG_W + GEN_W;
  localparam int unsigned TAG_COUNT_W = TAG_W + 1;
  localparam int unsigned CELL_W = $clog2(NUM_CELLS);
  localparam int unsigned QUARTER_W = $clog2(NUM_QUARTERS);
  localparam int unsigned ROW_W = $clog2(ROWS_PER_QUARTER);
  localparam int unsigned CELL_COUNT_W = CELL_W + 1;
  localparam int unsigned TILE_CELLS_W = 11;
  localparam int unsigned CONTEXT_W = $clog2(NUM_CONTEXTS);
  localparam int unsigned TILE_IDX_W = $clog2(TILES_PER_FRAME);
  localparam int unsigned TILE_COUNT_W = TILE_IDX_W + 1;
  localparam int unsigned GRID_W = $clog2(MAX_GRID);
  localparam int unsigned GRID_COUNT_W = GRID_W + 1;
  localparam int unsigned FRAME_W = 16;
  // Place of a frame in its stream's sequence of opened frames. It never restarts, also across a
  // window restart or an enable, and its low bits are those of the frame number, so it names
  // the frame's context as the frame number does.
  localparam int unsigned FRAME_SEQ_W = 32;
  localparam int unsigned LEN_W = 16;
  localparam int unsigned HALO_W = 8;
  localparam int unsigned DIM_W = 12;
  localparam int unsigned FRAME_DIM_W = 13;
  localparam int unsigned BPP_W = 3;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned ESTIMATE_W = 24;
  localparam int unsigned JOB_COUNT_W = $clog2(MAX_JOBS) + 1;
  localparam int unsigned JOB_SLOT_W = $clog2(MAX_JOBS);
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned STRIDE_W = 24;
  localparam int unsigned PITCH_W = 32;
`ifdef YTD_FORMAL_SIZES
  localparam int unsigned RING_IDX_W = 4;
`else
  localparam int unsigned RING_IDX_W = 16;
`endif
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned COUNTER_W = 32;

  // BUS WIDTHS
  localparam int unsigned STREAM_DATA_W = 128;
  localparam int unsigned STREAM_KEEP_W = STREAM_DATA_W / 8;
  localparam int unsigned CELL_DATA_W = STREAM_DATA_W * WORDS_PER_CELL;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_BEATS = 16;
`ifdef YTD_FORMAL_SIZES
  localparam int unsigned AXI_OUTSTANDING = 4;
`else
  localparam int unsigned AXI_OUTSTANDING = 64;
`endif
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // RECORDS
  localparam int unsigned RECORD_BYTES = 256;
`ifdef YTD_FORMAL_SIZES
  localparam int unsigned RECORD_BEATS = 2;
`else
  localparam int unsigned RECORD_BEATS = 5;
`endif

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [MODEL_W-1:0] model_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [TILE_CELLS_W-1:0] tile_cells_t;
  typedef logic [CONTEXT_W-1:0] context_t;
  typedef logic [TILE_IDX_W-1:0] tile_idx_t;
  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [FRAME_SEQ_W-1:0] frame_seq_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [ESTIMATE_W-1:0] estimate_t;
  typedef logic [AXI_ADDR_W-1:0] addr_t;

  // Tag with its generation, as carried on the accelerator links
  typedef struct packed {
    gen_t gen;
    tag_t tag;
  } tag_id_t;

  // INGRESS HEADER BEAT
  typedef struct packed {
    logic [39:0] reserved;      // 127:88
    logic [HALO_W-1:0] halo_bottom;  // 87:80
    logic [HALO_W-1:0] halo_top;     // 79:72
    logic [HALO_W-1:0] halo_right;   // 71:64
    logic [HALO_W-1:0] halo_left;    // 63:56
    logic [LEN_W-1:0] payload_len;   // 55:40
    logic spare;                     // 39
    class_t tile_class;              // 38:37
    model_t model;                   // 36:33
    logic [GRID_W-1:0] tile_y;       // 32:28
    logic [GRID_W-1:0] tile_x;       // 27:23
    level_t level;                   // 22:21
    stream_t stream;                 // 20:16
    frame_t frame;                   // 15:0
  } ingress_header_t;

  // ACCELERATOR HEADER BEAT
  typedef struct packed {
    logic [DIM_W-1:0] core_height;   // 127:116
    logic [DIM_W-1:0] core_width;    // 115:104
    tag_id_t tag_id;                 // 103:88
    logic [HALO_W-1:0] halo_bottom;  // 87:80
    logic [HALO_W-1:0] halo_top;     // 79:72
    logic [HALO_W-1:0] halo_right;   // 71:64
    logic [HALO_W-1:0] halo_left;    // 63:56
    logic [LEN_W-1:0] payload_len;   // 55:40
    logic spare;                     // 39
    class_t tile_class;              // 38:37
    model_t model;                   // 36:33
    logic [GRID_W-1:0] tile_y;       // 32:28
    logic [GRID_W-1:0] tile_x;       // 27:23
    level_t level;                   // 22:21
    stream_t stream;                 // 20:16
    frame_t frame;                   // 15:0
  } acc_header_t;

  // RESULT HEADER BEAT (bits above the tag id are ignored)
  typedef struct packed {
    logic [STREAM_DATA_W-TAG_ID_W-1:0] ignored;
    tag_id_t tag_id;
  } result_header_t;

  // TILE DESCRIPTOR, built by the ingress port, copied into each reader's RAM at admission
  typedef struct packed {
    stream_t stream;
    frame_t frame;
    level_t level;
    logic [GRID_W-1:0] tile_x;
    logic [GRID_W-1:0] tile_y;
    model_t model;
    class_t tile_class;
    logic [LEN_W-1:0] payload_len;
    tile_cells_t cells;
    logic [HALO_W-1:0] halo_left;
    logic [HALO_W-1:0] halo_right;
    logic [HALO_W-1:0] halo_top;
    logic [HALO_W-1:0] halo_bottom;
    logic [DIM_W-1:0] core_width;
    logic [DIM_W-1:0] core_height;
    tile_idx_t tile_index;
  } desc_t;

  // ADMISSION OUTCOMES
  typedef enum logic [2:0] {
    ADMIT_OK = 3'd0,
    ADMIT_CLASS_LIMIT = 3'd1,
    ADMIT_NO_ROOM = 3'd2,
    ADMIT_FRAME_OLD = 3'd3,
    ADMIT_FRAME_AHEAD = 3'd4,
    ADMIT_FRAME_CLOSED = 3'd5
  } admit_status_e;

  typedef enum logic [2:0] {
    WINDOW_OK = 3'd0,
    WINDOW_OLD = 3'd1,
    WINDOW_AHEAD = 3'd2,
    WINDOW_CLOSED = 3'd3
  } window_status_e;

  // TAG STATES
  typedef enum logic [2:0] {
    TAG_FREE = 3'd0,
    TAG_ADMITTED = 3'd1,
    TAG_QUEUED = 3'd2,
    TAG_DISPATCHED = 3'd3,
    TAG_SENT = 3'd4,
    TAG_WRITING = 3'd5,
    TAG_TIMED_OUT = 3'd6  // ended missing, tag and job slot held until the result or a flush
  } tag_state_e;

  // TAG END REASONS
  typedef enum logic [1:0] {
    END_WRITTEN = 2'd0,
    END_MISSING = 2'd1
  } tag_end_e;

  // CLOSE REASONS
  typedef enum logic {
    CLOSE_COMPLETE = 1'b0,
    CLOSE_DEADLINE = 1'b1
  } close_reason_e;

  // CONFIGURATION
  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic [CELL_COUNT_W-1:0] reserve;
    logic [CELL_COUNT_W-1:0] limit;
    logic [TAG_COUNT_W-1:0] tag_reserve;
    logic [TAG_COUNT_W-1:0] tag_limit;
  } class_cfg_t;

  localparam class_cfg_t CLASS_CFG_RESET = '{
      weight: WEIGHT_W'(1),
      reserve: '0,
      limit: CELL_COUNT_W'(NUM_CELLS),
      tag_reserve: '0,
      tag_limit: TAG_COUNT_W'(NUM_TAGS)
  };

  typedef struct packed {
    logic enable;
    logic [NUM_MODELS-1:0] affinity;
    logic [JOB_COUNT_W-1:0] jobs;
    logic [CELL_COUNT_W-1:0] cells;
    logic [NUM_MODELS-1:0][ESTIMATE_W-1:0] estimate;
  } acc_cfg_t;

  typedef struct packed {
    logic enable;
    logic late_drop;
    logic [LEVEL_W-1:0] last_level;
    logic [BPP_W-1:0] bytes_per_pixel;
    time_t budget;
    time_t grace;
    logic [LEN_W-1:0] max_payload;
    logic [HALO_W-1:0] max_halo;
    addr_t ring_base;
    logic [RING_LOG2_W-1:0] ring_log2;
    logic [RING_IDX_W-1:0] ring_read;
    logic [TILE_COUNT_W-1:0] expected_tiles;
  } stream_cfg_t;

  typedef struct packed {
    logic [GRID_COUNT_W-1:0] tiles_x;
    logic [GRID_COUNT_W-1:0] tiles_y;
    logic [DIM_W-1:0] tile_width;
    logic [DIM_W-1:0] tile_height;
    logic [FRAME_DIM_W-1:0] frame_width;
    logic [FRAME_DIM_W-1:0] frame_height;
    addr_t surface_base;
    logic [PITCH_W-1:0] buffer_pitch;
    logic [STRIDE_W-1:0] stride;
    logic [TILE_COUNT_W-1:0] tile_base;
  } level_cfg_t;

  typedef struct packed {
    logic drain;
    time_t timeout;
  } global_cfg_t;

  // STREAM HEAD, as the scheduler sees it
  typedef struct packed {
    logic valid;
    tag_t tag;
    cell_t head_cell;
    tile_cells_t cells;
    model_t model;
    class_t tile_class;
    frame_seq_t frame_seq;  // sequence number of its frame, in context frame mod 4 of its stream
    time_t deadline;
    time_t late_time;
    time_t admit_time;
  } head_t;

  // COUNTERS
  typedef enum int unsigned {
    CNT_DROP_DISABLED = 0,
    CNT_DROP_LEVEL = 1,
    CNT_DROP_TILE = 2,
    CNT_DROP_HALO = 3,
    CNT_DROP_LENGTH = 4,
    CNT_DROP_CLASS_LIMIT = 5,
    CNT_DROP_NO_ROOM = 6,
    CNT_DROP_FRAME_OLD = 7,
    CNT_DROP_FRAME_AHEAD = 8,
    CNT_DROP_FRAME_CLOSED = 9,
    CNT_DROP_MALFORMED = 10,
    CNT_ADMIT_TILES = 11,  // 11..14, one per class
    CNT_ADMIT_CELLS = 15,  // 15..18, one per class
    CNT_DISPATCH_TILES = 19,  // 19..22, one per class
    CNT_DISPATCH_CELLS = 23,  // 23..26, one per class
    CNT_ACC_TILES = 27,  // 27..34, one per accelerator
    CNT_LATE_DISPATCH = 35,
    CNT_LATE_DROP = 36,
    CNT_TIMEOUT = 37,
    CNT_FLUSH = 38,
    CNT_MISSING = 39,
    CNT_WRITTEN = 40,
    CNT_LATE_RESULT = 41,
    CNT_STALE_RESULT = 42,
    CNT_FLUSH_RESULT = 43,
    CNT_RESULT_ERROR = 44,
    CNT_RESULT_LENGTH = 45,
    CNT_WRITE_ERROR = 46,
    CNT_CREDIT_ERROR = 47,
    CNT_FLUSH_CREDIT = 48,
    CNT_RECORDS = 49,
    CNT_RING_STALL = 50,
    CNT_FRAMES_SKIPPED = 51,
    CNT_CAS_LOST = 52,
    NUM_COUNTERS = 53
  } counter_e;

  // Largest step any source adds to one counter in one cycle
  localparam int unsigned COUNT_STEP_W = 12;
  typedef logic [NUM_COUNTERS-1:0][COUNT_STEP_W-1:0] count_vec_t;

  // Event sources summed by the registers
  localparam int unsigned EVENT_INGRESS = 0;  // 0..3, one per port
  localparam int unsigned EVENT_QUEUE = 4;
  localparam int unsigned EVENT_TRACKER = 5;
  localparam int unsigned EVENT_SCHEDULER = 6;
  localparam int unsigned EVENT_DISPATCHER = 7;
  localparam int unsigned EVENT_WRITER = 8;
  localparam int unsigned EVENT_SEQUENCER = 9;
  localparam int unsigned NUM_EVENT_SOURCES = 10;

  // REGISTER MAP, decoded in the register block
  localparam logic [31:0] BLOCK_ID = 32'h5954_4446;

endpackage
