// Tag pool under admission stages that return a failed tag within three cycles of its take, and
// a state unit that frees only tags it holds.
module ytd_pool_formal
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    take,
    input logic    return_valid,
    input tag_id_t return_tag,
    input logic    free_valid,
    input tag_id_t free_tag
);

  localparam int unsigned ADMIT_STAGES = 3;

  logic    available;
  tag_id_t head;

  ytd_tile_tracker_pool u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .available   (available),
      .head        (head),
      .take        (take),
      .return_valid(return_valid),
      .return_tag  (return_tag),
      .free_valid  (free_valid),
      .free_tag    (free_tag)
  );

  // RESET
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (first == !rst_n);
  end

  // TAGS OUT OF THE POOL
  logic [NUM_TAGS-1:0] held;
  gen_t [NUM_TAGS-1:0] held_gen;
  logic [ADMIT_STAGES-1:0] taken;
  tag_id_t [ADMIT_STAGES-1:0] taken_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      taken <= '0;
    end else begin
      if (take) begin
        held[head.tag] <= 1'b1;
        held_gen[head.tag] <= head.gen;
      end
      if (return_valid) begin
        held[return_tag.tag] <= 1'b0;
      end
      if (free_valid) begin
        held[free_tag.tag] <= 1'b0;
      end
      taken <= {taken[ADMIT_STAGES-2:0], take};
      taken_tag <= {taken_tag[ADMIT_STAGES-2:0], head};
    end
  end

  logic return_recent;

  always_comb begin
    return_recent = 1'b0;
    for (int stage = 0; stage < ADMIT_STAGES; stage++) begin
      if (taken[stage] && taken_tag[stage] == return_tag) begin
        return_recent = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!take || available);
      assume (!return_valid || (held[return_tag.tag] && return_recent));
      assume (!free_valid || (held[free_tag.tag] && free_tag.gen == held_gen[free_tag.tag] + 1'b1));
      assume (!(return_valid && free_valid && return_tag.tag == free_tag.tag));
    end
  end

endmodule
