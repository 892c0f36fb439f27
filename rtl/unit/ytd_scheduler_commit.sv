// Scheduler winner fetch, drop scan and commit, with the counter events of each commit.
module ytd_scheduler_commit
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input head_t [NUM_STREAMS-1:0] head,
    input logic drop_room,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits,
    input logic [NUM_ACCS-1:0] turn_open,  // turn conditions other than a decision in the pipeline

    output logic [NUM_STREAMS-1:0] taken,  // head leaving with the commit on the bus
    input logic [NUM_STREAMS-1:0] drop_flag,
    input logic [NUM_STREAMS-1:0] snap_late,
    input logic [NUM_STREAMS-1:0] snap_late_drop,
    input tag_t [NUM_STREAMS-1:0] snap_tag,

    input logic    [NUM_CLASSES-1:0] winner_valid,
    input stream_t [NUM_CLASSES-1:0] winner_stream,
    input tag_t    [NUM_CLASSES-1:0] winner_tag,
    input logic    [NUM_CLASSES-1:0] runner_valid,
    input stream_t [NUM_CLASSES-1:0] runner_stream,
    input tag_t    [NUM_CLASSES-1:0] runner_tag,

    input acc_t fetch_acc,  // accelerator of the winner fetch
    input acc_t check_acc,
    input logic [NUM_CLASSES-1:0] serve,
    input class_t served,

    output logic [NUM_CLASSES-1:0] use_second,
    output logic [NUM_CLASSES-1:0] dispatch_class,
    output logic                   dispatch,

    ytd_commit_if.scheduler commit,
    output count_vec_t events
);

  // WINNER FETCH
  // The tile fields of both candidates of each class are read here, so the commit muxes
  // registers only.
  typedef struct packed {
    logic current;  // still at the head of its stream
    stream_t stream;
    tag_t tag;
    tile_cells_t cells;
    cell_t head_cell;
    logic late;
  } candidate_t;

  // Each candidate is checked against the head file of this cycle and the commit on the bus.
  logic [NUM_STREAMS-1:0] open_head;  // head valid, not taken and not to be dropped

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_open
    assign open_head[stream] = head[stream].valid && !taken[stream] && !drop_flag[stream];
  end

  logic [NUM_CLASSES-1:0] winner_open;
  logic [NUM_CLASSES-1:0] runner_open;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_open_class
    assign winner_open[class_index] = winner_valid[class_index]
        && open_head[winner_stream[class_index]]
        && (head[winner_stream[class_index]].tag == winner_tag[class_index]);
    assign runner_open[class_index] = runner_valid[class_index]
        && open_head[runner_stream[class_index]]
        && (head[runner_stream[class_index]].tag == runner_tag[class_index]);
  end

  candidate_t [NUM_CLASSES-1:0] class_first;
  candidate_t [NUM_CLASSES-1:0] class_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_first  <= '0;
      class_second <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_first[class_index] <= '{
            current: winner_open[class_index],
            stream: winner_stream[class_index],
            tag: winner_tag[class_index],
            cells: head[winner_stream[class_index]].cells,
            head_cell: head[winner_stream[class_index]].head_cell,
            late: snap_late[winner_stream[class_index]]
        };
        class_second[class_index] <= '{
            current: runner_open[class_index],
            stream: runner_stream[class_index],
            tag: runner_tag[class_index],
            cells: head[runner_stream[class_index]].cells,
            head_cell: head[runner_stream[class_index]].head_cell,
            late: snap_late[runner_stream[class_index]]
        };
      end
    end
  end

  // DROP SCAN
  // Streams after the last drop are scanned first, so no stream holds the drop path.
  logic [NUM_STREAMS-1:0] drop_after;  // streams above the last one dropped
  logic [NUM_STREAMS-1:0] drop_upper;
  logic drop_any;
  stream_t drop_first;
  stream_t drop_first_upper;
  logic drop_pick_valid;
  stream_t drop_pick_stream;
  logic [NUM_STREAMS-1:0] drop_pick_mask;  // one-hot of the picked stream
  logic [NUM_STREAMS-1:0] drop_ready;  // flagged, same tile as in the snapshot, not taken
  logic drop_late;
  logic drop_go;

  assign drop_upper = drop_flag & drop_after;
  assign drop_any   = drop_flag != '0;

  always_comb begin
    drop_first = '0;
    drop_first_upper = '0;
    for (int stream = NUM_STREAMS - 1; stream >= 0; stream--) begin
      if (drop_flag[stream]) begin
        drop_first = stream_t'(stream);
      end
      if (drop_upper[stream]) begin
        drop_first_upper = stream_t'(stream);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_pick_valid <= 1'b0;
    end else begin
      drop_pick_valid <= drop_any;
    end
  end

  always_ff @(posedge clk) begin
    drop_pick_stream <= (drop_upper != '0) ? drop_first_upper : drop_first;
    drop_pick_mask   <= NUM_STREAMS'(1) << ((drop_upper != '0) ? drop_first_upper : drop_first);
  end

  // The picked stream is checked against the snapshot of this cycle, and the head must still hold
  // the tile that the snapshot flagged. The reclaim queue may fill with the drop on the bus, so
  // drops go out one cycle apart. Every stream is checked and the one-hot pick selects, which keeps
  // the stream decode off the dispatch path.
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_drop_ready
    assign drop_ready[stream] = drop_flag[stream] && head[stream].valid
        && (head[stream].tag == snap_tag[stream]) && !taken[stream];
  end

  assign drop_late = snap_late_drop[drop_pick_stream];
  assign drop_go = drop_pick_valid && ((drop_pick_mask & drop_ready) != '0) && drop_room
      && !(commit.valid && commit.drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_after <= '0;
    end else if (drop_go) begin
      drop_after <= {NUM_STREAMS{1'b1}} << drop_pick_stream << 1;
    end
  end

  // COMMIT
  logic acc_usable;
  logic [NUM_CLASSES-1:0] first_usable;
  logic [NUM_CLASSES-1:0] second_usable;
  candidate_t [NUM_CLASSES-1:0] class_pick;
  logic [NUM_CLASSES-1:0] class_usable;
  logic [CELL_COUNT_W-1:0] check_credits;

  // The cell credits are taken one cycle ahead, so the compare runs beside the candidate checks.
  // The accelerator has no other decision in flight, so only a credit return or a flush changes
  // them in that cycle. A return only adds, and a flush blocks the dispatch at the check.
  // The accelerator is also held one-hot, so the turn conditions of the check stage are picked by
  // an AND-OR and the accelerator number does not fan out into the dispatch path.
  logic [NUM_ACCS-1:0] check_select;

  always_ff @(posedge clk) begin
    check_credits <= cell_credits[fetch_acc];
    check_select  <= NUM_ACCS'(1) << fetch_acc;
  end

  assign acc_usable = (check_select & turn_open) != '0;

  // COMMIT COPY
  // The commit's valid and stream are kept twice. The bus copy drives every unit that reads the
  // commit, and this one only the checks below and the taken heads, which lie on the deficit path.
  (* keep *) logic own_valid;
  (* keep *) stream_t own_stream;

  // A head that held its tag at the winner fetch holds it here unless the commit on the bus takes
  // it, because the head file changes a valid head only at a dequeue. So only that commit and the
  // drop flags are checked again, which keeps the head file mux off the deficit path.
  // The runner-up is taken only when the winner is gone, and the chosen one must fit the credits.
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_usable
    assign first_usable[class_index] = class_first[class_index].current
        && !(own_valid && (own_stream == class_first[class_index].stream))
        && !drop_flag[class_first[class_index].stream];
    assign second_usable[class_index] = class_second[class_index].current
        && !(own_valid && (own_stream == class_second[class_index].stream))
        && !drop_flag[class_second[class_index].stream];
    assign use_second[class_index] = !first_usable[class_index] && second_usable[class_index];
    assign class_pick[class_index] = use_second[class_index] ? class_second[class_index]
        : class_first[class_index];
    assign class_usable[class_index] = first_usable[class_index]
        ? (CELL_COUNT_W'(class_first[class_index].cells) <= check_credits)
        : second_usable[class_index]
        && (CELL_COUNT_W'(class_second[class_index].cells) <= check_credits);
  end

  assign dispatch_class = serve & class_usable & {NUM_CLASSES{acc_usable && !drop_go}};
  assign dispatch = dispatch_class != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit.valid <= 1'b0;
      commit.drop  <= 1'b0;
      own_valid <= 1'b0;
    end else begin
      commit.valid <= drop_go || dispatch;
      commit.drop  <= drop_go;
      own_valid <= drop_go || dispatch;
    end
  end

  always_ff @(posedge clk) begin
    own_stream <= drop_go ? drop_pick_stream : class_pick[served].stream;
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_taken
    assign taken[stream] = own_valid && (own_stream == stream_t'(stream));
  end

  always_ff @(posedge clk) begin
    if (drop_go) begin
      commit.late <= snap_late[drop_pick_stream];
      commit.acc <= check_acc;
      commit.stream <= drop_pick_stream;
      commit.tag <= snap_tag[drop_pick_stream];
      commit.head_cell <= head[drop_pick_stream].head_cell;
      commit.cells <= head[drop_pick_stream].cells;
      commit.tile_class <= head[drop_pick_stream].tile_class;
    end else begin
      commit.late <= class_pick[served].late;
      commit.acc <= check_acc;
      commit.stream <= class_pick[served].stream;
      commit.tag <= class_pick[served].tag;
      commit.head_cell <= class_pick[served].head_cell;
      commit.cells <= class_pick[served].cells;
      commit.tile_class <= served;
    end
  end

  // EVENTS
  logic commit_late_drop;

  always_ff @(posedge clk) begin
    commit_late_drop <= drop_late;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      if (commit.valid && commit.drop) begin
        events[CNT_LATE_DROP] <= COUNT_STEP_W'(commit_late_drop);
      end else if (commit.valid) begin
        events[CNT_DISPATCH_TILES+32'(commit.tile_class)] <= COUNT_STEP_W'(1);
        events[CNT_DISPATCH_CELLS+32'(commit.tile_class)] <= COUNT_STEP_W'(commit.cells);
        events[CNT_ACC_TILES+32'(commit.acc)] <= COUNT_STEP_W'(1);
        events[CNT_LATE_DISPATCH] <= COUNT_STEP_W'(commit.late);
      end
    end
  end

endmodule
