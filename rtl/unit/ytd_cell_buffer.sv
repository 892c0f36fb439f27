// Sixteen rotating single-port banks with quarter free lists, cell chains, egress readers and reclaim walkers.
module ytd_cell_buffer
  import ytd_pkg::*;
#(
    // Rows of each bank. A layout of the buffer alone may take fewer, the shipped build never does.
    parameter int unsigned BANK_ROWS = ROWS_PER_QUARTER
) (
    input logic clk,
    input logic rst_n,

    ytd_cell_wr_if.buffer      cell_wr     [NUM_PORTS],
    ytd_cell_rd_if.buffer      cell_rd     [ NUM_ACCS],
    ytd_buffer_queue_if.buffer buffer_queue
);

  localparam int unsigned NUM_FOLLOWERS = NUM_ACCS + NUM_WALKERS;
  localparam int unsigned PHASE_W = $clog2(NUM_SLOTS);
  localparam int unsigned STEP_W = $clog2(WORDS_PER_CELL);
  localparam int unsigned WRITER_SPACING = NUM_SLOTS / NUM_PORTS;

  // Writers hold slots 0, 4, 8 and 12, followers (readers, then walkers) the rest in order.
  // A build with fewer readers leaves the last slots idle.
  localparam int unsigned FOLLOWER_SLOT[NUM_SLOTS-NUM_PORTS] = '{
      1, 2, 3, 5, 6, 7, 9, 10, 11, 13, 14, 15
  };

  logic [PHASE_W-1:0] phase;
  logic [STEP_W-1:0] window_step;  // step of the writers' windows
  logic writer_window;
  logic [NUM_PORTS-1:0][QUARTER_W-1:0] writer_quarter;

  // SLOT ROTATION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assign window_step   = phase[STEP_W-1:0];
  assign writer_window = window_step == '0;

  // PORT UNPACK
  logic [NUM_PORTS-1:0] port_valid;
  logic [NUM_PORTS-1:0] port_first;
  // The class is accounted at admission, so only the bound checker reads it here
  /* verilator lint_off UNUSEDSIGNAL */
  class_t [NUM_PORTS-1:0] port_class;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0][CELL_DATA_W-1:0] port_data;
  logic [NUM_PORTS-1:0] take;
  cell_t [NUM_PORTS-1:0] take_cell;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_unpack
    assign port_valid[port] = cell_wr[port].cell_valid;
    assign port_first[port] = cell_wr[port].cell_first;
    assign port_class[port] = cell_wr[port].cell_class;
    assign port_data[port] = cell_wr[port].cell_data;
    assign cell_wr[port].cell_take = take[port];
    assign cell_wr[port].cell_id = take_cell[port];
  end

  // FREE LISTS
  logic [NUM_QUARTERS-1:0] free_pop;
  logic [NUM_QUARTERS-1:0] free_head_valid;
  logic [NUM_QUARTERS-1:0][ROW_W-1:0] free_head_row;
  logic [NUM_QUARTERS-1:0] free_push;
  logic [NUM_QUARTERS-1:0][ROW_W-1:0] free_push_row;
  class_t [NUM_QUARTERS-1:0] free_push_class;
  // Free row counts are observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_QUARTERS-1:0][ROW_W:0] free_rows;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar quarter = 0; quarter < NUM_QUARTERS; quarter++) begin : g_free_list
    ytd_cell_buffer_free_list u_free_list (
        .clk       (clk),
        .rst_n     (rst_n),
        .pop       (free_pop[quarter]),
        .head_valid(free_head_valid[quarter]),
        .head_row  (free_head_row[quarter]),
        .push      (free_push[quarter]),
        .push_row  (free_push_row[quarter]),
        .free_rows (free_rows[quarter])
    );
  end

  // WRITER TAKES
  always_comb begin
    free_pop = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      writer_quarter[port] = QUARTER_W'(port) + phase[PHASE_W-1:STEP_W];
      take[port] = writer_window && port_valid[port] && free_head_valid[writer_quarter[port]];
      take_cell[port] = {free_head_row[writer_quarter[port]], writer_quarter[port]};
      if (take[port]) begin
        free_pop[writer_quarter[port]] = 1'b1;
      end
    end
  end

  // WRITER WINDOWS
  logic [NUM_PORTS-1:0] writer_active;
  logic [NUM_PORTS-1:0][ROW_W-1:0] writer_row;
  logic [NUM_PORTS-1:0][WORDS_PER_CELL-1:1][STREAM_DATA_W-1:0] writer_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_active <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (take[port]) begin
          writer_active[port] <= 1'b1;
        end else if (window_step == STEP_W'(WORDS_PER_CELL - 1)) begin
          writer_active[port] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (take[port]) begin
        writer_row[port] <= free_head_row[writer_quarter[port]];
        for (int word = 1; word < WORDS_PER_CELL; word++) begin
          writer_words[port][word] <= port_data[port][word*STREAM_DATA_W+:STREAM_DATA_W];
        end
      end
    end
  end

  // CHAIN LINKS
  logic [NUM_PORTS-1:0] link_valid;
  cell_t [NUM_PORTS-1:0] link_prev;
  cell_t [NUM_PORTS-1:0] link_next;
  cell_t [NUM_PORTS-1:0] last_cell;
  logic chain_write;
  cell_t chain_write_prev;
  cell_t chain_write_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= '0;
      link_prev  <= '0;
      link_next  <= '0;
      last_cell  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (take[port]) begin
          last_cell[port]  <= take_cell[port];
          link_prev[port]  <= last_cell[port];
          link_next[port]  <= take_cell[port];
          link_valid[port] <= !port_first[port] && (port != 0);
        end else if (window_step == STEP_W'(port)) begin
          link_valid[port] <= 1'b0;
        end
      end
    end
  end

  // Writer k links in cycle k of its window, so the chain RAMs see one write per cycle
  always_comb begin
    chain_write = 1'b0;
    chain_write_prev = last_cell[0];
    chain_write_next = take_cell[0];
    if (writer_window) begin
      chain_write = take[0] && !port_first[0];
    end else begin
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (window_step == STEP_W'(port)) begin
          chain_write = link_valid[port];
          chain_write_prev = link_prev[port];
          chain_write_next = link_next[port];
        end
      end
    end
  end

  assign buffer_queue.link_pending = link_valid;

  // FOLLOWERS
  logic [NUM_FOLLOWERS-1:0] follower_start_valid;
  logic [NUM_FOLLOWERS-1:0] follower_start_ready;
  cell_t [NUM_FOLLOWERS-1:0] follower_head_cell;
  tile_cells_t [NUM_FOLLOWERS-1:0] follower_cells;
  class_t [NUM_FOLLOWERS-1:0] follower_class;
  logic [NUM_FOLLOWERS-1:0] follower_room;
  logic [NUM_FOLLOWERS-1:0] follower_bank_read;
  logic [NUM_FOLLOWERS-1:0][ROW_W-1:0] follower_bank_row;
  logic [NUM_FOLLOWERS-1:0] follower_chain_read;
  logic [NUM_FOLLOWERS-1:0][ROW_W-1:0] follower_chain_row;
  logic [NUM_FOLLOWERS-1:0] follower_free;
  logic [NUM_FOLLOWERS-1:0][QUARTER_W-1:0] follower_free_quarter;
  logic [NUM_FOLLOWERS-1:0][ROW_W-1:0] follower_free_row;
  class_t [NUM_FOLLOWERS-1:0] follower_free_class;
  // Walkers issue no words, so their upper bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_FOLLOWERS-1:0] follower_issue;
  logic [NUM_FOLLOWERS-1:0] follower_word_valid;
  logic [NUM_FOLLOWERS-1:0][STREAM_DATA_W-1:0] follower_word_data;
  logic [NUM_FOLLOWERS-1:0] follower_word_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0][STREAM_DATA_W-1:0] bank_data;
  cell_t [NUM_QUARTERS-1:0] chain_data;

  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_reader_unpack
    assign follower_start_valid[acc] = cell_rd[acc].start_valid;
    assign follower_head_cell[acc] = cell_rd[acc].start_head_cell;
    assign follower_cells[acc] = cell_rd[acc].start_cells;
    assign follower_class[acc] = cell_rd[acc].start_class;
    assign follower_room[acc] = cell_rd[acc].room;
    assign cell_rd[acc].start_ready = follower_start_ready[acc];
    assign cell_rd[acc].cell_issue = follower_issue[acc];
    assign cell_rd[acc].word_valid = follower_word_valid[acc];
    assign cell_rd[acc].word_data = follower_word_data[acc];
    assign cell_rd[acc].word_last = follower_word_last[acc];
  end

  // Reclaim jobs go to the lowest idle walker
  logic [NUM_WALKERS-1:0] walker_pick;

  always_comb begin
    walker_pick = '0;
    for (int walker = NUM_WALKERS - 1; walker >= 0; walker--) begin
      if (follower_start_ready[NUM_ACCS+walker]) begin
        walker_pick = '0;
        walker_pick[walker] = 1'b1;
      end
    end
  end

  assign buffer_queue.walk_ready = |follower_start_ready[NUM_FOLLOWERS-1:NUM_ACCS];

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker_jobs
    assign follower_start_valid[NUM_ACCS+walker] = buffer_queue.walk_valid && walker_pick[walker];
    assign follower_head_cell[NUM_ACCS+walker] = buffer_queue.walk_head_cell;
    assign follower_cells[NUM_ACCS+walker] = buffer_queue.walk_cells;
    assign follower_class[NUM_ACCS+walker] = buffer_queue.walk_class;
    assign follower_room[NUM_ACCS+walker] = 1'b1;
  end

  for (genvar follower = 0; follower < NUM_FOLLOWERS; follower++) begin : g_follower
    ytd_cell_buffer_reader #(
        .SLOT     (FOLLOWER_SLOT[follower]),
        .READ_DATA(follower < NUM_ACCS)
    ) u_reader (
        .clk            (clk),
        .rst_n          (rst_n),
        .phase          (phase),
        .start_valid    (follower_start_valid[follower]),
        .start_ready    (follower_start_ready[follower]),
        .start_head_cell(follower_head_cell[follower]),
        .start_cells    (follower_cells[follower]),
        .start_class    (follower_class[follower]),
        .room           (follower_room[follower]),
        .cell_issue     (follower_issue[follower]),
        .bank_read      (follower_bank_read[follower]),
        .bank_row       (follower_bank_row[follower]),
        .bank_data      (bank_data),
        .chain_read     (follower_chain_read[follower]),
        .chain_row      (follower_chain_row[follower]),
        .chain_data     (chain_data),
        .free_valid     (follower_free[follower]),
        .free_quarter   (follower_free_quarter[follower]),
        .free_row       (follower_free_row[follower]),
        .free_class     (follower_free_class[follower]),
        .word_valid     (follower_word_valid[follower]),
        .word_data      (follower_word_data[follower]),
        .word_last      (follower_word_last[follower])
    );
  end

  // QUARTER ACCESS
  // One follower at most starts and one ends a window on each quarter per cycle, so plain OR muxes select it.
  logic [NUM_QUARTERS-1:0] chain_read;
  logic [NUM_QUARTERS-1:0][ROW_W-1:0] chain_read_row;

  always_comb begin
    chain_read = '0;
    chain_read_row = '0;
    free_push = '0;
    free_push_row = '0;
    free_push_class = '0;
    for (int follower = 0; follower < NUM_FOLLOWERS; follower++) begin
      for (int quarter = 0; quarter < NUM_QUARTERS; quarter++) begin
        if (follower_chain_read[follower]
            && (QUARTER_W'((PHASE_W'(FOLLOWER_SLOT[follower]) + phase) >> STEP_W) == QUARTER_W'(quarter))) begin
          chain_read[quarter] = 1'b1;
          chain_read_row[quarter] |= follower_chain_row[follower];
        end
        if (follower_free[follower] && (follower_free_quarter[follower] == QUARTER_W'(quarter))) begin
          free_push[quarter] = 1'b1;
          free_push_row[quarter] |= follower_free_row[follower];
          free_push_class[quarter] |= follower_free_class[follower];
        end
      end
    end
  end

  assign buffer_queue.free_valid = free_push;
  assign buffer_queue.free_class = free_push_class;

  // CHAIN RAMS
  for (genvar quarter = 0; quarter < NUM_QUARTERS; quarter++) begin : g_chain
    ytd_ram_1r1w #(
        .DEPTH(ROWS_PER_QUARTER),
        .WIDTH(CELL_W)
    ) u_chain (
        .clk       (clk),
        .write     (chain_write && (chain_write_prev[QUARTER_W-1:0] == QUARTER_W'(quarter))),
        .write_addr(chain_write_prev[CELL_W-1:QUARTER_W]),
        .write_data(chain_write_next),
        .read      (chain_read[quarter]),
        .read_addr (chain_read_row[quarter]),
        .read_data (chain_data[quarter])
    );
  end

  // SLOT REQUESTS
  logic [NUM_SLOTS-1:0] slot_enable;
  logic [NUM_SLOTS-1:0] slot_write;
  logic [NUM_SLOTS-1:0][ROW_W-1:0] slot_row;
  logic [NUM_SLOTS-1:0][STREAM_DATA_W-1:0] slot_word;

  always_comb begin
    slot_enable = '0;
    slot_write = '0;
    slot_row = '0;
    slot_word = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      slot_enable[WRITER_SPACING*port] = writer_window ? take[port] : writer_active[port];
      slot_write[WRITER_SPACING*port] = 1'b1;
      slot_row[WRITER_SPACING*port] = writer_window ? free_head_row[writer_quarter[port]] : writer_row[port];
      slot_word[WRITER_SPACING*port] = port_data[port][STREAM_DATA_W-1:0];
      for (int word = 1; word < WORDS_PER_CELL; word++) begin
        if (window_step == STEP_W'(word)) begin
          slot_word[WRITER_SPACING*port] = writer_words[port][word];
        end
      end
    end
    for (int follower = 0; follower < NUM_FOLLOWERS; follower++) begin
      slot_enable[FOLLOWER_SLOT[follower]] = follower_bank_read[follower];
      slot_row[FOLLOWER_SLOT[follower]] = follower_bank_row[follower];
    end
  end

  // BANKS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [PHASE_W-1:0] owner;

    assign owner = PHASE_W'(bank) - phase;

    ytd_ram_1rw #(
        .DEPTH(BANK_ROWS),
        .WIDTH(STREAM_DATA_W)
    ) u_bank (
        .clk       (clk),
        .enable    (slot_enable[owner]),
        .write     (slot_write[owner]),
        .addr      (slot_row[owner][$clog2(BANK_ROWS)-1:0]),
        .write_data(slot_word[owner]),
        .read_data (bank_data[bank])
    );
  end

endmodule
