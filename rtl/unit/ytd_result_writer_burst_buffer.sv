// Per-port buffer of aligned 32-byte beats waiting for their burst to be issued.
module ytd_result_writer_burst_buffer
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           write,
    input  logic      [    AXI_STRB_W-1:0] write_strb,  // one cycle after write
    input  logic      [    AXI_DATA_W-1:0] write_data,  // one cycle after write
    input  logic                           read,
    output out_beat_t                      read_beat,   // one cycle after read
    output logic      [BUFFER_COUNT_W-1:0] used
);

  logic [BUFFER_ADDR_W-1:0] write_ptr;
  logic [BUFFER_ADDR_W-1:0] read_ptr;
  logic [$bits(out_beat_t)-1:0] read_word;
  logic slot_write;
  logic [BUFFER_ADDR_W-1:0] slot_addr;
  logic ram_write;
  logic [BUFFER_ADDR_W-1:0] ram_write_addr;
  out_beat_t ram_write_beat;

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      used <= '0;
    end else begin
      if (write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      // Up or down, to keep an adder off the late write
      if (write && !read) begin
        used <= used + 1'b1;
      end else if (read && !write) begin
        used <= used - 1'b1;
      end
    end
  end

  // WRITE REGISTERS
  // The slot waits one cycle for the strobes and data, which the row engine forms in the
  // cycle after the write, and the beat is registered once more before the RAM to keep the
  // byte rotation off the macro pins. The RAM is written two cycles after write. Its burst
  // passes the port queue and both issue stages first, so the beat is read at least one
  // cycle after this late write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_write <= 1'b0;
      ram_write  <= 1'b0;
    end else begin
      slot_write <= write;
      ram_write  <= slot_write;
    end
  end

  always_ff @(posedge clk) begin
    slot_addr <= write_ptr;
    if (slot_write) begin
      ram_write_addr <= slot_addr;
      ram_write_beat <= '{data: write_data, strb: write_strb};
    end
  end

  // BEAT STORAGE
  ytd_ram_1r1w #(
      .DEPTH(BUFFER_BEATS),
      .WIDTH($bits(out_beat_t))
  ) u_ram (
      .clk       (clk),
      .write     (ram_write),
      .write_addr(ram_write_addr),
      .write_data(ram_write_beat),
      .read      (read),
      .read_addr (read_ptr),
      .read_data (read_word)
  );

  assign read_beat = read_word;

endmodule
