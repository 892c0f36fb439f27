// Proof checker of the tag state: a request of a stale generation never changes the state of its tag.
module ytd_tile_tracker_state_proof_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMPARE AND SET STAGE
    input logic                   cas_valid,
    input logic                   cas_gen_checked,  // check, end or timeout
    input tag_t                   cas_tag,
    input gen_t                   cas_gen,
    input logic                   check_resp_valid,
    input logic                   check_resp_ok,
    input logic                   free_next,

    // STATE WRITE
    input logic                   write,
    input tag_t                   write_tag,
    input tag_state_e             write_state,
    input gen_t                   write_gen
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

  // GHOST RECORD
  // A tag never written is free with generation zero.
  tag_state_e state;
  gen_t gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TAG_FREE;
      gen   <= '0;
    end else if (write && write_tag == watch) begin
      state <= write_state;
      gen   <= write_gen;
    end
  end

  logic stale;

  assign stale = cas_valid && cas_gen_checked && (cas_tag == watch) && (cas_gen != gen);

  // PROPERTIES
  p_stale_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(stale && write && write_tag == watch));

  p_stale_no_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(stale && free_next));

  p_stale_refused :
  assert property (@(posedge clk) disable iff (!rst_n) !(stale && check_resp_valid && check_resp_ok));

  p_generation_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write && write_tag == watch)
      || (write_state == TAG_FREE ? (state != TAG_FREE && write_gen == gen + 1'b1)
      : (write_state == TAG_ADMITTED || write_gen == gen)));

endmodule
