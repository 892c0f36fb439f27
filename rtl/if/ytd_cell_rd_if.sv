// One egress engine's cell reads from the cell buffer.
interface ytd_cell_rd_if;
  import ytd_pkg::*;

  // TILE TO READ
  logic start_valid;
  logic start_ready;
  cell_t start_head_cell;
  tile_cells_t start_cells;
  class_t start_class;

  // FIFO SPACE: room means four more words can be taken after those already issued
  logic room;
  logic cell_issue;  // one cell committed, its four words follow

  // WORDS, in order
  logic word_valid;
  logic [STREAM_DATA_W-1:0] word_data;
  logic word_last;  // last word of the tile's last cell

  modport engine(
      output start_valid,
      input start_ready,
      output start_head_cell,
      output start_cells,
      output start_class,
      output room,
      input cell_issue,
      input word_valid,
      input word_data,
      input word_last
  );

  modport buffer(
      input start_valid,
      output start_ready,
      input start_head_cell,
      input start_cells,
      input start_class,
      input room,
      output cell_issue,
      output word_valid,
      output word_data,
      output word_last
  );
endinterface
