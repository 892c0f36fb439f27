// Free tag pool: fresh tags first, then ended tags from a RAM FIFO, with a short staging buffer.
module ytd_tile_tracker_pool
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TAKE
    output logic    available,
    output tag_id_t head,
    input  logic    take,

    // TAGS OF FAILED ADMISSIONS
    input logic    return_valid,
    input tag_id_t return_tag,

    // TAGS THAT ENDED, GENERATION ALREADY ADVANCED
    input logic    free_valid,
    input tag_id_t free_tag
);

  // A failed admission can come back in the cycle a fresh tag is taken, so the three admission
  // stages can leave four tags waiting here.
  localparam int unsigned RETURN_DEPTH = 4;
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned BUFFER_COUNT_W = 3;

  // RAM FIFO
  logic [TAG_W-1:0] write_pointer;
  logic [TAG_W-1:0] read_pointer;
  logic [TAG_COUNT_W-1:0] ram_count;
  logic [TAG_COUNT_W-1:0] fresh;
  logic ram_read;
  logic ram_read_q;
  tag_id_t ram_data;

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(TAG_ID_W)
  ) u_free_ram (
      .clk       (clk),
      .write     (free_valid),
      .write_addr(write_pointer),
      .write_data(free_tag),
      .read      (ram_read),
      .read_addr (read_pointer),
      .read_data (ram_data)
  );

  // RETURN BUFFER
  tag_id_t return_buffer[RETURN_DEPTH];
  logic [BUFFER_COUNT_W-1:0] return_count;

  // STAGING BUFFER
  tag_id_t stage_buffer[STAGE_DEPTH];
  logic [BUFFER_COUNT_W-1:0] stage_count;
  logic take_return;
  logic take_stage;
  logic refill_fresh;
  logic stage_push;
  tag_id_t stage_push_tag;

  assign available = (return_count != '0) || (stage_count != '0);
  assign head = (return_count != '0) ? return_buffer[0] : stage_buffer[0];
  assign take_return = take && (return_count != '0);
  assign take_stage = take && (return_count == '0);

  // Refill keeps the reads in flight within the staging room, not counting this cycle's take.
  always_comb begin
    refill_fresh = 1'b0;
    ram_read = 1'b0;
    if ((32'(stage_count) + 32'(ram_read_q)) < STAGE_DEPTH) begin
      if (fresh < TAG_COUNT_W'(NUM_TAGS)) begin
        refill_fresh = 1'b1;
      end else if (ram_count != '0) begin
        ram_read = 1'b1;
      end
    end
  end

  assign stage_push = refill_fresh || ram_read_q;
  assign stage_push_tag = refill_fresh ? '{gen: '0, tag: fresh[TAG_W-1:0]} : ram_data;

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      ram_count <= '0;
      fresh <= '0;
      ram_read_q <= 1'b0;
    end else begin
      if (free_valid) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (ram_read) begin
        read_pointer <= read_pointer + 1'b1;
      end
      ram_count <= ram_count + TAG_COUNT_W'(free_valid) - TAG_COUNT_W'(ram_read);
      if (refill_fresh) begin
        fresh <= fresh + 1'b1;
      end
      ram_read_q <= ram_read;
    end
  end

  // BUFFERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_count <= '0;
      stage_count  <= '0;
    end else begin
      return_count <= return_count + BUFFER_COUNT_W'(return_valid) - BUFFER_COUNT_W'(take_return);
      stage_count  <= stage_count + BUFFER_COUNT_W'(stage_push) - BUFFER_COUNT_W'(take_stage);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < RETURN_DEPTH; entry++) begin
      logic [BUFFER_COUNT_W-1:0] remaining;
      remaining = return_count - BUFFER_COUNT_W'(take_return);
      if (take_return && entry < RETURN_DEPTH - 1) begin
        return_buffer[entry] <= return_buffer[entry+1];
      end
      if (return_valid && BUFFER_COUNT_W'(entry) == remaining) begin
        return_buffer[entry] <= return_tag;
      end
    end
    for (int entry = 0; entry < STAGE_DEPTH; entry++) begin
      logic [BUFFER_COUNT_W-1:0] remaining;
      remaining = stage_count - BUFFER_COUNT_W'(take_stage);
      if (take_stage && entry < STAGE_DEPTH - 1) begin
        stage_buffer[entry] <= stage_buffer[entry+1];
      end
      if (stage_push && BUFFER_COUNT_W'(entry) == remaining) begin
        stage_buffer[entry] <= stage_push_tag;
      end
    end
  end

endmodule
