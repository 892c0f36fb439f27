// APB4 register block with configuration, derived values, counters and interrupt status.
module ytd_regs
  import ytd_pkg::*;
  import ytd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 SLAVE
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] pprot,    // unused, every access is served alike
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq,

          ytd_cfg_if.regs                                    cfg,
          ytd_status_if.regs                                 status,
          ytd_acc_status_if.observer                         acc_status,
    input count_vec_t                [NUM_EVENT_SOURCES-1:0] events
);

  // CONFIGURATION STATE
  global_cfg_t global_q;
  logic [NUM_STREAMS-1:0] irq_status;
  logic [NUM_STREAMS-1:0] irq_enable;
  class_cfg_t [NUM_CLASSES-1:0] class_q;
  acc_cfg_t [NUM_ACCS-1:0] acc_q;
  stream_cfg_t [NUM_STREAMS-1:0] stream_q;
  level_cfg_t [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_q;
  time_t now;

  // DERIVED STATE
  logic [NUM_STREAMS-1:0][NUM_LEVELS-1:0][SUM_W-1:0] level_base;
  logic [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_over;  // tiles up to the level above the limit
  logic [NUM_STREAMS-1:0][TILE_COUNT_W-1:0] expected_tiles;
  estimate_t [NUM_MODELS-1:0] min_all;

  // APB ACCESS AND WRITE APPLY STAGE
  logic apply;
  decode_t apply_hit;
  logic [12:2] apply_addr;
  word_t apply_stream_word;
  word_t apply_level_word;
  word_t apply_other_word;
  word_t apply_clear;
  logic apply_flush;
  logic grid_write;
  stream_t grid_stream;
  level_t grid_level;
  logic [GRID_COUNT_W-1:0] grid_x;
  logic [GRID_COUNT_W-1:0] grid_y;

  ytd_regs_access u_access (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .global_q          (global_q),
      .irq_status        (irq_status),
      .irq_enable        (irq_enable),
      .class_q           (class_q),
      .acc_q             (acc_q),
      .stream_q          (stream_q),
      .level_q           (level_q),
      .now               (now),
      .level_base        (level_base),
      .level_over        (level_over),
      .expected_tiles    (expected_tiles),
      .axi_idle          (status.axi_idle),
      .ring_write        (status.ring_write),
      .window_start      (status.window_start),
      .context_busy      (status.context_busy),
      .job_credits       (acc_status.job_credits),
      .flushing          (acc_status.flushing),
      .cell_credits_shown(acc_status.cell_credits_shown),
      .events            (events),
      .apply             (apply),
      .apply_hit         (apply_hit),
      .apply_addr        (apply_addr),
      .apply_stream_word (apply_stream_word),
      .apply_level_word  (apply_level_word),
      .apply_other_word  (apply_other_word),
      .apply_clear       (apply_clear),
      .apply_flush       (apply_flush),
      .grid_write        (grid_write),
      .grid_stream       (grid_stream),
      .grid_level        (grid_level),
      .grid_x            (grid_x),
      .grid_y            (grid_y)
  );

  // CONFIGURATION FILES
  ytd_regs_config u_config (
      .clk              (clk),
      .rst_n            (rst_n),
      .apply            (apply),
      .apply_hit        (apply_hit),
      .apply_addr       (apply_addr),
      .apply_stream_word(apply_stream_word),
      .apply_level_word (apply_level_word),
      .apply_other_word (apply_other_word),
      .apply_clear      (apply_clear),
      .apply_flush      (apply_flush),
      .irq_set          (status.irq_set),
      .global_q         (global_q),
      .irq_status       (irq_status),
      .irq_enable       (irq_enable),
      .irq              (irq),
      .class_q          (class_q),
      .acc_q            (acc_q),
      .stream_q         (stream_q),
      .level_q          (level_q),
      .flush_request    (cfg.flush_request)
  );

  // DERIVED TABLES
  logic [NUM_STREAMS-1:0][LEVEL_W-1:0] last_level;
  logic [NUM_ACCS-1:0] acc_enable;
  estimate_t [NUM_ACCS-1:0][NUM_MODELS-1:0] acc_estimate;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_last_level
    assign last_level[stream] = stream_q[stream].last_level;
  end

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc
    assign acc_enable[acc]   = acc_q[acc].enable;
    assign acc_estimate[acc] = acc_q[acc].estimate;
  end

  ytd_regs_tables u_tables (
      .clk           (clk),
      .rst_n         (rst_n),
      .grid_write    (grid_write),
      .grid_stream   (grid_stream),
      .grid_level    (grid_level),
      .grid_x        (grid_x),
      .grid_y        (grid_y),
      .last_level    (last_level),
      .acc_enable    (acc_enable),
      .acc_estimate  (acc_estimate),
      .level_base    (level_base),
      .level_over    (level_over),
      .expected_tiles(expected_tiles),
      .min_all       (min_all)
  );

  // TIME BASE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // CONFIGURATION OUTPUTS
  assign cfg.global_cfg = global_q;
  assign cfg.class_cfg = class_q;
  assign cfg.acc_cfg = acc_q;
  assign cfg.min_estimate = min_all;
  assign cfg.now = now;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      cfg.stream_cfg[s] = stream_q[s];
      cfg.stream_cfg[s].expected_tiles = expected_tiles[s];
      for (int l = 0; l < NUM_LEVELS; l++) begin
        cfg.level_cfg[s][l] = level_q[s][l];
        cfg.level_cfg[s][l].tile_base = TILE_COUNT_W'(level_base[s][l]);
      end
    end
  end

endmodule
