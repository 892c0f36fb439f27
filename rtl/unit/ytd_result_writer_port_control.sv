// Port control of a result port: packet state, flushes, timeouts and the tile outcome.
module ytd_result_writer_port_control
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RESULT STREAM
    input logic    tvalid,
    input tag_id_t header_tag_id,   // of the beat presented
    input logic    tlast,
    input logic    tuser,
    input logic    flushing,
    input logic    acc_reset,
    input logic    abandon,
    input tag_id_t abandon_tag_id,
    input time_t   timeout,

    // ADMISSION
    input  logic      header_take,
    input  logic      geom_load,
    output logic      geom_ready,
    input  logic      decide,
    input  decide_e   decide_kind,
    input  logic      decide_frame_ok,
    input  context_t  decide_context,
    input  tile_idx_t decide_tile_index,

    // ROW ENGINE
    input logic take,
    input logic row_ready,
    input logic row_take,
    input logic early_last,
    input logic late_last,
    input logic packet_last_beat,
    input logic need_final,
    input logic queue_full,
    output port_state_e state,
    output logic checking,  // state is PORT_CHECK, in a flop of its own
    output logic abandon_pending,
    output logic packet_cut,  // acc_reset has ended the packet
    output logic [PACKET_ID_W-1:0] packet_id,
    output tile_end_t tile_end,
    output logic kill_set,
    output logic [PACKET_ID_W-1:0] kill_id,

    // EVENTS
    output logic flush_result,
    output logic result_error,
    output logic result_length,
    output logic timed_out
);

  tag_id_t header_tag;
  logic packet_ended;  // tlast already taken
  logic discard_after;  // the packet continues past its token
  logic saw_flush;
  logic flush_take;  // a header beat discarded during a flush

  assign flush_take = (state == PORT_IDLE) && tvalid && flushing && !acc_reset;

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
  logic refused_packet;  // stale or late, counted at its decision
  logic abandon_match;
  logic reset_seen;  // the accelerator's reset cut the packet, so no tlast will come
  logic reset_cut;  // the same, this cycle's reset included

  assign reset_cut = reset_seen || acc_reset;
  assign packet_cut = reset_seen;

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
      flush_owed <= 1'b0;
      refused_packet <= 1'b0;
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

      unique case (state)
        // A header is taken either by the admission or, during a flush, by the discard. The
        // two are told apart by header_take alone, which keeps the arbiter off tready here.
        PORT_IDLE: begin
          saw_flush <= 1'b0;
          reset_seen <= 1'b0;
          flush_owed <= 1'b0;
          refused_packet <= 1'b0;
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
            refused_packet <= decide_kind != DECIDE_START;
            discard_after <= !packet_ended;
            packet_id <= packet_id + 1'b1;
            unique case (decide_kind)
              DECIDE_START: begin
                if (abandon_pending || abandon_match || flush_cut) begin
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
                  state <= (packet_ended || reset_cut) ? PORT_IDLE : PORT_DISCARD;
                end
              end
              default: state <= PORT_TOKEN;
            endcase
          end
        end

        PORT_ROWS: begin
          if (abandon_pending) begin
            abandon_pending <= 1'b0;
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
            if (!packet_ended_row) begin
              discard_after <= 1'b1;
            end
          end else if (!queue_full) begin
            state <= (discard_after && !reset_cut) ? PORT_DISCARD : PORT_IDLE;
          end
        end

        PORT_DISCARD: begin
          if ((take && tlast) || reset_cut) begin
            state <= PORT_IDLE;
          end
        end

        default: state <= PORT_IDLE;
      endcase
    end
  end

  // KILL OF QUEUED BURSTS
  // A packet abandoned at its decision is killed under the id that the decision gives it, and
  // one abandoned later under its own id. The queue clears the flag when the token leaves.
  always_comb begin
    kill_set = 1'b0;
    kill_id  = packet_id;
    if (state == PORT_CHECK) begin
      kill_set = decide && (decide_kind == DECIDE_START)
          && (abandon_pending || abandon_match || flush_cut);
      kill_id = packet_id + 1'b1;
    end else if (state inside {PORT_ROWS, PORT_TOKEN}) begin
      kill_set = abandon_pending;
    end
  end

  // TILE OUTCOME
  always_ff @(posedge clk) begin
    if (state == PORT_IDLE && header_take) begin
      header_tag <= header_tag_id;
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

  // EVENTS
  // A flush counts the packet in progress, unless the packet was refused as stale or late,
  // which counts it in STALE_RESULT or LATE_RESULT alone. A packet still waiting for its
  // decision is counted at the decision.
  assign flush_result = flush_take
      || (flush_start && in_progress && (state != PORT_CHECK) && !refused_packet)
      || (decide && (flush_owed || (flush_start && in_progress)) && (decide_kind == DECIDE_START));
  assign result_error = row_take && tlast && packet_last_beat && tuser;
  assign result_length = early_last || late_last || (start_rows && packet_ended);

endmodule
