// Small register FIFO of the result writer queues.
module ytd_result_writer_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8,
    parameter bit HEAD_REGISTERED = 1'b0,  // head from its own register, not the array
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = ADDR_W + 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,
    output logic               not_empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [ADDR_W-1:0] write_ptr;
  logic [ADDR_W-1:0] read_ptr;

  assign not_empty = count != '0;
  assign full = count == COUNT_W'(DEPTH);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == ADDR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == ADDR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= push_data;
    end
  end

  // HEAD
  if (HEAD_REGISTERED) begin : g_head_register
    logic [ADDR_W-1:0] next_ptr;
    logic [ WIDTH-1:0] head_q;
    logic [ WIDTH-1:0] next_head;

    // The entry behind the head is picked from the pointers alone, so a late pop only
    // selects between it and the held head.
    assign next_ptr = (read_ptr == ADDR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
    assign next_head = (count == COUNT_W'(1)) ? push_data : entries[next_ptr];
    assign head = head_q;

    always_ff @(posedge clk) begin
      if (pop) begin
        head_q <= next_head;
      end else if (!not_empty && push) begin
        head_q <= push_data;
      end
    end
  end else begin : g_head_array
    assign head = entries[read_ptr];
  end

endmodule
