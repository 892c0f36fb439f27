// Two-port RAM wrapper with one read and one write port, read data one cycle after the address.
module ytd_ram_1r1w #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  // A read of the address written in the same cycle returns the old word
  always_ff @(posedge clk) begin
    if (write) begin
      mem[write_addr] <= write_data;
    end
    if (read) begin
      read_data <= mem[read_addr];
    end
  end

endmodule
