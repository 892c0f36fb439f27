// Proof checker of one free list: each row is in exactly one place and is handed out once.
module ytd_cell_buffer_free_list_proof_checker
  import ytd_pkg::*;
#(
    localparam int unsigned COUNT_W = ROW_W + 1
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic               pop,
    input logic               head_valid,
    input logic [  ROW_W-1:0] head_row,
    input logic               push,
    input logic [  ROW_W-1:0] push_row,
    input logic [COUNT_W-1:0] free_rows,

    // STORED ROWS
    input logic [COUNT_W-1:0] fresh,
    input logic [  ROW_W-1:0] write_ptr,
    input logic [  ROW_W-1:0] read_ptr,
    input logic [COUNT_W-1:0] stored,
    input logic               refill_read,
    input logic               read_pending,
    input logic [  ROW_W-1:0] read_data,
    input logic [  ROW_W-1:0] rows        [ROWS_PER_QUARTER]
);

  // WATCHED ROW
  // In a proof the watched row and the probed RAM address are registers with no reset or initial
  // value, which the solver picks freely. A simulation draws the row in every reset and moves the
  // probe by one address a cycle.
  logic [ROW_W-1:0] watch;
  logic [ROW_W-1:0] probe;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    watch <= watch;
    probe <= probe;
  end
`else
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= ROW_W'($urandom);
      probe <= '0;
    end else begin
      probe <= probe + 1'b1;
    end
  end
`endif

  // GHOST STATE
  logic handed_out;  // popped, not yet pushed back
  logic in_ram;
  logic [ROW_W-1:0] ram_address;
  logic [COUNT_W-1:0] rows_out;
  logic watch_pop;
  logic watch_push;
  logic watch_read;

  assign watch_pop  = pop && head_valid && (head_row == watch);
  assign watch_push = push && (push_row == watch);
  assign watch_read = refill_read && in_ram && (read_ptr == ram_address);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_out <= 1'b0;
      in_ram <= 1'b0;
      ram_address <= '0;
      rows_out <= '0;
    end else begin
      handed_out <= watch_pop || (handed_out && !watch_push);
      if (watch_push) begin
        in_ram <= 1'b1;
        ram_address <= write_ptr;
      end else if (watch_read) begin
        in_ram <= 1'b0;
      end
      rows_out <= rows_out + COUNT_W'(pop && head_valid) - COUNT_W'(push);
    end
  end

  // PLACES OF THE WATCHED ROW
  logic is_fresh;
  logic is_reading;
  logic is_head;
  logic [2:0] places;
  logic probe_stored;
  logic [ROW_W-1:0] ram_offset;
  logic [ROW_W-1:0] probe_offset;

  assign is_fresh = !fresh[ROW_W] && (fresh[ROW_W-1:0] <= watch);
  assign is_reading = read_pending && (read_data == watch);
  assign is_head = head_valid && (head_row == watch);
  assign places = 3'(is_fresh) + 3'(in_ram) + 3'(is_reading) + 3'(is_head) + 3'(handed_out);
  // Offsets from the read pointer wrap at the RAM depth
  assign ram_offset = ram_address - read_ptr;
  assign probe_offset = probe - read_ptr;
  assign probe_stored = COUNT_W'(probe_offset) < stored;

  // A proof needs every stored address for its induction step, a simulation the probe alone.
  logic repeated;

  always_comb begin
    repeated = 1'b0;
`ifdef FORMAL
    for (int address = 0; address < ROWS_PER_QUARTER; address++) begin
      logic [ROW_W-1:0] offset;
      offset = ROW_W'(address) - read_ptr;
      if (COUNT_W'(offset) < stored && rows[address] == watch
          && !(in_ram && ROW_W'(address) == ram_address)) begin
        repeated = 1'b1;
      end
    end
`else
    repeated = probe_stored && rows[probe] == watch && !(in_ram && probe == ram_address);
`endif
  end

  // PROPERTIES
  p_row_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(is_head && handed_out));

  p_row_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_rows + rows_out == COUNT_W'(ROWS_PER_QUARTER));

  p_row_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) places == 3'd1);

  p_row_in_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_ram || (rows[ram_address] == watch && COUNT_W'(ram_offset) < stored));

  p_ram_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_ptr == read_ptr + stored[ROW_W-1:0] && stored <= COUNT_W'(ROWS_PER_QUARTER));

  p_row_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      !repeated);

endmodule
