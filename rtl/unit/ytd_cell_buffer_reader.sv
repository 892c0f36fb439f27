// Chain follower on one slot, reading cells to an egress engine or only freeing them for reclaim.
module ytd_cell_buffer_reader
  import ytd_pkg::*;
#(
    parameter int unsigned SLOT = 1,
    parameter bit READ_DATA = 1'b1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [$clog2(NUM_SLOTS)-1:0] phase,

    // TILE START
    input  logic        start_valid,
    output logic        start_ready,
    input  cell_t       start_head_cell,
    input  tile_cells_t start_cells,
    input  class_t      start_class,

    // ISSUE
    input  logic room,
    output logic cell_issue,

    // BANK READ OF THE OWNED BANK
    output logic                                    bank_read,
    output logic [    ROW_W-1:0]                    bank_row,
    // A walker reads no data
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_BANKS-1:0][STREAM_DATA_W-1:0] bank_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // CHAIN READ ON THE WINDOW QUARTER
    output logic                     chain_read,
    output logic  [       ROW_W-1:0] chain_row,
    input  cell_t [NUM_QUARTERS-1:0] chain_data,

    // FREE AT THE WINDOW END
    output logic                   free_valid,
    output logic   [QUARTER_W-1:0] free_quarter,
    output logic   [    ROW_W-1:0] free_row,
    output class_t                 free_class,

    // WORDS
    output logic                     word_valid,
    output logic [STREAM_DATA_W-1:0] word_data,
    output logic                     word_last
);

  logic [$clog2(NUM_SLOTS)-1:0] bank_now;
  logic window_start;
  logic [QUARTER_W-1:0] quarter_now;

  logic busy;
  logic next_wait;  // chain read in flight for the next cell
  cell_t current_cell;
  tile_cells_t remaining;
  class_t tile_class;
  logic issue;

  logic win_active;
  logic [1:0] win_step;
  logic [ROW_W-1:0] win_row;
  logic [QUARTER_W-1:0] win_quarter;
  class_t win_class;
  /* verilator lint_off UNUSEDSIGNAL */
  logic win_last;  // unused by a walker
  /* verilator lint_on UNUSEDSIGNAL */

  // SLOT POSITION
  assign bank_now = $bits(bank_now)'(SLOT) + phase;
  assign window_start = bank_now[1:0] == 2'd0;
  assign quarter_now = bank_now[3:2];

  // TILE STATE
  assign start_ready = !busy;
  assign issue = busy && !next_wait && window_start && (quarter_now == current_cell[QUARTER_W-1:0])
      && (room || !READ_DATA);
  assign cell_issue = issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      next_wait <= 1'b0;
      current_cell <= '0;
      remaining <= '0;
      tile_class <= '0;
    end else begin
      if (start_valid && start_ready) begin
        busy <= 1'b1;
        current_cell <= start_head_cell;
        remaining <= start_cells;
        tile_class <= start_class;
      end else if (issue) begin
        remaining <= remaining - 1'b1;
        if (remaining == tile_cells_t'(1)) begin
          busy <= 1'b0;
        end else begin
          next_wait <= 1'b1;
        end
      end else if (next_wait && win_step == 2'd1) begin
        current_cell <= chain_data[win_quarter];
        next_wait <= 1'b0;
      end
    end
  end

  // WINDOW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_active <= 1'b0;
      win_step <= '0;
      win_row <= '0;
      win_quarter <= '0;
      win_class <= '0;
      win_last <= 1'b0;
    end else begin
      if (issue) begin
        win_active <= 1'b1;
        win_step <= 2'd1;
        win_row <= current_cell[CELL_W-1:QUARTER_W];
        win_quarter <= current_cell[QUARTER_W-1:0];
        win_class <= tile_class;
        win_last <= remaining == tile_cells_t'(1);
      end else if (win_active) begin
        win_step <= win_step + 1'b1;
        if (win_step == 2'd3) begin
          win_active <= 1'b0;
        end
      end
    end
  end

  // The last cell's next pointer is never read, because its chain row may never have been written
  assign chain_read = issue && (remaining != tile_cells_t'(1));
  assign chain_row = current_cell[CELL_W-1:QUARTER_W];

  assign free_valid = win_active && (win_step == 2'd3);
  assign free_quarter = win_quarter;
  assign free_row = win_row;
  assign free_class = win_class;

  // BANK READS AND WORDS
  if (READ_DATA) begin : g_data
    logic read_valid;
    logic [$clog2(NUM_BANKS)-1:0] read_bank;
    logic read_last;

    assign bank_read = issue || win_active;
    assign bank_row  = issue ? current_cell[CELL_W-1:QUARTER_W] : win_row;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_valid <= 1'b0;
        read_bank  <= '0;
        read_last  <= 1'b0;
        word_valid <= 1'b0;
        word_last  <= 1'b0;
      end else begin
        read_valid <= bank_read;
        read_bank  <= bank_now;
        read_last  <= win_active && win_last && (win_step == 2'd3);
        word_valid <= read_valid;
        word_last  <= read_valid && read_last;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid) begin
        word_data <= bank_data[read_bank];
      end
    end
  end else begin : g_no_data
    assign bank_read  = 1'b0;
    assign bank_row   = '0;
    assign word_valid = 1'b0;
    assign word_data  = '0;
    assign word_last  = 1'b0;
  end

endmodule
