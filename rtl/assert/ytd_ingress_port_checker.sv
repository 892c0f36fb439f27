// Handshake and staging assertions of the ingress tile port.
module ytd_ingress_port_checker
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tready,

    input logic  request_valid,
    input desc_t request_desc,
    input logic  resp_valid,

    input logic                   cell_valid,
    input logic                   cell_first,
    input logic [CELL_DATA_W-1:0] cell_data,
    input logic                   cell_take,

    input logic        enq_valid,
    input logic        enq_ready,
    input tag_t        enq_tag,
    input cell_t       enq_head_cell,
    input logic        abort_valid,
    input logic        abort_ready,
    input cell_t       abort_head_cell,
    input tile_cells_t abort_written,
    input tile_cells_t abort_unwritten,
    input logic        end_valid,
    input logic        end_ready,
    input tag_t        end_tag,

    input logic       stage_push,
    input logic       stage_pop,
    input logic [1:0] stage_count,


    input count_vec_t events
);

  logic [CNT_DROP_MALFORMED:CNT_DROP_DISABLED] drop_events;

  always_comb begin
    for (int index = CNT_DROP_DISABLED; index <= CNT_DROP_MALFORMED; index++) begin
      drop_events[index] = events[index] != '0;
    end
  end

  // RESET
  // The top gates tready in the first cycle of reset, the unit from the second
  a_tready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !tready);

  // ADMISSION REQUEST
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && !resp_valid |=> request_valid && $stable(
      request_desc
  ));

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> request_valid);

  a_request_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid |-> (32'(request_desc.cells) << 6) >= 32'(request_desc.payload_len)
      && (32'(request_desc.cells) << 6) < 32'(request_desc.payload_len) + 32'd64);

  // CELL WRITE
  a_cell_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_valid && !cell_take |=> cell_valid && $stable(
      cell_data
  ) && $stable(
      cell_first
  ));

  a_take_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cell_take |-> cell_valid);

  // QUEUE AND TRACKER HAND-OVER
  a_enq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && !enq_ready |=> enq_valid && $stable(
      enq_tag
  ) && $stable(
      enq_head_cell
  ));

  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_valid && !abort_ready |=> abort_valid && $stable(
      abort_head_cell
  ) && $stable(
      abort_written
  ) && $stable(
      abort_unwritten
  ));

  a_end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_ready |=> end_valid && $stable(
      end_tag
  ));

  a_abort_written :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> abort_written != '0);

  a_enq_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(enq_valid && (abort_valid || end_valid)));

  // STAGING FIFO
  a_stage_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) stage_push |-> stage_count < 2'd2);

  a_stage_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> stage_count != '0);

  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stage_count <= 2'd2);

  // EVENTS
  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drop_events));

endmodule
