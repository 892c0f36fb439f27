// Scheduler commits, taken by the queue manager, the tracker and the dispatcher in the same cycle.
interface ytd_commit_if;
  import ytd_pkg::*;

  logic valid;
  logic drop;  // late head dropped under the stream's late policy
  logic late;
  acc_t acc;
  stream_t stream;
  tag_t tag;
  cell_t head_cell;
  tile_cells_t cells;
  class_t tile_class;

  modport scheduler(
      output valid,
      output drop,
      output late,
      output acc,
      output stream,
      output tag,
      output head_cell,
      output cells,
      output tile_class
  );

  modport unit(
      input valid,
      input drop,
      input late,
      input acc,
      input stream,
      input tag,
      input head_cell,
      input cells,
      input tile_class
  );
endinterface
