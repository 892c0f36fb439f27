// One ingress port's cell writes into the cell buffer.
interface ytd_cell_wr_if;
  import ytd_pkg::*;

  // STAGED CELL, held until taken
  logic cell_valid;
  logic cell_first;  // first cell of a tile
  class_t cell_class;
  logic [CELL_DATA_W-1:0] cell_data;

  // TAKE, at a window start of the port's slot on a quarter with a free row
  logic cell_take;
  cell_t cell_id;

  modport port(
      output cell_valid,
      output cell_first,
      output cell_class,
      output cell_data,
      input cell_take,
      input cell_id
  );

  modport buffer(
      input cell_valid,
      input cell_first,
      input cell_class,
      input cell_data,
      output cell_take,
      output cell_id
  );
endinterface
