// Single-port RAM wrapper, one access per cycle, read data one cycle after the address.
module ytd_ram_1rw #(
    parameter  int unsigned DEPTH  = 4096,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

`ifndef SYNTHESIS

  // SIMULATION MODEL
  logic [WIDTH-1:0] mem[DEPTH];

  // A write returns nothing on the read port, as the macros do
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        mem[addr] <= write_data;
      end else begin
        read_data <= mem[addr];
      end
    end
  end

`else

  // MACRO CHOICE
  localparam int unsigned FLOP_LIMIT = 4096;  // largest array kept in flops
  localparam int unsigned NUM_MACROS = 15;
  localparam int unsigned ADDR_PAD_W = 32;

  // Single-port macros of the platform, no write mask
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;   // Liberty area, um2
  } macro_t;

  localparam macro_t MACROS[NUM_MACROS] = '{
      '{depth: 2048, width: 39, area: 3354},
      '{depth: 256, width: 256, area: 2752},
      '{depth: 256, width: 128, area: 1376},
      '{depth: 256, width: 64, area: 688},
      '{depth: 256, width: 34, area: 366},
      '{depth: 256, width: 32, area: 344},
      '{depth: 128, width: 64, area: 344},
      '{depth: 64, width: 256, area: 1518},
      '{depth: 64, width: 28, area: 76},
      '{depth: 64, width: 25, area: 68},
      '{depth: 64, width: 21, area: 57},
      '{depth: 64, width: 22, area: 60},
      '{depth: 64, width: 20, area: 54},
      '{depth: 32, width: 46, area: 62},
      '{depth: 512, width: 8, area: 172}
  };

  function automatic int unsigned tile_count(int unsigned tile_depth, int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  // Least total area, then fewest macros
  function automatic int unsigned best_macro();
    int unsigned best;
    int unsigned best_count;
    int unsigned count;
    best = 0;
    best_count = tile_count(MACROS[0].depth, MACROS[0].width);
    for (int unsigned index = 1; index < NUM_MACROS; index++) begin
      count = tile_count(MACROS[index].depth, MACROS[index].width);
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
      if (enable) begin
        if (write) begin
          mem[addr] <= write_data;
        end else begin
          read_data <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO = best_macro();
    localparam int unsigned TILE_DEPTH = MACROS[MACRO].depth;
    localparam int unsigned TILE_WIDTH = MACROS[MACRO].width;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    // ADDRESS SPLIT
    logic [ADDR_PAD_W-1:0] addr_wide;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [PADDED_W-1:0] padded_write_data;
    logic [ROWS-1:0] row_enable;
    logic [PADDED_W-1:0] row_read_data[2**ROW_W];

    assign addr_wide = ADDR_PAD_W'(addr);
    assign tile_addr = TILE_ADDR_W'(addr_wide);
    assign row = ROW_W'(addr_wide >> TILE_ADDR_W);
    assign padded_write_data = PADDED_W'(write_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row_enable
      assign row_enable[r] = enable && row == ROW_W'(r);
    end

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_write_data;
        logic [TILE_WIDTH-1:0] tile_read_data;

        assign tile_write_data = padded_write_data[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_read_data[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_read_data;

        // Arms in the order of MACROS
        case (MACRO)
          0: begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          1: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          2: begin : g_tile
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          3: begin : g_tile
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          4: begin : g_tile
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          5: begin : g_tile
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          6: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          7: begin : g_tile
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          8: begin : g_tile
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          9: begin : g_tile
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          10: begin : g_tile
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          11: begin : g_tile
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          12: begin : g_tile
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          13: begin : g_tile
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          default:
          begin : g_tile
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[r]),
                .we_in  (write),
                .addr_in(tile_addr),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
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
    logic [ROW_W-1:0] read_row;
    logic [WIDTH-1:0] held_data;

    always_ff @(posedge clk) begin
      read_taken <= enable && !write;
      if (enable && !write) begin
        read_row <= row;
      end
      held_data <= read_data;
    end

    assign read_data = read_taken ? WIDTH'(row_read_data[read_row]) : held_data;

  end

`endif

endmodule
