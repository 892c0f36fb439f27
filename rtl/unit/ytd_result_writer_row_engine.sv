// Row engine of one result port: crops halos, aligns core bytes and forms bursts.
module ytd_result_writer_row_engine
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RESULT STREAM
    input  logic                        tvalid,
    output logic                        tready,
    input  logic    [STREAM_DATA_W-1:0] tdata,
    input  logic                        tlast,
    input  logic                        tuser,
    input  logic                        flushing,
    input  logic                        acc_reset,
    input  logic                        abandon,
    input  tag_id_t                     abandon_tag_id,
    input  time_t                       timeout,

    // ADMISSION
    output logic       header_presented,
    output logic       header_request,
    input  logic       header_take,
    input  logic       geom_load,
    input  tile_geom_t geom_in,
    output logic       geom_ready,
    input  logic       decide,
    input  decide_e    decide_kind,
    input  logic       decide_frame_ok,
    input  context_t   decide_context,
    input  tile_idx_t  decide_tile_index,

    // BURST BUFFER
    output logic                      beat_write,
    output logic [    AXI_STRB_W-1:0] beat_strb,   // one cycle after beat_write
    output logic [    AXI_DATA_W-1:0] beat_data,   // one cycle after beat_write
    input  logic [BUFFER_COUNT_W-1:0] buffer_used,

    // PORT QUEUE TO THE ISSUE STAGE
    output burst_entry_t                      queue_head,
    output logic                              queue_valid,
    input  logic                              queue_pop,
    output logic                              head_killed,
    output logic         [NUM_PACKET_IDS-1:0] kill,

    // EVENTS
    output logic flush_result,
    output logic result_error,
    output logic result_length,
    output logic timed_out
);

  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - LANE_W;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BYTES) - LANE_W;

  port_state_e state;
  tile_end_t tile_end;
  logic abandon_pending;
  logic packet_cut;
  logic [PACKET_ID_W-1:0] packet_id;
  logic checking;

  // Output beat being gathered
  logic acc_open;
  logic [BEAT_ADDR_W-1:0] acc_addr;
  logic acc_any;  // the open beat has a strobe set

  // Burst being gathered
  logic [BEAT_LEN_W:0] burst_beats;
  addr_t burst_addr;

  logic queue_full;  // counts the staged push
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [QUEUE_COUNT_W-1:0] queue_stored;
  logic stored_full;
  logic queue_push;
  burst_entry_t queue_entry;
  logic kill_set;
  logic [PACKET_ID_W-1:0] kill_id;

  // ROW POSITION
  logic [BEAT_ADDR_W-1:0] beat_index;
  logic [LANE_W-1:0] shift;
  logic packet_last_beat;
  logic core_beat;
  logic core_last_beat;
  logic low_any;
  logic high_any;
  logic [AXI_STRB_W-1:0] low_mask;
  logic [AXI_STRB_W-1:0] high_mask;
  logic take;
  logic row_ready;  // tready in PORT_ROWS, kept apart from the header arbiter's path to tready
  logic row_take;

  ytd_result_writer_row_position u_position (
      .clk             (clk),
      .rst_n           (rst_n),
      .geom_load       (geom_load),
      .geom_in         (geom_in),
      .position_load   (checking),
      .position_step   (row_take),
      .beat_index      (beat_index),
      .shift           (shift),
      .packet_last_beat(packet_last_beat),
      .core_beat       (core_beat),
      .core_last_beat  (core_last_beat),
      .low_any         (low_any),
      .high_any        (high_any),
      .low_mask        (low_mask),
      .high_mask       (high_mask)
  );

  // BEAT MERGE
  // Only addresses and the choice of beats are decided here. Strobes and bytes follow one
  // cycle later in the data stage below, which keeps the lane muxes off the emit decision.
  logic [BEAT_ADDR_W-1:0] following_index;  // the output beat after beat_index
  logic same_beat;

  assign following_index = BEAT_ADDR_W'(add_one(addr_t'(beat_index)));
  assign same_beat  = acc_open && (acc_addr == beat_index);

  // STREAM HANDSHAKE
  // An idle port holds tready high until a header beat is presented, so that the cycles in which
  // the accelerator owes a result count as ready ones for its tiles' timers. No header and no
  // discarded beat is taken while acc_reset is high, and no beat after it of a packet that the
  // reset has cut. Such a packet waits in PORT_ROWS for the cut of the flush that the reset
  // causes, which counts it. A row beat in the cycle of the reset is still taken as the packet's
  // last, because acc_reset is kept off the row take, the unit's longest path.
  logic room;
  logic early_last;
  logic late_last;
  logic core_take;

  assign header_presented = (state == PORT_IDLE) && tvalid;
  assign header_request = header_presented && !flushing && !acc_reset;

  always_comb begin
    tready = 1'b0;
    if (rst_n) begin
      unique case (state)
        PORT_IDLE: tready = !tvalid || header_take || (flushing && !acc_reset);
        PORT_ROWS: tready = row_ready;
        PORT_DISCARD: tready = !acc_reset;
        default: tready = 1'b0;
      endcase
    end
  end

  assign take = tvalid && tready;
  assign row_ready = room && !abandon_pending && !packet_cut;
  assign row_take = (state == PORT_ROWS) && tvalid && row_ready;
  assign early_last = row_take && tlast && !packet_last_beat;
  assign late_last = row_take && !tlast && packet_last_beat;
  assign core_take = row_take && !(tlast && !packet_last_beat) && core_beat;

  // EMIT DECISION
  // Within a row the core bytes are contiguous, so a beat never needs more than two output
  // beats. The second one, when it is also the row's last, is written in PORT_FINAL.
  logic emit;
  logic emit_final;
  logic [BEAT_ADDR_W-1:0] emit_addr;
  emit_select_e emit_select;
  logic next_open;
  logic [BEAT_ADDR_W-1:0] next_addr;
  next_select_e next_select;
  logic next_any;
  logic merged_any;
  logic need_final;

  assign merged_any = low_any || (same_beat && acc_any);

  always_comb begin
    emit = 1'b0;
    emit_final = 1'b0;
    emit_select = EMIT_OPEN;
    next_open = acc_open;
    next_addr = acc_addr;
    next_select = NEXT_HOLD;
    next_any = acc_any;
    need_final = 1'b0;

    if (state == PORT_FINAL) begin
      emit = acc_open;
      emit_final = 1'b1;
      next_open = 1'b0;
    end else if (core_take) begin
      if (acc_open && !same_beat) begin
        emit = 1'b1;
        next_open = low_any;
        next_addr = beat_index;
        next_select = NEXT_MERGED;
        next_any = low_any;
      end else if (high_any) begin
        emit = merged_any;
        emit_select = EMIT_MERGED;
        next_open = 1'b1;
        next_addr = following_index;
        next_select = NEXT_HIGH;
        next_any = 1'b1;
      end else begin
        next_open = 1'b1;
        next_addr = beat_index;
        next_select = NEXT_MERGED;
        next_any = merged_any;
      end

      // Close the row
      if (core_last_beat) begin
        if (emit) begin
          need_final = 1'b1;
        end else begin
          emit = 1'b1;
          emit_final = 1'b1;
          emit_select = EMIT_NEXT;
          next_open = 1'b0;
        end
      end
    end
  end

  assign beat_write = emit;

  // EMITTED BEAT ADDRESS
  // The address of the beat that a take would emit is chosen as if the beat were taken, from
  // flops alone, which keeps tvalid off the address muxes. It is only read with emit. Each
  // candidate brings its own flag for the last beat before a 4 KB boundary.
  logic emit_page_end;
  logic acc_page_end;
  logic beat_page_end;
  logic following_page_end;  // for the beat after beat_index

  assign acc_page_end = acc_addr[PAGE_BEAT_W-1:0] == '1;
  assign beat_page_end = beat_index[PAGE_BEAT_W-1:0] == '1;
  assign following_page_end = beat_index[PAGE_BEAT_W-1:0] == {{(PAGE_BEAT_W - 1) {1'b1}}, 1'b0};

  always_comb begin
    emit_addr = acc_addr;
    emit_page_end = acc_page_end;
    if ((state != PORT_FINAL) && !(acc_open && !same_beat)) begin
      if (high_any && !merged_any) begin
        emit_addr = following_index;
        emit_page_end = following_page_end;
      end else begin
        emit_addr = beat_index;
        emit_page_end = beat_page_end;
      end
    end
  end

  // DATA STAGE
  ytd_result_writer_data_stage u_data_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .tdata      (tdata),
      .shift      (shift),
      .low_mask   (low_mask),
      .high_mask  (high_mask),
      .same_beat  (same_beat),
      .emit_select(emit_select),
      .next_select(next_select),
      .beat_strb  (beat_strb),
      .beat_data  (beat_data)
  );

  // STAGED PUSHES
  // The emitted beat, a cut and a token are registered before burst formation, which keeps
  // the emit decision off the burst counter and the queue. Bursts still reach the queue in
  // the cycle after the decision.
  logic cut;  // early tlast or abandon closes a partial burst
  logic token_push;
  logic emit_held;
  logic final_held;
  logic page_end_held;  // the emitted beat is the last before a 4 KB boundary
  logic [BEAT_ADDR_W-1:0] emit_addr_held;
  logic cut_held;
  logic token_held;

  assign cut = early_last || (abandon_pending && (state == PORT_ROWS));
  assign token_push = (state == PORT_TOKEN) && !queue_full && !abandon_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_held  <= 1'b0;
      final_held <= 1'b0;
      cut_held   <= 1'b0;
      token_held <= 1'b0;
    end else begin
      emit_held  <= emit;
      final_held <= emit_final;
      cut_held   <= cut;
      token_held <= token_push;
    end
  end

  always_ff @(posedge clk) begin
    emit_addr_held <= emit_addr;
    page_end_held  <= emit_page_end;
  end

  // BURST FORMATION
  logic burst_open;
  logic burst_close;
  logic burst_full;  // the next beat is the burst's last
  logic cut_close;
  logic [BEAT_LEN_W:0] burst_count_next;
  addr_t burst_addr_next;

  assign burst_open = burst_beats != '0;
  assign burst_addr_next = burst_open ? burst_addr : {emit_addr_held, {LANE_W{1'b0}}};
  assign burst_count_next = burst_beats + 1'b1;
  assign burst_full = burst_beats == (BEAT_LEN_W + 1)'(AXI_MAX_BEATS - 1);
  assign burst_close = emit_held && (final_held || page_end_held || burst_full);
  assign cut_close = burst_open && cut_held;

  // A burst entry leaves its tile field unused and a token its address and length, so each
  // field is selected by burst_close alone. The packet id and tile outcome read here are those
  // of the staging cycle, because neither changes until the next decision.
  assign queue_push = burst_close || cut_close || token_held;

  always_comb begin
    queue_entry.token = !(burst_close || cut_close);
    queue_entry.packet_id = packet_id;
    queue_entry.addr = burst_close ? burst_addr_next : burst_addr;
    queue_entry.len = burst_close ? BEAT_LEN_W'(burst_beats) : BEAT_LEN_W'(burst_beats - 1'b1);
    queue_entry.tile = tile_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_beats <= '0;
    end else if (cut_held || burst_close) begin
      burst_beats <= '0;
    end else if (emit_held) begin
      burst_beats <= burst_count_next;
    end
  end

  always_ff @(posedge clk) begin
    // Loaded in every cycle without an open burst, so that emit_held drives no enable here
    if (!burst_open) begin
      burst_addr <= burst_addr_next;
    end
  end

  assign queue_count = queue_stored + QUEUE_COUNT_W'(queue_push);
  assign queue_full  = stored_full || (queue_push && (queue_stored == QUEUE_COUNT_W'(QUEUE_DEPTH - 1)));

  ytd_result_writer_port_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .queue_push  (queue_push),
      .queue_entry (queue_entry),
      .stored_full (stored_full),
      .queue_stored(queue_stored),
      .kill_set    (kill_set),
      .kill_id     (kill_id),
      .queue_head  (queue_head),
      .queue_valid (queue_valid),
      .queue_pop   (queue_pop),
      .head_killed (head_killed),
      .kill        (kill)
  );

  // ROOM
  // Room is registered for the next take. It counts this cycle's beat write and the push it
  // stages, but not buffer reads or queue pops, whose slots count one cycle later.
  logic buffer_fits;
  logic queue_fits;

  assign buffer_fits = emit ? (buffer_used <= BUFFER_COUNT_W'(BUFFER_BEATS - 3)) :
      (buffer_used <= BUFFER_COUNT_W'(BUFFER_BEATS - 2));
  assign queue_fits = (emit || cut || token_push) ?
      (queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH - 3)) :
      (queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room <= 1'b0;
    end else begin
      room <= buffer_fits && queue_fits;
    end
  end

  // OUTPUT BEAT STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_open <= 1'b0;
    end else if (cut) begin
      acc_open <= 1'b0;
    end else begin
      acc_open <= next_open;
    end
  end

  always_ff @(posedge clk) begin
    acc_addr <= next_addr;
    acc_any  <= next_any;
  end


  // PORT CONTROL
  ytd_result_writer_port_control u_control (
      .clk              (clk),
      .rst_n            (rst_n),
      .tvalid           (tvalid),
      .header_tag_id    (tdata[TAG_ID_W-1:0]),
      .tlast            (tlast),
      .tuser            (tuser),
      .flushing         (flushing),
      .acc_reset        (acc_reset),
      .abandon          (abandon),
      .abandon_tag_id   (abandon_tag_id),
      .timeout          (timeout),
      .header_take      (header_take),
      .geom_load        (geom_load),
      .geom_ready       (geom_ready),
      .decide           (decide),
      .decide_kind      (decide_kind),
      .decide_frame_ok  (decide_frame_ok),
      .decide_context   (decide_context),
      .decide_tile_index(decide_tile_index),
      .take             (take),
      .row_ready        (row_ready),
      .row_take         (row_take),
      .early_last       (early_last),
      .late_last        (late_last),
      .packet_last_beat (packet_last_beat),
      .need_final       (need_final),
      .queue_full       (queue_full),
      .state            (state),
      .checking         (checking),
      .abandon_pending  (abandon_pending),
      .packet_cut       (packet_cut),
      .packet_id        (packet_id),
      .tile_end         (tile_end),
      .kill_set         (kill_set),
      .kill_id          (kill_id),
      .flush_result     (flush_result),
      .result_error     (result_error),
      .result_length    (result_length),
      .timed_out        (timed_out)
  );

endmodule
