// Proof checker of the outstanding table: a tile outcome leaves after the B of every burst before it.
module ytd_result_writer_outstanding_proof_checker
(
    input logic clk,
    input logic rst_n,

    input logic table_push,
    input logic table_token,
    input logic table_send_done,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic done_valid,
    input logic done_ready
);

  // A proof keeps the counts narrow, since its depth is far below their wrap
`ifdef FORMAL
  localparam int unsigned COUNT_W = 5;
`else
  localparam int unsigned COUNT_W = 32;
`endif

  // WATCHED OUTCOME
  // In a proof the watched outcome is a register with no reset or initial value, which the solver
  // picks freely. A simulation draws one of the first 16 in every reset.
  logic [COUNT_W-1:0] watch;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    watch <= watch;
  end
`else
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= COUNT_W'($urandom_range(15));
    end
  end
`endif

  // GHOST COUNTS
  logic [COUNT_W-1:0] bursts_pushed;
  logic [COUNT_W-1:0] responses;
  logic [COUNT_W-1:0] outcomes_pushed;
  logic [COUNT_W-1:0] outcomes_sent;
  logic [COUNT_W-1:0] bursts_before;  // bursts pushed ahead of the watched outcome
  logic done_shown;  // done_valid already seen for the outcome on the port

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_pushed <= '0;
      responses <= '0;
      outcomes_pushed <= '0;
      outcomes_sent <= '0;
      bursts_before <= '0;
      done_shown <= 1'b0;
    end else begin
      if (table_push && !table_token) begin
        bursts_pushed <= bursts_pushed + 1'b1;
      end
      if (table_push && table_token && table_send_done) begin
        outcomes_pushed <= outcomes_pushed + 1'b1;
        if (outcomes_pushed == watch) begin
          bursts_before <= bursts_pushed;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        responses <= responses + 1'b1;
      end
      done_shown <= done_valid && !done_ready;
      if (done_valid && done_ready) begin
        outcomes_sent <= outcomes_sent + 1'b1;
      end
    end
  end

  // PROPERTIES
  p_done_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(done_valid && !done_shown && outcomes_sent == watch) || responses >= bursts_before);

  p_done_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(done_valid && !done_shown) || outcomes_sent < outcomes_pushed);

endmodule
