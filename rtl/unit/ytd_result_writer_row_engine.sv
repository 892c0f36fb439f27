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
    output logic         [NUM_PACKET_IDS-1:0] kill,

    // EVENTS
    output logic flush_result,
    output logic result_error,
    output logic result_length,
    output logic timed_out
);

  localparam int unsigned REM_W = ROW_BYTE_W + 1;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - LANE_W;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BYTES) - LANE_W;

  typedef enum logic [2:0] {
    PORT_IDLE,
    PORT_CHECK,
    PORT_ROWS,
    PORT_FINAL,
    PORT_TOKEN,
    PORT_DISCARD
  } port_state_e;

  port_state_e state;
  tile_geom_t geom;
  tile_end_t tile_end;
  tag_id_t header_tag;
  logic packet_ended;  // tlast already taken
  logic discard_after;  // the packet continues past its token
  logic abandon_pending;
  logic saw_flush;
  logic [PACKET_ID_W-1:0] packet_id;

  // Row position
  logic [ROW_COUNT_W-1:0] row;
  logic [ROW_BEAT_W-1:0] beat;
  logic signed [REM_W-1:0] start_rem;
  logic signed [REM_W-1:0] end_rem;
  addr_t row_addr;
  addr_t beat_addr;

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

  // ROW POSITION DECODE
  // The decode of a beat's position that the take needs is registered when the position
  // moves, from the next position, so that the take cycle starts from flops.
  logic core_row;
  logic row_last_beat;
  logic last_row;
  logic packet_last_beat;
  logic core_last_beat;
  logic core_beat;  // the beat holds core bytes
  logic low_any;  // core lanes in the beat's first output beat
  logic high_any;  // and in the one after it

  assign packet_last_beat = row_last_beat && last_row;

  // NEXT POSITION
  logic take;
  logic row_ready;  // tready in PORT_ROWS, kept apart from the header arbiter's path to tready
  logic row_take;
  logic position_load;
  logic checking;  // state is PORT_CHECK, in a flop of its own for the position loads
  logic position_step;
  logic [LANE_W-1:0] shift;
  logic [LANE_W-1:0] shift_next;
  logic core_row_next;
  logic signed [REM_W-1:0] start_rem_next;
  logic signed [REM_W-1:0] end_rem_next;
  logic row_last_next;
  logic last_row_next;
  addr_t row_addr_next;  // row_addr plus one stride
  logic [ROW_COUNT_W-1:0] row_next;
  logic [ROW_BEAT_W-1:0] beat_next;

  assign row_next = row + 1'b1;
  assign beat_next = beat + 1'b1;
  assign position_load = checking;
  assign position_step = row_take;

  always_comb begin
    core_row_next  = core_row;
    start_rem_next = start_rem;
    end_rem_next   = end_rem;
    row_last_next  = row_last_beat;
    last_row_next  = last_row;
    if (position_load) begin
      core_row_next  = (geom.core_row_start == '0) && (geom.core_row_end != '0);
      start_rem_next = REM_W'(geom.core_start);
      end_rem_next   = REM_W'(geom.core_end);
      row_last_next  = geom.row_beats == ROW_BEAT_W'(1);
      last_row_next  = geom.rows == ROW_COUNT_W'(1);
    end else if (row_last_beat) begin
      core_row_next  = (row_next >= geom.core_row_start) && (row_next < geom.core_row_end);
      start_rem_next = REM_W'(geom.core_start);
      end_rem_next   = REM_W'(geom.core_end);
      row_last_next  = geom.row_beats == ROW_BEAT_W'(1);
      last_row_next  = row_next == geom.rows - 1'b1;
    end else begin
      start_rem_next = start_rem - REM_W'(IN_BYTES);
      end_rem_next   = end_rem - REM_W'(IN_BYTES);
      row_last_next  = beat_next == geom.row_beats - 1'b1;
    end
  end

  // Low bits of the next beat_addr
  always_comb begin
    if (position_load) begin
      shift_next = geom.row_origin[LANE_W-1:0];
    end else if (!row_last_beat) begin
      shift_next = shift + LANE_W'(IN_BYTES);
    end else if (core_row) begin
      shift_next = row_addr_next[LANE_W-1:0];
    end else begin
      shift_next = row_addr[LANE_W-1:0];
    end
  end

  // BEAT MASKS
  // The lane masks are only read by the data stage, one cycle after the take, so they are
  // formed from the position registers of the beat itself.
  logic [IN_BYTES-1:0] core_mask;
  logic [2*AXI_STRB_W-1:0] mask_wide;
  logic [AXI_STRB_W-1:0] rot_mask;
  logic [AXI_STRB_W-1:0] low_mask;
  logic [AXI_STRB_W-1:0] high_mask;
  logic [AXI_STRB_W-1:0] lanes_from_shift;

  always_comb begin
    for (int i = 0; i < IN_BYTES; i++) begin
      core_mask[i] = core_row && (REM_W'(i) >= start_rem) && (REM_W'(i) < end_rem);
    end
  end

  assign mask_wide = {{AXI_STRB_W{1'b0}}, {(AXI_STRB_W - IN_BYTES) {1'b0}}, core_mask} << shift;
  assign rot_mask = mask_wide[AXI_STRB_W-1:0] | mask_wide[2*AXI_STRB_W-1:AXI_STRB_W];
  assign lanes_from_shift = {AXI_STRB_W{1'b1}} << shift;
  assign low_mask = rot_mask & lanes_from_shift;
  assign high_mask = rot_mask & ~lanes_from_shift;

  // NEXT BEAT DECODE
  // Whether the next beat fills low or high lanes, and whether it holds the row's last core
  // byte, is found for each way the position can move and selected last, which keeps the
  // state decode off the arithmetic. A byte i of the beat goes to lane i + shift, and to the
  // following output beat when that passes the last lane.
  localparam int unsigned IN_BYTE_W = $clog2(IN_BYTES);
  localparam int unsigned LANE_SUM_W = LANE_W + 2;

  // Clamps a byte position of the row to the beat, 0 to IN_BYTES
  function automatic logic [LANE_SUM_W-1:0] clamp_byte(logic signed [REM_W-1:0] position);
    if (position[REM_W-1]) begin
      return '0;
    end else if (position[REM_W-2:IN_BYTE_W] != '0) begin
      return LANE_SUM_W'(IN_BYTES);
    end else begin
      return LANE_SUM_W'(position[IN_BYTE_W-1:0]);
    end
  endfunction

  function automatic logic [2:0] beat_decode(logic row_in_core, logic signed [REM_W-1:0] first,
                                             logic signed [REM_W-1:0] last,
                                             logic [LANE_W-1:0] lane_shift);
    logic [LANE_SUM_W-1:0] first_byte;
    logic [LANE_SUM_W-1:0] end_byte;  // one past the last core byte
    logic any;
    logic ends_here;
    first_byte = clamp_byte(first);
    end_byte = clamp_byte(last);
    any = row_in_core && (first_byte < end_byte);
    ends_here = row_in_core && !last[REM_W-1] && (last[REM_W-2:IN_BYTE_W+1] == '0) &&
        (last[IN_BYTE_W] ? (last[IN_BYTE_W-1:0] == '0) : (last[IN_BYTE_W-1:0] != '0));
    return {
      ends_here,
      any && ((end_byte + LANE_SUM_W'(lane_shift)) > LANE_SUM_W'(AXI_STRB_W)),
      any && ((first_byte + LANE_SUM_W'(lane_shift)) < LANE_SUM_W'(AXI_STRB_W))
    };
  endfunction

  logic [2:0] used_at_load;
  logic [2:0] used_at_row_end;
  logic [2:0] used_in_row;
  logic [2:0] used_next;

  assign used_at_load = beat_decode(
      (geom.core_row_start == '0) && (geom.core_row_end != '0),
      REM_W'(geom.core_start),
      REM_W'(geom.core_end),
      geom.row_origin[LANE_W-1:0]
  );
  assign used_at_row_end = beat_decode(
      (row_next >= geom.core_row_start) && (row_next < geom.core_row_end),
      REM_W'(geom.core_start),
      REM_W'(geom.core_end),
      core_row ? row_addr_next[LANE_W-1:0] : row_addr[LANE_W-1:0]
  );
  assign used_in_row = beat_decode(
      core_row, start_rem - REM_W'(IN_BYTES), end_rem - REM_W'(IN_BYTES), shift + LANE_W'(IN_BYTES)
  );
  assign used_next = position_load ? used_at_load : (row_last_beat ? used_at_row_end : used_in_row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_beat <= 1'b0;
      core_last_beat <= 1'b0;
      low_any <= 1'b0;
      high_any <= 1'b0;
    end else if (position_load || position_step) begin
      {core_last_beat, high_any, low_any} <= used_next;
      core_beat <= used_next[1] || used_next[0];
    end
  end

  // BEAT MERGE
  // Only addresses and the choice of beats are decided here. Strobes and bytes follow one
  // cycle later in the data stage below, which keeps the lane muxes off the emit decision.
  logic [BEAT_ADDR_W-1:0] beat_index;
  logic [BEAT_ADDR_W-1:0] following_index;  // the output beat after beat_index
  logic same_beat;

  assign beat_index = beat_addr[AXI_ADDR_W-1:LANE_W];
  assign following_index = BEAT_ADDR_W'(add_one(addr_t'(beat_index)));
  assign same_beat  = acc_open && (acc_addr == beat_index);

  // STREAM HANDSHAKE
  // An idle port holds tready high until a header beat is presented, so that the cycles in which
  // the accelerator owes a result count as ready ones for its tiles' timers.
  logic room;
  logic early_last;
  logic late_last;
  logic core_take;
  logic flush_take;  // a header beat discarded during a flush

  assign header_presented = (state == PORT_IDLE) && tvalid;
  assign header_request = header_presented && !flushing;

  always_comb begin
    tready = 1'b0;
    if (rst_n) begin
      unique case (state)
        PORT_IDLE: tready = !tvalid || header_take || flushing;
        PORT_ROWS: tready = row_ready;
        PORT_DISCARD: tready = 1'b1;
        default: tready = 1'b0;
      endcase
    end
  end

  assign take = tvalid && tready;
  assign flush_take = (state == PORT_IDLE) && tvalid && flushing;
  assign row_ready = room && !abandon_pending;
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

  ytd_result_writer_fifo #(
      .WIDTH($bits(burst_entry_t)),
      .DEPTH(QUEUE_DEPTH),
      .HEAD_REGISTERED(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(queue_entry),
      .pop      (queue_pop),
      .head     (queue_head),
      .not_empty(queue_valid),
      .full     (stored_full),
      .count    (queue_stored)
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

  // RESULT TIMEOUT
  // The wait counts the cycles in which the result in progress offers no beat while the port
  // is ready. wait_next holds the count that the current cycle makes if it counts, so the
  // abandon starts in the cycle in which the wait reaches the limit and no later beat is taken.
  time_t wait_next;

  // Not reset, because every cycle outside PORT_ROWS loads it
  always_ff @(posedge clk) begin
    if (state != PORT_ROWS || tvalid) begin
      wait_next <= time_t'(1);
    end else if (row_ready) begin
      wait_next <= time_t'(add_one(addr_t'(wait_next)));
    end
  end

  assign timed_out = (state == PORT_ROWS) && !tvalid && row_ready && (timeout != '0)
      && (wait_next >= timeout);

  // PORT STATE
  logic start_rows;
  logic geom_valid;
  logic packet_ended_row;  // the beat that led to PORT_FINAL was the packet's last

  assign start_rows = decide && (decide_kind == DECIDE_START);
  assign geom_ready = geom_valid;

  // FLUSH START
  // A packet whose header was taken and whose tlast was not yet taken is in progress.
  logic flushing_last;
  logic flush_start;
  logic in_progress;
  logic flush_cut;
  logic flush_owed;  // the flush started while the packet waited for its decision
  logic stale_packet;
  logic abandon_match;
  logic reset_seen;  // the accelerator's reset cut the packet, so no tlast will come

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing_last <= 1'b1;
    end else begin
      flushing_last <= flushing;
    end
  end

  always_comb begin
    unique case (state)
      PORT_CHECK: in_progress = !packet_ended;
      PORT_ROWS: in_progress = 1'b1;
      PORT_FINAL: in_progress = !packet_ended_row || discard_after;
      PORT_TOKEN: in_progress = discard_after;
      PORT_DISCARD: in_progress = !saw_flush;
      default: in_progress = 1'b0;
    endcase
  end

  // A flush cuts the packet in progress at once, so that no beat the port takes during the flush
  // reaches memory and the port never waits on the tracker's report. The report's abandon is
  // then only honoured for the packet it names, because it can arrive after the next header.
  assign flush_start = flushing && !flushing_last;
  assign flush_cut = flush_start && in_progress
      && (state inside {PORT_CHECK, PORT_ROWS, PORT_FINAL, PORT_TOKEN});
  assign abandon_match = abandon && (abandon_tag_id == header_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PORT_IDLE;
      packet_ended <= 1'b0;
      packet_ended_row <= 1'b0;
      discard_after <= 1'b0;
      abandon_pending <= 1'b0;
      saw_flush <= 1'b0;
      reset_seen <= 1'b0;
      packet_id <= '0;
      geom_valid <= 1'b0;
      checking <= 1'b0;
      kill <= '0;
      flush_owed <= 1'b0;
      stale_packet <= 1'b0;
    end else begin
      if (geom_load) begin
        geom_valid <= 1'b1;
      end

      if (flush_cut
          || (abandon_match && (state inside {PORT_CHECK, PORT_ROWS, PORT_FINAL, PORT_TOKEN}))) begin
        abandon_pending <= 1'b1;
      end
      if (flushing && (state != PORT_IDLE)) begin
        saw_flush <= 1'b1;
      end
      if (acc_reset && (state != PORT_IDLE)) begin
        reset_seen <= 1'b1;
      end
      if (timed_out) begin
        abandon_pending <= 1'b1;
      end
      if (flush_start && in_progress && (state == PORT_CHECK)) begin
        flush_owed <= 1'b1;
      end

      // Kill of queued bursts ends with the packet token
      if (queue_pop && queue_head.token) begin
        kill[queue_head.packet_id] <= 1'b0;
      end

      unique case (state)
        // A header is taken either by the admission or, during a flush, by the discard. The
        // two are told apart by header_take alone, which keeps the arbiter off tready here.
        PORT_IDLE: begin
          saw_flush <= 1'b0;
          reset_seen <= 1'b0;
          flush_owed <= 1'b0;
          stale_packet <= 1'b0;
          // An abandon that met the token's last cycle came too late for that packet
          abandon_pending <= 1'b0;
          if (header_take) begin
            packet_ended <= tlast;
            checking <= 1'b1;
            state <= PORT_CHECK;
          end else if (flush_take) begin
            packet_ended <= tlast;
            if (!tlast) begin
              saw_flush <= 1'b1;
              state <= PORT_DISCARD;
            end
          end
        end

        PORT_CHECK: begin
          if (decide) begin
            checking <= 1'b0;
            geom_valid <= 1'b0;
            abandon_pending <= 1'b0;
            flush_owed <= 1'b0;
            stale_packet <= decide_kind == DECIDE_STALE;
            discard_after <= !packet_ended;
            packet_id <= packet_id + 1'b1;
            unique case (decide_kind)
              DECIDE_START: begin
                if (abandon_pending || abandon_match || flush_cut) begin
                  kill[packet_id+1'b1] <= 1'b1;
                  state <= PORT_TOKEN;
                end else if (packet_ended) begin
                  state <= PORT_TOKEN;
                end else begin
                  discard_after <= 1'b0;
                  state <= PORT_ROWS;
                end
              end
              DECIDE_STALE: begin
                if (decide_frame_ok) begin
                  state <= PORT_TOKEN;
                end else begin
                  state <= packet_ended ? PORT_IDLE : PORT_DISCARD;
                end
              end
              default: state <= PORT_TOKEN;
            endcase
          end
        end

        PORT_ROWS: begin
          if (abandon_pending) begin
            abandon_pending <= 1'b0;
            kill[packet_id] <= 1'b1;
            discard_after <= 1'b1;
            state <= PORT_TOKEN;
          end else if (row_take) begin
            packet_ended_row <= packet_last_beat;
            if (early_last) begin
              state <= PORT_TOKEN;
            end else begin
              if (packet_last_beat) begin
                discard_after <= !tlast;
              end
              if (need_final) begin
                state <= PORT_FINAL;
              end else if (packet_last_beat) begin
                state <= PORT_TOKEN;
              end
            end
          end
        end

        PORT_FINAL: begin
          state <= packet_ended_row ? PORT_TOKEN : PORT_ROWS;
        end

        PORT_TOKEN: begin
          if (abandon_pending) begin
            abandon_pending <= 1'b0;
            kill[packet_id] <= 1'b1;
            if (!packet_ended_row) begin
              discard_after <= 1'b1;
            end
          end else if (!queue_full) begin
            state <= discard_after ? PORT_DISCARD : PORT_IDLE;
          end
        end

        PORT_DISCARD: begin
          if (take && tlast) begin
            state <= PORT_IDLE;
          end else if (reset_seen || acc_reset) begin
            state <= PORT_IDLE;
          end
        end

        default: state <= PORT_IDLE;
      endcase
    end
  end

  // TILE OUTCOME
  always_ff @(posedge clk) begin
    if (state == PORT_IDLE && header_take) begin
      header_tag <= tdata[TAG_ID_W-1:0];
    end
    if (decide) begin
      tile_end.tag_id <= header_tag;
      tile_end.context_id <= decide_context;
      tile_end.tile_index <= decide_tile_index;
      unique case (decide_kind)
        DECIDE_START: begin
          tile_end.send_end  <= 1'b1;
          tile_end.send_done <= 1'b1;
          tile_end.written   <= !(packet_ended || abandon_pending || abandon_match || flush_cut);
        end
        DECIDE_STALE: begin
          tile_end.send_end  <= 1'b0;
          tile_end.send_done <= 1'b1;
          tile_end.written   <= 1'b0;
        end
        default: begin
          tile_end.send_end  <= 1'b1;
          tile_end.send_done <= 1'b0;
          tile_end.written   <= 1'b0;
        end
      endcase
    end else if (early_last || late_last || result_error ||
                 (abandon_pending && (state inside {PORT_ROWS, PORT_TOKEN}))) begin
      tile_end.written <= 1'b0;
    end
  end

  // ROW COUNTERS
  always_ff @(posedge clk) begin
    if (geom_load) begin
      geom <= geom_in;
    end
  end

  // NEXT ROW ADDRESS
  // The next core row's address is held as low bits, high bits and the carry out of the
  // last step into the high bits, which is added at the following step. This keeps the
  // increment of the high bits behind a flop. The second row's address is summed when the
  // geometry is loaded, because a sum in PORT_CHECK would put the state decode in front of
  // the adder.
  logic [STRIDE_W-1:0] next_low;
  logic [STEP_HIGH_W-1:0] next_high;
  logic next_carry;
  logic [STRIDE_W-1:0] first_low;
  logic [STEP_HIGH_W-1:0] first_high;
  logic first_carry;
  logic [STRIDE_W:0] following_low;

  always_ff @(posedge clk) begin
    if (geom_load) begin
      {first_carry, first_low} <= add_stride(geom_in.row_origin[STRIDE_W-1:0], geom_in.stride);
      first_high <= geom_in.row_origin[AXI_ADDR_W-1:STRIDE_W];
    end
  end

  assign row_addr_next = {next_high + STEP_HIGH_W'(next_carry), next_low};
  assign following_low = add_stride(next_low, geom.stride);

  always_ff @(posedge clk) begin
    if (position_load) begin
      next_low <= first_low;
      next_high <= first_high;
      next_carry <= first_carry;
    end else if (position_step && row_last_beat && core_row) begin
      {next_carry, next_low} <= following_low;
      next_high <= row_addr_next[AXI_ADDR_W-1:STRIDE_W];
    end
  end

  logic [AXI_ADDR_W-IN_BYTE_W-1:0] beat_step;  // beat_addr plus one input beat, in input beats

  assign beat_step = (AXI_ADDR_W - IN_BYTE_W)'(add_one(beat_addr >> IN_BYTE_W));

  // The position's decode bits are reset, its counts and addresses are loaded in PORT_CHECK
  // before any use. Leaving the reset off the wide registers keeps it out of their enables.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_row <= 1'b0;
      row_last_beat <= 1'b0;
      last_row <= 1'b0;
    end else if (position_load || position_step) begin
      core_row <= core_row_next;
      row_last_beat <= row_last_next;
      last_row <= last_row_next;
    end
  end

  always_ff @(posedge clk) begin
    if (position_load) begin
      shift <= shift_next;
      row <= '0;
      beat <= '0;
      start_rem <= start_rem_next;
      end_rem <= end_rem_next;
      row_addr <= geom.row_origin;
      beat_addr <= geom.row_origin;
    end else if (position_step) begin
      shift <= shift_next;
      start_rem <= start_rem_next;
      end_rem <= end_rem_next;
      if (row_last_beat) begin
        row <= row_next;
        beat <= '0;
        if (core_row) begin
          row_addr <= row_addr_next;
          beat_addr <= row_addr_next;
        end else begin
          beat_addr <= row_addr;
        end
      end else begin
        beat <= beat_next;
        beat_addr <= {beat_step, beat_addr[IN_BYTE_W-1:0]};
      end
    end
  end

  // EVENTS
  // A flush counts the packet in progress, unless the packet is stale, which counts it in
  // STALE_RESULT alone. A packet still waiting for its decision is counted at the decision.
  assign flush_result = flush_take
      || (flush_start && in_progress && (state != PORT_CHECK) && !stale_packet)
      || (decide && (flush_owed || (flush_start && in_progress)) && (decide_kind != DECIDE_STALE));
  assign result_error = row_take && tlast && packet_last_beat && tuser;
  assign result_length = early_last || late_last || (start_rows && packet_ended);

endmodule
