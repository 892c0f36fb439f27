// Free rows of one quarter, a FIFO in RAM behind a registered head and a fresh-row counter.
module ytd_cell_buffer_free_list
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             pop,
    output logic             head_valid,
    output logic [ROW_W-1:0] head_row,

    input logic             push,
    input logic [ROW_W-1:0] push_row,

    output logic [ROW_W:0] free_rows
);

  localparam int unsigned COUNT_W = ROW_W + 1;

  logic [COUNT_W-1:0] fresh;  // rows never handed out since reset
  logic [  ROW_W-1:0] write_ptr;
  logic [  ROW_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;  // rows held in the RAM
  logic               read_pending;
  logic [  ROW_W-1:0] read_data;
  logic               head_empty;
  logic               fresh_left;
  logic               refill_fresh;
  logic               refill_read;

  // REFILL
  assign head_empty   = !head_valid || pop;
  assign fresh_left   = !fresh[ROW_W];
  assign refill_fresh = head_empty && !read_pending && fresh_left;
  assign refill_read  = head_empty && !read_pending && !fresh_left && (stored != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_row <= '0;
      fresh <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= refill_read;
      if (refill_fresh) begin
        head_valid <= 1'b1;
        head_row <= fresh[ROW_W-1:0];
        fresh <= fresh + 1'b1;
      end else if (read_pending) begin
        head_valid <= 1'b1;
        head_row   <= read_data;
      end else if (pop) begin
        head_valid <= 1'b0;
      end
    end
  end

  // RAM POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (refill_read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(push) - COUNT_W'(refill_read);
    end
  end

  // Reads and writes never meet on one address, because a read needs a stored row and a push needs a row outside the RAM
  ytd_ram_1r1w #(
      .DEPTH(ROWS_PER_QUARTER),
      .WIDTH(ROW_W)
  ) u_rows (
      .clk       (clk),
      .write     (push),
      .write_addr(write_ptr),
      .write_data(push_row),
      .read      (refill_read),
      .read_addr (read_ptr),
      .read_data (read_data)
  );

  // FREE ROW COUNT
  assign free_rows = stored + COUNT_W'(head_valid) + COUNT_W'(read_pending)
      + (COUNT_W'(ROWS_PER_QUARTER) - fresh);

endmodule
