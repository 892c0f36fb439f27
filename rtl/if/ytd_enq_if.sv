// One ingress port's hand-over of a written tile, or of a malformed one, to the queue manager.
interface ytd_enq_if;
  import ytd_pkg::*;

  // ENQUEUE OF A COMPLETE TILE
  logic enq_valid;
  logic enq_ready;
  tag_t enq_tag;
  cell_t enq_head_cell;

  // MALFORMED TILE: written cells to reclaim, unwritten reservation released at once
  logic abort_valid;
  logic abort_ready;
  class_t abort_class;
  cell_t abort_head_cell;
  tile_cells_t abort_written;
  tile_cells_t abort_unwritten;

  modport port(
      output enq_valid,
      input enq_ready,
      output enq_tag,
      output enq_head_cell,
      output abort_valid,
      input abort_ready,
      output abort_class,
      output abort_head_cell,
      output abort_written,
      output abort_unwritten
  );

  modport queue(
      input enq_valid,
      output enq_ready,
      input enq_tag,
      input enq_head_cell,
      input abort_valid,
      output abort_ready,
      input abort_class,
      input abort_head_cell,
      input abort_written,
      input abort_unwritten
  );
endinterface
