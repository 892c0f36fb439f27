// Dispatcher under a scheduler that commits only to an accelerator holding the credits, with
// advertised values written at any time and any credit returns, flushes and accelerator traffic.
module ytd_credit_formal
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        commit_valid,
    input logic        commit_drop,
    input acc_t        commit_acc,
    input tag_t        commit_tag,
    input tile_cells_t commit_cells,
    input logic [NUM_ACCS-1:0] flushing,
    input logic [NUM_ACCS-1:0] flush_next,
    input acc_cfg_t [NUM_ACCS-1:0] acc_cfg,

    input logic [NUM_ACCS-1:0]                   acc_tready,
    input logic [NUM_ACCS-1:0]                   credit_valid,
    input logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] credit_jobs,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] credit_cells,
    input logic [NUM_ACCS-1:0]                   acc_reset
);

  ytd_cfg_if cfg ();
  ytd_grant_if grant ();
  ytd_commit_if commit ();
  ytd_cell_rd_if cell_rd[NUM_ACCS] ();
  ytd_acc_status_if acc_status ();
  ytd_sent_if sent ();

  logic [NUM_ACCS-1:0]                    acc_tvalid;
  logic [NUM_ACCS-1:0][STREAM_DATA_W-1:0] acc_tdata;
  logic [NUM_ACCS-1:0][STREAM_KEEP_W-1:0] acc_tkeep;
  logic [NUM_ACCS-1:0]                    acc_tlast;
  count_vec_t                             events;

  ytd_dispatcher u_dispatcher (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg.unit),
      .grant       (grant.unit),
      .commit      (commit.unit),
      .cell_rd     (cell_rd),
      .acc_status  (acc_status.dispatcher),
      .sent        (sent.dispatcher),
      .acc_tvalid  (acc_tvalid),
      .acc_tready  (acc_tready),
      .acc_tdata   (acc_tdata),
      .acc_tkeep   (acc_tkeep),
      .acc_tlast   (acc_tlast),
      .credit_valid(credit_valid),
      .credit_jobs (credit_jobs),
      .credit_cells(credit_cells),
      .acc_reset   (acc_reset),
      .events      (events)
  );

  // RESET
  // Every accelerator is in a flush in the first cycle after reset, as the tracker holds it.
  logic first = 1'b1;
  logic after_reset = 1'b0;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    after_reset <= first;
  end

  always_comb begin
    assume (first == !rst_n);
    assume (!after_reset || flushing == '1);
  end

  // ADVERTISED VALUES AND FLUSHES
  // The advertised values are free inputs, so any write at any time is covered.
  assign cfg.acc_cfg = acc_cfg;
  assign acc_status.flushing = flushing;
  assign acc_status.flush_next = flush_next;

  // As in the tracker, a flush starts only in the cycle after its notice, and no notice is given
  // during a flush.
  logic [NUM_ACCS-1:0] flushing_before;
  logic [NUM_ACCS-1:0] notice_before;

  always_ff @(posedge clk) begin
    flushing_before <= flushing;
    notice_before   <= flush_next;
  end

  always_comb begin
    if (rst_n && !after_reset) begin
      assume ((flushing & ~flushing_before & ~notice_before) == '0);
      assume ((flush_next & flushing) == '0);
    end
  end

  // COMMITS
  // As in the scheduler, a commit is checked against the counters it reads, and an accelerator has
  // at most one decision in flight, so it never gets commits in two cycles in a row.
  logic last_take;
  acc_t last_acc;

  always_ff @(posedge clk) begin
    last_take <= rst_n && commit_valid && !commit_drop;
    last_acc  <= commit_acc;
  end

  assign commit.valid = commit_valid;
  assign commit.drop = commit_drop;
  assign commit.acc = commit_acc;
  assign commit.tag = commit_tag;
  assign commit.cells = commit_cells;

  always_comb begin
    if (rst_n && commit_valid && !commit_drop) begin
      assume (acc_status.job_credits[commit_acc] != '0);
      assume (CELL_COUNT_W'(commit_cells) <= acc_status.cell_credits[commit_acc]);
      assume (!last_take || last_acc != commit_acc);
    end
  end

  // INDUCTION LEMMAS
  // The counters and the clamp room of the dispatcher, as its own checker states them.
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_lemma
    logic [CELL_COUNT_W-1:0] added;

    assign added = u_dispatcher.cell_added[acc];

    p_limits_loaded :
    assert property (@(posedge clk) disable iff (!rst_n)
        after_reset
        || (u_dispatcher.job_limit[acc] == u_dispatcher.u_credit_proof_checker.loaded_jobs[acc]
        && u_dispatcher.cell_limit[acc] == u_dispatcher.u_credit_proof_checker.loaded_cells[acc]));

    p_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dispatcher.flushing_last[acc]
        || (u_dispatcher.cell_credits[acc] <= u_dispatcher.cell_limit[acc]
        && u_dispatcher.job_credits[acc] <= u_dispatcher.job_limit[acc]
        && added <= u_dispatcher.cell_limit[acc] - u_dispatcher.cell_credits[acc]
        && u_dispatcher.cell_taken[acc] <= u_dispatcher.cell_credits[acc]
        && u_dispatcher.cell_room[acc] + added
        == u_dispatcher.cell_limit[acc] - u_dispatcher.cell_credits[acc]));

    // The checker's copy of the returns in flight and of their clamps
    p_return_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dispatcher.u_credit_proof_checker.effect_valid[acc] == u_dispatcher.return_valid[acc]
        && u_dispatcher.u_credit_proof_checker.clamp_due[acc] == u_dispatcher.credit_clamp[acc]
        && (!u_dispatcher.return_valid[acc]
        || (u_dispatcher.u_credit_proof_checker.effect_jobs[acc] == u_dispatcher.return_jobs[acc]
        && u_dispatcher.u_credit_proof_checker.effect_cells[acc]
        == u_dispatcher.return_cells[acc])));

    p_zero_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_dispatcher.flushing_last[acc]
        || (u_dispatcher.job_credits[acc] == '0 && u_dispatcher.cell_credits[acc] == '0
        && !u_dispatcher.return_valid[acc] && u_dispatcher.cell_added[acc] == '0));
  end

endmodule
