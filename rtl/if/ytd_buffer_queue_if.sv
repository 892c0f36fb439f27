// Cell frees, link status and reclaim jobs between the cell buffer and the queue manager.
interface ytd_buffer_queue_if;
  import ytd_pkg::*;

  // CELL FREES, at most one per quarter per cycle
  logic [NUM_QUARTERS-1:0] free_valid;
  class_t [NUM_QUARTERS-1:0] free_class;

  // CHAIN LINK OF A TAKEN CELL NOT YET WRITTEN
  logic [NUM_PORTS-1:0] link_pending;

  // RECLAIM JOB, one chain per handshake
  logic walk_valid;
  logic walk_ready;
  cell_t walk_head_cell;
  tile_cells_t walk_cells;
  class_t walk_class;

  modport buffer(
      output free_valid,
      output free_class,
      output link_pending,
      input walk_valid,
      output walk_ready,
      input walk_head_cell,
      input walk_cells,
      input walk_class
  );

  modport queue(
      input free_valid,
      input free_class,
      input link_pending,
      output walk_valid,
      input walk_ready,
      output walk_head_cell,
      output walk_cells,
      output walk_class
  );
endinterface
