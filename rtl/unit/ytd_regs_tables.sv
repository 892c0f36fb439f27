// Register block derived tables: level tile counts and bases, and the smallest estimate per model.
module ytd_regs_tables
  import ytd_pkg::*;
  import ytd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic grid_write,
    input stream_t grid_stream,
    input level_t grid_level,
    input logic [GRID_COUNT_W-1:0] grid_x,
    input logic [GRID_COUNT_W-1:0] grid_y,
    input logic [NUM_STREAMS-1:0][LEVEL_W-1:0] last_level,
    input logic [NUM_ACCS-1:0] acc_enable,
    input estimate_t [NUM_ACCS-1:0][NUM_MODELS-1:0] acc_estimate,

    output logic [NUM_STREAMS-1:0][NUM_LEVELS-1:0][SUM_W-1:0] level_base,
    output logic [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_over,  // tiles up to the level above the limit
    output logic [NUM_STREAMS-1:0][TILE_COUNT_W-1:0] expected_tiles,
    output estimate_t [NUM_MODELS-1:0] min_all
);

  localparam int unsigned GRID_TILES_W = 2 * GRID_COUNT_W;

  logic [NUM_STREAMS-1:0][NUM_LEVELS-1:0][SUM_W-1:0] level_total;  // tiles up to and including the level
  logic [NUM_STREAMS-1:0][NUM_LEVELS-1:0][GRID_TILES_W-1:0] level_tiles;

  // LEVEL TILE COUNTS
  // One multiplier serves every level because only a grid write changes a count. The sums
  // settle two cycles after the write, before the next access can check ENABLE.
  // The tile limit of that check is compared here beside each total, so the access stage reads
  // one flag of the stream instead of a wide total and its compare.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_tiles <= '0;
      level_base  <= '0;
      level_total <= '0;
      level_over  <= '0;
    end else begin
      if (grid_write) begin
        level_tiles[grid_stream][grid_level] <= GRID_TILES_W'(grid_x) * GRID_TILES_W'(grid_y);
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        automatic logic [SUM_W-1:0] running = '0;
        for (int l = 0; l < NUM_LEVELS; l++) begin
          level_base[s][l] <= running;
          running = running + SUM_W'(level_tiles[s][l]);
          level_total[s][l] <= running;
          level_over[s][l]  <= running > SUM_W'(TILES_PER_FRAME);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      expected_tiles[s] = TILE_COUNT_W'(level_total[s][last_level[s]]);
    end
  end

  // SMALLEST ESTIMATE PER MODEL
  estimate_t [NUM_ACCS-1:0][NUM_MODELS-1:0] estimate_offered;
  estimate_t [NUM_ACCS/2-1:0][NUM_MODELS-1:0] min_pair;
  estimate_t [NUM_ACCS/4-1:0][NUM_MODELS-1:0] min_quad;
  logic [2:0] any_enabled;  // an accelerator enabled, beside the tree stages
  logic acc_enable_any;

  always_comb begin
    acc_enable_any = 1'b0;
    for (int a = 0; a < NUM_ACCS; a++) begin
      acc_enable_any |= acc_enable[a];
    end
  end

  function automatic estimate_t smaller(estimate_t first, estimate_t second);
    return (second < first) ? second : first;
  endfunction

  // The offered estimates are registered before the first compare to keep the ENABLE
  // fan-out off it. The tree then takes four cycles, well inside the 16 that an ESTIMATE or
  // ENABLE write may take.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      estimate_offered <= '1;
    end else begin
      for (int a = 0; a < NUM_ACCS; a++) begin
        for (int m = 0; m < NUM_MODELS; m++) begin
          estimate_offered[a][m] <= acc_enable[a] ? acc_estimate[a][m] : '1;
        end
      end
    end
  end

  // With no accelerator enabled the smallest estimate reads zero, so that tiles admitted then
  // are not late at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_enabled <= '0;
    end else begin
      any_enabled[0]   <= acc_enable_any;
      any_enabled[2:1] <= any_enabled[1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      min_pair <= '1;
      min_quad <= '1;
      min_all  <= '0;
    end else begin
      for (int m = 0; m < NUM_MODELS; m++) begin
        for (int a = 0; a < NUM_ACCS / 2; a++) begin
          min_pair[a][m] <= smaller(estimate_offered[2*a][m], estimate_offered[2*a+1][m]);
        end
        for (int a = 0; a < NUM_ACCS / 4; a++) begin
          min_quad[a][m] <= smaller(min_pair[2*a][m], min_pair[2*a+1][m]);
        end
        min_all[m] <= any_enabled[2] ? smaller(min_quad[0][m], min_quad[1][m]) : '0;
      end
    end
  end

endmodule
