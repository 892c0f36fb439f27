// Two-port RAM wrapper with one read and one write port, read data one cycle after the address.
module ytd_ram_1r1w #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

`ifndef SYNTHESIS

  // SIMULATION MODEL
  logic [WIDTH-1:0] mem[DEPTH];

  // A read of the address written in the same cycle returns the old word
  always_ff @(posedge clk) begin
    if (write) begin
      mem[write_addr] <= write_data;
    end
    if (read) begin
      read_data <= mem[read_addr];
    end
  end

`else

  // MACRO CHOICE
  localparam int unsigned FLOP_LIMIT = 4096;  // largest array kept in flops
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned ADDR_PAD_W = 32;
  localparam int unsigned MAX_FOLD = 64;

  // Register-file macros of the platform, with a bit write mask
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;   // Liberty area, um2
  } macro_t;

  localparam macro_t MACROS[NUM_MACROS] = '{
      '{depth: 128, width: 64, area: 276},
      '{depth: 64, width: 64, area: 230},
      '{depth: 32, width: 46, area: 83}
  };

  // Words that share one macro row, written through the mask
  function automatic int unsigned fold_limit(int unsigned tile_width);
    int unsigned fold;
    fold = 1;
    while (fold < MAX_FOLD && 2 * fold * WIDTH <= tile_width && 2 * fold <= DEPTH) begin
      fold = 2 * fold;
    end
    return fold;
  endfunction

  function automatic int unsigned tile_count(int unsigned tile_depth, int unsigned tile_width,
                                             int unsigned fold);
    return (((DEPTH + fold - 1) / fold + tile_depth - 1) / tile_depth) *
        ((fold * WIDTH + tile_width - 1) / tile_width);
  endfunction

  // Least fold that reaches the least macro count
  function automatic int unsigned best_fold(int unsigned tile_depth, int unsigned tile_width);
    int unsigned best;
    best = 1;
    for (int unsigned fold = 2; fold <= fold_limit(tile_width); fold = 2 * fold) begin
      if (tile_count(tile_depth, tile_width, fold) < tile_count(tile_depth, tile_width, best)) begin
        best = fold;
      end
    end
    return best;
  endfunction

  function automatic int unsigned least_count(int unsigned tile_depth, int unsigned tile_width);
    return tile_count(tile_depth, tile_width, best_fold(tile_depth, tile_width));
  endfunction

  // Least total area, then fewest macros
  function automatic int unsigned best_macro();
    int unsigned best;
    int unsigned best_count;
    int unsigned count;
    best = 0;
    best_count = least_count(MACROS[0].depth, MACROS[0].width);
    for (int unsigned index = 1; index < NUM_MACROS; index++) begin
      count = least_count(MACROS[index].depth, MACROS[index].width);
      if (count * MACROS[index].area < best_count * MACROS[best].area ||
          (count * MACROS[index].area == best_count * MACROS[best].area && count < best_count)) begin
        best = index;
        best_count = count;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write) begin
        mem[write_addr] <= write_data;
      end
      if (read) begin
        read_data <= mem[read_addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO = best_macro();
    localparam int unsigned FOLD = best_fold(MACROS[MACRO].depth, MACROS[MACRO].width);
    localparam int unsigned FOLD_W = FOLD > 1 ? $clog2(FOLD) : 1;
    localparam int unsigned LANE_SHIFT = $clog2(FOLD);
    localparam int unsigned TILE_DEPTH = MACROS[MACRO].depth;
    localparam int unsigned TILE_WIDTH = MACROS[MACRO].width;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned LINES = (DEPTH + FOLD - 1) / FOLD;
    localparam int unsigned LINE_W = FOLD * WIDTH;
    localparam int unsigned ROWS = (LINES + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (LINE_W + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    // ADDRESS SPLIT
    logic [ADDR_PAD_W-1:0] write_addr_wide;
    logic [ADDR_PAD_W-1:0] read_addr_wide;
    logic [FOLD_W-1:0] write_lane;
    logic [FOLD_W-1:0] read_lane;
    logic [TILE_ADDR_W-1:0] write_tile_addr;
    logic [TILE_ADDR_W-1:0] read_tile_addr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;

    assign write_addr_wide = ADDR_PAD_W'(write_addr);
    assign read_addr_wide = ADDR_PAD_W'(read_addr);
    assign write_lane = FOLD > 1 ? FOLD_W'(write_addr_wide) : '0;
    assign read_lane = FOLD > 1 ? FOLD_W'(read_addr_wide) : '0;
    assign write_tile_addr = TILE_ADDR_W'(write_addr_wide >> LANE_SHIFT);
    assign read_tile_addr = TILE_ADDR_W'(read_addr_wide >> LANE_SHIFT);
    assign write_row = ROW_W'(write_addr_wide >> (LANE_SHIFT + TILE_ADDR_W));
    assign read_row = ROW_W'(read_addr_wide >> (LANE_SHIFT + TILE_ADDR_W));

    // LANE MASK
    logic [PADDED_W-1:0] padded_write_data;
    logic [PADDED_W-1:0] padded_write_mask;

    for (genvar lane = 0; lane < FOLD; lane++) begin : g_lane
      assign padded_write_data[lane*WIDTH+:WIDTH] = write_data;
      assign padded_write_mask[lane*WIDTH+:WIDTH] = {WIDTH{write_lane == FOLD_W'(lane)}};
    end

    if (PADDED_W > LINE_W) begin : g_pad
      assign padded_write_data[PADDED_W-1:LINE_W] = '0;
      assign padded_write_mask[PADDED_W-1:LINE_W] = '0;
    end

    // MACRO ARRAY
    logic [ROWS-1:0] row_write;
    logic [ROWS-1:0] row_read;
    logic [PADDED_W-1:0] row_read_data[2**ROW_W];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_write[r] = write && write_row == ROW_W'(r);
      assign row_read[r]  = read && read_row == ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_write_data;
        logic [TILE_WIDTH-1:0] tile_write_mask;
        logic [TILE_WIDTH-1:0] tile_read_data;

        assign tile_write_data = padded_write_data[c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_write_mask = padded_write_mask[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_read_data[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_read_data;

        // Arms in the order of MACROS
        case (MACRO)
          0: begin : g_tile
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_write[r]),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_write_data),
                .wmask_in (tile_write_mask),
                .rclk     (clk),
                .ren_in   (row_read[r]),
                .raddr_in (read_tile_addr),
                .rdata_out(tile_read_data)
            );
          end
          1: begin : g_tile
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_write[r]),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_write_data),
                .wmask_in (tile_write_mask),
                .rclk     (clk),
                .ren_in   (row_read[r]),
                .raddr_in (read_tile_addr),
                .rdata_out(tile_read_data)
            );
          end
          default:
          begin : g_tile
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (row_write[r]),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_write_data),
                .wmask_in (tile_write_mask),
                .rclk     (clk),
                .ren_in   (row_read[r]),
                .raddr_in (read_tile_addr),
                .rdata_out(tile_read_data)
            );
          end
        endcase
      end
    end

    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_no_row
      assign row_read_data[r] = '0;
    end

    // READ SELECT
    // The macro output is undefined after a cycle without a read, so the
    // wrapper holds the last word itself to match the model.
    logic read_taken;
    logic [ROW_W-1:0] taken_row;
    logic [FOLD_W-1:0] taken_lane;
    logic [LINE_W-1:0] taken_line;
    logic [WIDTH-1:0] taken_words[2**FOLD_W];
    logic [WIDTH-1:0] held_data;

    always_ff @(posedge clk) begin
      read_taken <= read;
      if (read) begin
        taken_row  <= read_row;
        taken_lane <= read_lane;
      end
      held_data <= read_data;
    end

    assign taken_line = LINE_W'(row_read_data[taken_row]);

    for (genvar lane = 0; lane < 2 ** FOLD_W; lane++) begin : g_taken_word
      if (lane < FOLD) begin : g_word
        assign taken_words[lane] = taken_line[lane*WIDTH+:WIDTH];
      end else begin : g_no_word
        assign taken_words[lane] = '0;
      end
    end

    assign read_data = read_taken ? taken_words[taken_lane] : held_data;

  end

`endif

endmodule
