// Scheduler with drop shown only under commit valid, as every commit consumer reads it.
module ytd_scheduler_commit_harness
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ytd_cfg_if.unit             cfg,
    ytd_head_if.scheduler       head,
    ytd_acc_status_if.scheduler acc_status,
    ytd_status_if.scheduler     status,

    output logic        commit_valid,
    output logic        commit_drop,
    output logic        commit_late,
    output acc_t        commit_acc,
    output stream_t     commit_stream,
    output tag_t        commit_tag,
    output cell_t       commit_head_cell,
    output tile_cells_t commit_cells,
    output class_t      commit_class,

    output count_vec_t events
);

  ytd_commit_if commit ();

  ytd_scheduler u_scheduler (
      .clk       (clk),
      .rst_n     (rst_n),
      .now_reset ('0),
      .cfg       (cfg),
      .head      (head),
      .acc_status(acc_status),
      .status    (status),
      .commit    (commit),
      .events    (events)
  );

  assign commit_valid = commit.valid;
  assign commit_drop = commit.valid && commit.drop;
  assign commit_late = commit.late;
  assign commit_acc = commit.acc;
  assign commit_stream = commit.stream;
  assign commit_tag = commit.tag;
  assign commit_head_cell = commit.head_cell;
  assign commit_cells = commit.cells;
  assign commit_class = commit.tile_class;

endmodule
