// Register offsets and address decode shared by the parts of the register block.
package ytd_regs_pkg;
  import ytd_pkg::*;

  localparam int unsigned SUM_W = TILE_COUNT_W + 3;  // running tile count over the levels

  typedef logic [APB_DATA_W-1:0] word_t;

  // Register offsets inside each group, in words
  localparam logic [2:0] GLOBAL_ID = 3'd0;
  localparam logic [2:0] GLOBAL_CTRL = 3'd1;
  localparam logic [2:0] GLOBAL_STATUS = 3'd2;
  localparam logic [2:0] GLOBAL_TIMEOUT = 3'd3;
  localparam logic [2:0] GLOBAL_IRQ_STATUS = 3'd4;
  localparam logic [2:0] GLOBAL_IRQ_ENABLE = 3'd5;
  localparam logic [2:0] GLOBAL_NOW = 3'd6;

  localparam logic [1:0] CLASS_WEIGHT = 2'd0;
  localparam logic [1:0] CLASS_RESERVE = 2'd1;
  localparam logic [1:0] CLASS_LIMIT = 2'd2;
  localparam logic [1:0] CLASS_TAGS = 2'd3;

  localparam logic [2:0] ACC_CTRL = 3'd0;
  localparam logic [2:0] ACC_AFFINITY = 3'd1;
  localparam logic [2:0] ACC_JOBS = 3'd2;
  localparam logic [2:0] ACC_CELLS = 3'd3;
  localparam logic [2:0] ACC_STATUS = 3'd4;

  localparam logic [3:0] STREAM_CTRL = 4'd0;
  localparam logic [3:0] STREAM_BUDGET = 4'd1;
  localparam logic [3:0] STREAM_GRACE = 4'd2;
  localparam logic [3:0] STREAM_LIMITS = 4'd3;
  localparam logic [3:0] STREAM_RING_BASE_LO = 4'd4;
  localparam logic [3:0] STREAM_RING_BASE_HI = 4'd5;
  localparam logic [3:0] STREAM_RING_SIZE = 4'd6;
  localparam logic [3:0] STREAM_RING_WRITE = 4'd7;
  localparam logic [3:0] STREAM_RING_READ = 4'd8;
  localparam logic [3:0] STREAM_STATUS = 4'd9;

  localparam logic [2:0] LEVEL_GRID = 3'd0;
  localparam logic [2:0] LEVEL_TILE = 3'd1;
  localparam logic [2:0] LEVEL_FRAME = 3'd2;
  localparam logic [2:0] LEVEL_SURFACE_LO = 3'd3;
  localparam logic [2:0] LEVEL_SURFACE_HI = 3'd4;
  localparam logic [2:0] LEVEL_BUFFER_PITCH = 3'd5;
  localparam logic [2:0] LEVEL_ROW_STRIDE = 3'd6;
  localparam logic [2:0] LEVEL_BASE = 3'd7;

  // ADDRESS DECODE
  typedef struct packed {
    logic global_hit;
    logic class_hit;
    logic acc_hit;
    logic estimate_hit;
    logic counter_hit;
    logic stream_hit;
    logic level_hit;
  } decode_t;

endpackage
