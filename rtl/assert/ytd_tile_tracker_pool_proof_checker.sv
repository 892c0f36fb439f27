// Proof checker of the tag pool: a tag is handed out again only after it came back.
module ytd_tile_tracker_pool_proof_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    available,
    input tag_id_t head,
    input logic    take,
    input logic    return_valid,
    input tag_t    return_tag,
    input logic    free_valid,
    input tag_id_t free_tag
);

  // WATCHED TAG
  // In a proof the watched tag is a register with no reset or initial value, which the solver
  // picks freely. A simulation draws one in every reset.
  tag_t watch;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    watch <= watch;
  end
`else
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= TAG_W'($urandom);
    end
  end
`endif

  // GHOST STATE
  logic owned;
  logic ever_freed;  // the next take must carry a newer generation
  gen_t next_gen;
  logic watch_take;
  logic watch_return;
  logic watch_free;

  assign watch_take   = take && available && (head.tag == watch);
  assign watch_return = return_valid && (return_tag == watch);
  assign watch_free   = free_valid && (free_tag.tag == watch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= 1'b0;
      ever_freed <= 1'b0;
      next_gen <= '0;
    end else begin
      if (watch_take) begin
        owned <= 1'b1;
      end else if (watch_return || watch_free) begin
        owned <= 1'b0;
      end
      if (watch_free) begin
        ever_freed <= 1'b1;
        next_gen <= free_tag.gen;
      end
    end
  end

  // PROPERTIES
  p_tag_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(watch_take && owned));

  p_tag_fresh_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watch_take || head.gen == (ever_freed ? next_gen : '0));

endmodule
