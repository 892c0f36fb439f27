// Per-port buffer of aligned 32-byte beats waiting for their burst to be issued.
module ytd_result_writer_burst_buffer
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           write,
    input  out_beat_t                      write_beat,
    input  logic                           read,
    output out_beat_t                      read_beat,   // one cycle after read
    output logic      [BUFFER_COUNT_W-1:0] used
);

  logic [BUFFER_ADDR_W-1:0] write_ptr;
  logic [BUFFER_ADDR_W-1:0] read_ptr;
  logic [$bits(out_beat_t)-1:0] read_word;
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
      used <= used + BUFFER_COUNT_W'(write) - BUFFER_COUNT_W'(read);
    end
  end

  // WRITE REGISTER
  // The beat is registered once more before the RAM to keep the byte rotation off the
  // macro pins. Its burst passes the port queue and the issue stage first, so the beat
  // is read at least one cycle after this late write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_write <= 1'b0;
    end else begin
      ram_write <= write;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      ram_write_addr <= write_ptr;
      ram_write_beat <= write_beat;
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
