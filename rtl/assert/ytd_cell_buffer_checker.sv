// Handshake, slot and free list assertions of the cell buffer.
module ytd_cell_buffer_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] window_step,

    input logic [NUM_PORTS-1:0] port_valid,
    input logic [NUM_PORTS-1:0] port_first,
    input class_t [NUM_PORTS-1:0] port_class,
    input logic [NUM_PORTS-1:0][CELL_DATA_W-1:0] port_data,
    input logic [NUM_PORTS-1:0] take,
    input logic [NUM_PORTS-1:0] link_valid,

    input logic [NUM_QUARTERS-1:0] free_pop,
    input logic [NUM_QUARTERS-1:0] free_head_valid,
    input logic [NUM_QUARTERS-1:0] free_push,
    input logic [NUM_QUARTERS-1:0][ROW_W:0] free_rows,

    input logic [NUM_ACCS+NUM_WALKERS-1:0] follower_start_valid,
    input logic [NUM_ACCS+NUM_WALKERS-1:0] follower_start_ready,
    input cell_t [NUM_ACCS+NUM_WALKERS-1:0] follower_head_cell,
    input tile_cells_t [NUM_ACCS+NUM_WALKERS-1:0] follower_cells,
    input logic [NUM_ACCS+NUM_WALKERS-1:0] follower_free,
    input logic [NUM_ACCS+NUM_WALKERS-1:0][QUARTER_W-1:0] follower_free_quarter,
    input logic [NUM_ACCS+NUM_WALKERS-1:0] follower_word_valid,
    input logic [NUM_ACCS+NUM_WALKERS-1:0] follower_word_last
);

  localparam int unsigned NUM_FOLLOWERS = NUM_ACCS + NUM_WALKERS;

  // WRITER HANDSHAKE
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && port_valid[port] && !take[port] |=> port_valid[port])
    else $error("port %0d dropped cell_valid before the take", port);

    // Check each field on its own. A continuous assign that joined them was sampled
    // a cycle late when the inputs came from cocotb on Verilator.
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && port_valid[port] && !take[port] |=> $stable(
        port_data[port]
    ))
    else $error("port %0d changed its cell data before the take", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && port_valid[port] && !take[port] |=> $stable(
        port_first[port]
    ))
    else $error("port %0d changed cell_first before the take", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && port_valid[port] && !take[port] |=> $stable(
        port_class[port]
    ))
    else $error("port %0d changed its cell class before the take", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        take[port] |-> (window_step == 2'd0) && port_valid[port] && !link_valid[port])
    else $error("port %0d take outside its window start or over a pending link", port);
  end

  // FREE LISTS
  for (genvar quarter = 0; quarter < NUM_QUARTERS; quarter++) begin : g_quarter
    logic [NUM_FOLLOWERS-1:0] freeing;

    always_comb begin
      for (int follower = 0; follower < NUM_FOLLOWERS; follower++) begin
        freeing[follower] = follower_free[follower]
            && (follower_free_quarter[follower] == QUARTER_W'(quarter));
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) free_pop[quarter] |-> free_head_valid[quarter])
    else $error("quarter %0d popped with no free row", quarter);

    assert property (@(posedge clk) disable iff (!rst_n)
        free_rows[quarter] <= (ROW_W + 1)'(ROWS_PER_QUARTER))
    else $error("quarter %0d holds more free rows than it has", quarter);

    assert property (@(posedge clk) disable iff (!rst_n)
        free_push[quarter] |-> free_rows[quarter] < (ROW_W + 1)'(ROWS_PER_QUARTER))
    else $error("quarter %0d freed a row while every row was free", quarter);

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(freeing))
    else $error("quarter %0d freed by two slots in one cycle", quarter);
  end

  // READERS AND WALKERS
  for (genvar follower = 0; follower < NUM_FOLLOWERS; follower++) begin : g_follower
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && follower_start_valid[follower] && !follower_start_ready[follower]
        |=> follower_start_valid[follower]
            && $stable(
        follower_head_cell[follower]
    ) && $stable(
        follower_cells[follower]
    ))
    else $error("reader %0d start changed before it was taken", follower);

    assert property (@(posedge clk) disable iff (!rst_n)
        follower_start_valid[follower] && follower_start_ready[follower]
        |-> follower_cells[follower] != '0)
    else $error("reader %0d started a tile of no cells", follower);

    assert property (@(posedge clk) disable iff (!rst_n)
        follower_word_last[follower] |-> follower_word_valid[follower])
    else $error("reader %0d word_last without a word", follower);
  end

endmodule
