// Class buffer reservation between the admission arbiter and the queue manager.
interface ytd_reserve_if;
  import ytd_pkg::*;

  // REQUEST, answered in the next cycle
  logic req_valid;
  class_t req_class;
  tile_cells_t req_cells;

  logic resp_valid;
  admit_status_e resp_status;  // ADMIT_OK, ADMIT_CLASS_LIMIT or ADMIT_NO_ROOM

  // RELEASE OF A WHOLE RESERVATION, taken every cycle
  logic release_valid;
  class_t release_class;
  tile_cells_t release_cells;

  modport tracker(
      output req_valid,
      output req_class,
      output req_cells,
      input resp_valid,
      input resp_status,
      output release_valid,
      output release_class,
      output release_cells
  );

  modport queue(
      input req_valid,
      input req_class,
      input req_cells,
      output resp_valid,
      output resp_status,
      input release_valid,
      input release_class,
      input release_cells
  );
endinterface
