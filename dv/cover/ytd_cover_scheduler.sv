// Functional cover points of the scheduler's decisions, taken at its ports.
module ytd_cover_scheduler
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       commit_valid,
    input logic       commit_drop,
    input acc_t       commit_acc,
    input class_t     commit_class,
    input count_vec_t events
);

  // DISPATCH PER ACCELERATOR
  int unsigned dispatch_acc;
  int unsigned dispatch_class;

  covergroup cg_dispatch;
    option.per_instance = 1;
    acc: coverpoint dispatch_acc {bins acc[] = {[0 : NUM_ACCS - 1]};}
    tile_class: coverpoint dispatch_class {bins tile_class[] = {[0 : NUM_CLASSES - 1]};}
    acc_class: cross acc, tile_class;
  endgroup

  // LATE POLICY
  logic late_dispatch;
  logic late_drop;

  covergroup cg_late;
    option.per_instance = 1;
    late_dispatch: coverpoint late_dispatch {bins run = {1'b1};}
    late_drop: coverpoint late_drop {bins dropped = {1'b1};}
  endgroup

  cg_dispatch dispatch = new();
  cg_late late = new();

  always @(posedge clk) begin
    if (rst_n) begin
      if (commit_valid && !commit_drop) begin
        dispatch_acc = 32'(commit_acc);
        dispatch_class = 32'(commit_class);
        dispatch.sample();
      end

      late_dispatch = events[CNT_LATE_DISPATCH] != '0;
      late_drop = events[CNT_LATE_DROP] != '0;
      if (late_dispatch || late_drop) late.sample();
    end
  end

endmodule
