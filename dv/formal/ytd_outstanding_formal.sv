// Outstanding table under an issue stage that pushes only with room, and any B responses.
module ytd_outstanding_formal
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                table_push,
    input table_entry_t        table_entry,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid,
    input logic                end_ready,
    input logic                done_ready
);

  logic table_room;
  logic token_room;
  logic burst_room;
  logic m_axi_bready;
  logic end_valid;
  tag_id_t end_tag_id;
  tag_end_e end_reason;
  logic done_valid;
  context_t done_context;
  tile_idx_t done_tile_index;
  logic done_written;
  logic record_done;
  logic record_error;
  logic write_error;
  logic [BURST_COUNT_W-1:0] bursts_outstanding;
  logic table_overflow;

  ytd_result_writer_outstanding u_outstanding (
      .clk               (clk),
      .rst_n             (rst_n),
      .table_push        (table_push),
      .table_entry       (table_entry),
      .table_room        (table_room),
      .token_room        (token_room),
      .burst_room        (burst_room),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .end_valid         (end_valid),
      .end_ready         (end_ready),
      .end_tag_id        (end_tag_id),
      .end_reason        (end_reason),
      .done_valid        (done_valid),
      .done_ready        (done_ready),
      .done_context      (done_context),
      .done_tile_index   (done_tile_index),
      .done_written      (done_written),
      .record_done       (record_done),
      .record_error      (record_error),
      .write_error       (write_error),
      .bursts_outstanding(bursts_outstanding),
      .table_overflow    (table_overflow)
  );

  // RESET
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (first == !rst_n);
  end

  always_comb begin
    if (rst_n) begin
      assume (!table_push || (table_room && (table_entry.token ? token_room : burst_room)));
    end
  end

endmodule
