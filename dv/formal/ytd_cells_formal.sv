// Cell buffer under ports that write whole tiles and followers that start each written tile once.
module ytd_cells_formal
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] cell_valid,
    input logic [NUM_PORTS-1:0] finish,

    input logic        [NUM_ACCS-1:0] start_valid,
    input cell_t       [NUM_ACCS-1:0] start_head_cell,
    input tile_cells_t [NUM_ACCS-1:0] start_cells,
    input logic        [NUM_ACCS-1:0] room,

    input logic        walk_valid,
    input cell_t       walk_head_cell,
    input tile_cells_t walk_cells
);

  localparam int unsigned LENGTH_W = CELL_COUNT_W;

  ytd_cell_wr_if cell_wr[NUM_PORTS] ();
  ytd_cell_rd_if cell_rd[NUM_ACCS] ();
  ytd_buffer_queue_if buffer_queue ();

  ytd_cell_buffer u_cell_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .cell_wr     (cell_wr),
      .cell_rd     (cell_rd),
      .buffer_queue(buffer_queue)
  );

  // RESET
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (first == !rst_n);
  end

  // PORTS
  logic [NUM_PORTS-1:0] open;  // a tile is being written
  cell_t [NUM_PORTS-1:0] open_head;
  logic [NUM_PORTS-1:0][LENGTH_W-1:0] open_length;
  logic [NUM_PORTS-1:0] take;
  cell_t [NUM_PORTS-1:0] take_cell;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign cell_wr[port].cell_valid = cell_valid[port];
    assign cell_wr[port].cell_first = !open[port];
    assign cell_wr[port].cell_class = '0;
    assign cell_wr[port].cell_data = '0;
    assign take[port] = cell_wr[port].cell_take;
    assign take_cell[port] = cell_wr[port].cell_id;
  end

  // FOLLOWERS
  logic [NUM_ACCS-1:0] start_ready;
  logic walk_ready;

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_reader
    assign cell_rd[acc].start_valid = start_valid[acc];
    assign cell_rd[acc].start_head_cell = start_head_cell[acc];
    assign cell_rd[acc].start_cells = start_cells[acc];
    assign cell_rd[acc].start_class = '0;
    assign cell_rd[acc].room = room[acc];
    assign start_ready[acc] = cell_rd[acc].start_ready;
  end

  assign buffer_queue.walk_valid = walk_valid;
  assign buffer_queue.walk_head_cell = walk_head_cell;
  assign buffer_queue.walk_cells = walk_cells;
  assign buffer_queue.walk_class = '0;
  assign walk_ready = buffer_queue.walk_ready;

  // WRITTEN TILES
  // A port closes its tile once the link of its last cell is written, as the queue manager
  // takes an enqueue or abort only then. A closed tile waits, keyed by its head cell, until
  // one follower starts it with its full length.
  logic [NUM_CELLS-1:0] waiting;
  logic [NUM_CELLS-1:0][LENGTH_W-1:0] length;
  logic [NUM_ACCS:0] started;
  cell_t [NUM_ACCS:0] started_head;

  assign started = {walk_valid && walk_ready, start_valid & start_ready};
  assign started_head = {walk_head_cell, start_head_cell};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      open_head <= '0;
      open_length <= '0;
      waiting <= '0;
      length <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (take[port]) begin
          open[port] <= 1'b1;
          open_length[port] <= open[port] ? open_length[port] + 1'b1 : LENGTH_W'(1);
          if (!open[port]) begin
            open_head[port] <= take_cell[port];
          end
        end
        if (finish[port]) begin
          open[port] <= 1'b0;
          waiting[open_head[port]] <= 1'b1;
          length[open_head[port]] <= open_length[port];
        end
      end
      for (int follower = 0; follower <= NUM_ACCS; follower++) begin
        if (started[follower]) begin
          waiting[started_head[follower]] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        assume (!finish[port] || (open[port] && !take[port] && !buffer_queue.link_pending[port]));
      end
      for (int acc = 0; acc < NUM_ACCS; acc++) begin
        assume (!start_valid[acc] || (waiting[start_head_cell[acc]]
            && start_cells[acc] == tile_cells_t'(length[start_head_cell[acc]])));
      end
      assume (!walk_valid || (waiting[walk_head_cell]
          && walk_cells == tile_cells_t'(length[walk_head_cell])));
      for (int one = 0; one <= NUM_ACCS; one++) begin
        for (int other = one + 1; other <= NUM_ACCS; other++) begin
          assume (!(started[one] && started[other] && started_head[one] == started_head[other]));
        end
      end
    end
  end

endmodule
