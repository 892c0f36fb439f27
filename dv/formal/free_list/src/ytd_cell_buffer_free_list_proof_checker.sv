// Proof checker of one free list: each row is handed out once until it comes back.
module ytd_cell_buffer_free_list_proof_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             pop,
    input logic             head_valid,
    input logic [ROW_W-1:0] head_row,
    input logic             push,
    input logic [ROW_W-1:0] push_row,
    input logic [  ROW_W:0] free_rows
);

  // WATCHED ROW
  // The proofs leave the watched row free, and a simulation draws one in every reset.
  logic [ROW_W-1:0] watch;

`ifdef FORMAL
  (* anyconst *) logic [ROW_W-1:0] watch_choice;
  assign watch = watch_choice;
`else
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= ROW_W'($urandom);
    end
  end
`endif

  // GHOST STATE
  logic handed_out;
  logic watch_pop;
  logic watch_push;
  logic [ROW_W:0] rows_out;

  assign watch_pop  = pop && head_valid && (head_row == watch);
  assign watch_push = push && (push_row == watch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_out <= 1'b0;
      rows_out   <= '0;
    end else begin
      handed_out <= watch_pop || (handed_out && !watch_push);
      rows_out   <= rows_out + (ROW_W + 1)'(pop && head_valid) - (ROW_W + 1)'(push);
    end
  end

  // PROPERTIES
  p_row_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(head_valid && head_row == watch && handed_out));

  p_row_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_rows + rows_out == (ROW_W + 1)'(ROWS_PER_QUARTER));

endmodule
