// Single-port RAM wrapper, one access per cycle, read data one cycle after the address.
module ytd_ram_1rw #(
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  // A write returns nothing on the read port, as the macros do
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        mem[addr] <= write_data;
      end else begin
        read_data <= mem[addr];
      end
    end
  end

endmodule
