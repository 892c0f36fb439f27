// Handshake, AXI rule and queue assertions of the result writer.
module ytd_result_writer_checker
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic drain,

    // AXI
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,

    // RESULT PORTS
    input logic [NUM_ACCS-1:0] res_tvalid,
    input logic [NUM_ACCS-1:0] res_tready,
    input logic [NUM_ACCS-1:0] res_tlast,
    input logic [NUM_ACCS-1:0] acc_reset,
    input logic [NUM_ACCS-1:0] header_presented,
    input logic [NUM_ACCS-1:0] timed_out,
    input logic [NUM_ACCS-1:0] header_request,
    input logic [NUM_ACCS-1:0] header_take,

    // TRACKER
    input logic    result_check_valid,
    input logic    result_check_ready,
    input tag_id_t result_check_tag_id,
    input acc_t    result_check_acc,
    input logic    end_valid,
    input logic    end_ready,
    input tag_id_t end_tag_id,
    input tag_end_e end_reason,

    // SEQUENCER
    input logic       frame_check_valid,
    input logic       frame_check_ready,
    input stream_t    frame_check_stream,
    input frame_seq_t frame_check_seq,
    input logic       done_valid,
    input logic       done_ready,
    input context_t   done_context,
    input tile_idx_t  done_tile_index,
    input logic       done_written,
    input logic       record_valid,
    input logic       record_ready,

    // INTERNAL
    input logic                     axi_idle,
    input logic [BURST_COUNT_W-1:0] bursts_outstanding,
    input logic                     admission_overflow,
    input logic                     issue_overflow,
    input logic                     table_overflow
);

  localparam int unsigned PAGE_BEATS = 4096 / AXI_STRB_W;

  // AW CHANNEL
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awid == '0) && (m_axi_awsize == 3'd5) && (m_axi_awburst == 2'b01) &&
      (m_axi_awcache == 4'b0011));

  aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awaddr[4:0] == '0) && (m_axi_awlen < 8'(AXI_MAX_BEATS)));

  aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (int'(m_axi_awaddr[11:5]) + int'(m_axi_awlen)) < PAGE_BEATS);

  aw_drain :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && (!$past(
      m_axi_awvalid
  ) || $past(
      m_axi_awready
  )) |-> !$past(
      drain
  ));

  // W CHANNEL
  logic [4:0] w_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beats <= '0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      w_beats <= m_axi_wlast ? '0 : w_beats + 1'b1;
    end
  end

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb != '0);

  w_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> w_beats < 5'(AXI_MAX_BEATS));

  // OUTSTANDING BURSTS AND IDLE
  outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      bursts_outstanding <= BURST_COUNT_W'(AXI_OUTSTANDING));

  b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready |-> bursts_outstanding != '0);

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_idle |-> !m_axi_awvalid && !m_axi_wvalid && (bursts_outstanding == '0));

  // QUEUES
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !admission_overflow && !issue_overflow && !table_overflow);

  // UNIT HANDSHAKES
  result_check_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_check_valid && !result_check_ready |=> result_check_valid &&
      $stable(
      result_check_tag_id
  ) && $stable(
      result_check_acc
  ));

  frame_check_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_check_valid && !frame_check_ready |=> frame_check_valid &&
      $stable(
      frame_check_stream
  ) && $stable(
      frame_check_seq
  ));

  end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_ready |=> end_valid && $stable(
      end_tag_id
  ) && $stable(
      end_reason
  ));

  done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_context
  ) && $stable(
      done_tile_index
  ) && $stable(
      done_written
  ));

  record_taken :
  assert property (@(posedge clk) disable iff (!rst_n) record_ready |-> record_valid);

  // RESULT PORTS
  // The top gates res_tready in the first cycle of reset, the unit from the second
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> (res_tready == '0) && !record_ready);

  // The header pick is registered, so a flush or the accelerator's reset can withdraw the
  // header in the cycle of the take. A take needs the port's request in that same cycle.
  header_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(header_take));

  header_take_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (header_take & ~header_request) == '0);

  // A result that times out takes no beat after the cycle in which its wait reached the limit.
  // A packet that acc_reset ends takes no further beat, so the port's next beat after the reset
  // is taken as a header. A packet is open from a header taken without tlast to its tlast.
  logic [NUM_ACCS-1:0] res_take;
  logic [NUM_ACCS-1:0] packet_open;
  logic [NUM_ACCS-1:0] packet_reset;  // acc_reset ended the open packet, no beat taken since

  assign res_take = res_tvalid & res_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open  <= '0;
      packet_reset <= '0;
    end else begin
      for (int port = 0; port < NUM_ACCS; port++) begin
        if (res_take[port]) begin
          packet_open[port]  <= !res_tlast[port];
          packet_reset[port] <= 1'b0;
        end else if (acc_reset[port] && packet_open[port]) begin
          packet_open[port]  <= 1'b0;
          packet_reset[port] <= 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_ACCS; port++) begin : g_port
    timeout_stops_port :
    assert property (@(posedge clk) disable iff (!rst_n) timed_out[port] |=> !res_tready[port]);

    // Only a row of the packet in progress can be taken in the cycle of the reset
    reset_takes_no_header :
    assert property (@(posedge clk) disable iff (!rst_n)
        acc_reset[port] && res_take[port] |-> packet_open[port] && !header_presented[port]);

    reset_then_header :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_take[port] && packet_reset[port] |-> header_presented[port])
    else $error("port %0d took a beat into a packet that acc_reset had ended", port);
  end

endmodule
