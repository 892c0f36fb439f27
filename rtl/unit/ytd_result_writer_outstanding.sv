// Outstanding table: bursts and tile end tokens in issue order, retired by B responses.
module ytd_result_writer_outstanding
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ISSUE STAGE
    input  logic         table_push,
    input  table_entry_t table_entry,
    output logic         table_room,
    output logic         token_room,
    output logic         burst_room,

    // AXI B
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    // TILE END TO THE TRACKER
    output logic     end_valid,
    input  logic     end_ready,
    output tag_id_t  end_tag_id,
    output tag_end_e end_reason,

    // TILE OUTCOME TO THE SEQUENCER
    output logic      done_valid,
    input  logic      done_ready,
    output context_t  done_context,
    output tile_idx_t done_tile_index,
    output logic      done_written,

    // RECORD RESPONSES
    output logic record_done,
    output logic record_error,

    output logic                     write_error,
    output logic [BURST_COUNT_W-1:0] bursts_outstanding,
    output logic                     table_overflow
);

  localparam int unsigned TABLE_COUNT_W = $clog2(TABLE_DEPTH) + 1;
  localparam int unsigned TOKEN_COUNT_W = $clog2(TOKEN_DEPTH) + 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Only tokens carry a tile outcome, so it is kept apart from the slots to keep both arrays small
  typedef struct packed {
    logic token;
    logic record;
    acc_t port;
  } slot_t;

  logic push_held;
  table_entry_t entry_held;
  slot_t slot_in;
  slot_t head;
  logic head_valid;
  logic table_full;
  logic table_pop;
  logic [TABLE_COUNT_W-1:0] table_count;
  tile_end_t head_tile;
  logic tile_valid;
  logic tile_full;
  logic [TOKEN_COUNT_W-1:0] tile_count;
  logic retire;

  // ISSUE REGISTER
  // Pushes enter the table one cycle late to keep the issue arbiter off it. The room
  // outputs count the held push. A burst's B follows its last W beat, which leaves at
  // least three cycles after the push, so its entry is always in place in time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_held <= 1'b0;
    end else begin
      push_held <= table_push;
    end
  end

  // Loaded in every cycle, because it is only read with push_held
  always_ff @(posedge clk) begin
    entry_held <= table_entry;
  end

  assign slot_in = '{token: entry_held.token, record: entry_held.record, port: entry_held.port};

  // Both heads are registered, to keep the table storage off the B handshake and the retire.

  ytd_result_writer_fifo #(
      .WIDTH($bits(slot_t)),
      .DEPTH(TABLE_DEPTH),
      .HEAD_REGISTERED(1'b1)
  ) u_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_held),
      .push_data(slot_in),
      .pop      (table_pop),
      .head     (head),
      .not_empty(head_valid),
      .full     (table_full),
      .count    (table_count)
  );

  ytd_result_writer_fifo #(
      .WIDTH($bits(tile_end_t)),
      .DEPTH(TOKEN_DEPTH),
      .HEAD_REGISTERED(1'b1)
  ) u_tiles (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_held && entry_held.token),
      .push_data(entry_held.tile),
      .pop      (retire),
      .head     (head_tile),
      .not_empty(tile_valid),
      .full     (tile_full),
      .count    (tile_count)
  );

  // ROOM, counting the held push
  logic held_token;
  logic held_burst;

  assign held_token = push_held && entry_held.token;
  assign held_burst = push_held && !entry_held.token;
  assign table_room = push_held ? (table_count < TABLE_COUNT_W'(TABLE_DEPTH - 1)) :
      (table_count < TABLE_COUNT_W'(TABLE_DEPTH));
  assign token_room = held_token ? (tile_count < TOKEN_COUNT_W'(TOKEN_DEPTH - 1)) :
      (tile_count < TOKEN_COUNT_W'(TOKEN_DEPTH));
  assign burst_room = held_burst ? (bursts_outstanding < BURST_COUNT_W'(AXI_OUTSTANDING - 1)) :
      (bursts_outstanding < BURST_COUNT_W'(AXI_OUTSTANDING));
  assign table_overflow = (push_held && table_full) || (held_token && tile_full) ||
      (retire && !tile_valid);

  // B RESPONSES
  logic response;
  logic response_error;
  logic [NUM_ACCS-1:0] tile_error;  // a burst of the port's oldest open tile failed

  assign m_axi_bready = head_valid && !head.token;
  assign response = m_axi_bvalid && m_axi_bready;
  assign response_error = m_axi_bresp != RESP_OKAY;

  // TOKEN RETIRE
  logic end_free;
  logic done_free;
  logic tile_written;

  assign end_free = !end_valid || end_ready;
  assign done_free = !done_valid || done_ready;
  assign retire = head_valid && head.token && (end_free || !head_tile.send_end) &&
      (done_free || !head_tile.send_done);
  assign tile_written = head_tile.written && !tile_error[head.port];
  assign table_pop = response || retire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_outstanding <= '0;
      tile_error <= '0;
      end_valid <= 1'b0;
      done_valid <= 1'b0;
      record_done <= 1'b0;
      record_error <= 1'b0;
      write_error <= 1'b0;
    end else begin
      bursts_outstanding <= bursts_outstanding + BURST_COUNT_W'(held_burst) -
          BURST_COUNT_W'(response);

      record_done <= response && head.record;
      record_error <= response && head.record && response_error;
      write_error <= response && response_error;

      if (response && !head.record && response_error) begin
        tile_error[head.port] <= 1'b1;
      end

      if (end_ready) begin
        end_valid <= 1'b0;
      end
      if (done_ready) begin
        done_valid <= 1'b0;
      end
      if (retire) begin
        tile_error[head.port] <= 1'b0;
        if (head_tile.send_end) begin
          end_valid <= 1'b1;
        end
        if (head_tile.send_done) begin
          done_valid <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retire && head_tile.send_end) begin
      end_tag_id <= head_tile.tag_id;
      end_reason <= tile_written ? END_WRITTEN : END_MISSING;
    end
    if (retire && head_tile.send_done) begin
      done_context <= head_tile.context_id;
      done_tile_index <= head_tile.tile_index;
      done_written <= tile_written;
    end
  end

  logic unused_bid;
  assign unused_bid = ^m_axi_bid;

endmodule
