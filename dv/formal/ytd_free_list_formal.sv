// Free list under a buffer that pops only a valid head and pushes only rows it holds.
module ytd_free_list_formal
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             pop,
    input logic             push,
    input logic [ROW_W-1:0] push_row
);

  logic             head_valid;
  logic [ROW_W-1:0] head_row;
  logic [  ROW_W:0] free_rows;

  ytd_cell_buffer_free_list u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (pop),
      .head_valid(head_valid),
      .head_row  (head_row),
      .push      (push),
      .push_row  (push_row),
      .free_rows (free_rows)
  );

  // RESET
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (first == !rst_n);
  end

  // ROWS HELD BY THE BUFFER
  logic [ROWS_PER_QUARTER-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (pop) begin
        held[head_row] <= 1'b1;
      end
      if (push) begin
        held[push_row] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!pop || head_valid);
      assume (!push || held[push_row]);
    end
  end

  // EVERY ROW IN ONE PLACE
  // The checker follows one row. Its induction step also needs the other rows in one place each,
  // or a repeated row could overfill the RAM.
  logic [ROWS_PER_QUARTER-1:0] one_place;

  always_comb begin
    for (int row = 0; row < ROWS_PER_QUARTER; row++) begin
      logic [ROW_W+1:0] places;
      places = (ROW_W + 2)'(held[row]) + (ROW_W + 2)'(head_valid && head_row == ROW_W'(row))
          + (ROW_W + 2)'(u_free_list.read_pending && u_free_list.read_data == ROW_W'(row))
          + (ROW_W + 2)'(!u_free_list.fresh[ROW_W] && u_free_list.fresh[ROW_W-1:0] <= ROW_W'(row));
      for (int address = 0; address < ROWS_PER_QUARTER; address++) begin
        logic [ROW_W-1:0] offset;
        offset = ROW_W'(address) - u_free_list.read_ptr;
        if ((ROW_W + 1)'(offset) < u_free_list.stored
            && u_free_list.u_rows.mem[address] == ROW_W'(row)) begin
          places = places + 1'b1;
        end
      end
      one_place[row] = places == 1;
    end
  end

  p_rows_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) &one_place);

  p_held_watch :
  assert property (@(posedge clk) disable iff (!rst_n)
      held[u_free_list.u_proof_checker.watch] == u_free_list.u_proof_checker.handed_out);

endmodule
