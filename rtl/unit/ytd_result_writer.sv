// Result writer: places accelerator results into the stream surfaces over AXI4.
module ytd_result_writer
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ytd_cfg_if.unit            cfg,
    ytd_grant_if.unit          grant,
    ytd_result_if.writer       result,
    ytd_frame_if.writer        frame,
    ytd_acc_status_if.observer acc_status,
    ytd_status_if.writer       status,

    // RESULT PORTS
    input  logic [NUM_ACCS-1:0]                    acc_reset,
    input  logic [NUM_ACCS-1:0]                    res_tvalid,
    output logic [NUM_ACCS-1:0]                    res_tready,
    input  logic [NUM_ACCS-1:0][STREAM_DATA_W-1:0] res_tdata,
    input  logic [NUM_ACCS-1:0][STREAM_KEEP_W-1:0] res_tkeep,
    input  logic [NUM_ACCS-1:0]                    res_tlast,
    input  logic [NUM_ACCS-1:0]                    res_tuser,

    // AXI4 WRITE MASTER
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    output count_vec_t events
);

  // ADMISSION
  logic [NUM_ACCS-1:0] header_request;
  logic [NUM_ACCS-1:0] header_take;
  logic [NUM_ACCS-1:0] geom_load;
  logic [NUM_ACCS-1:0] geom_ready;
  logic [NUM_ACCS-1:0] decide;
  tile_geom_t geom;
  decide_e decide_kind;
  logic decide_frame_ok;
  context_t decide_context;
  tile_idx_t decide_tile_index;
  logic stale_result;
  logic late_result;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic admission_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  ytd_result_writer_admission u_admission (
      .clk                (clk),
      .rst_n              (rst_n),
      .grant_valid        (grant.valid),
      .grant_tag_id       (grant.tag_id),
      .grant_desc         (grant.desc),
      .grant_frame_seq    (grant.frame_seq),
      .stream_cfg         (cfg.stream_cfg),
      .level_cfg          (cfg.level_cfg),
      .header_request     (header_request),
      .header_data        (res_tdata),
      .header_take        (header_take),
      .result_check_valid (result.check_valid),
      .result_check_ready (result.check_ready),
      .result_check_tag_id(result.check_tag_id),
      .result_check_acc   (result.check_acc),
      .result_resp_valid  (result.check_resp_valid),
      .result_resp_ok     (result.check_resp_ok),
      .frame_check_valid  (frame.check_valid),
      .frame_check_ready  (frame.check_ready),
      .frame_check_stream (frame.check_stream),
      .frame_check_seq    (frame.check_seq),
      .frame_resp_valid   (frame.check_resp_valid),
      .frame_resp_ok      (frame.check_resp_ok),
      .frame_resp_context (frame.check_resp_context),
      .geom_load          (geom_load),
      .geom               (geom),
      .geom_ready         (geom_ready),
      .decide             (decide),
      .decide_kind        (decide_kind),
      .decide_frame_ok    (decide_frame_ok),
      .decide_context     (decide_context),
      .decide_tile_index  (decide_tile_index),
      .stale_result       (stale_result),
      .late_result        (late_result),
      .queue_overflow     (admission_overflow)
  );

  // ROW ENGINES AND BURST BUFFERS
  logic [NUM_ACCS-1:0] beat_write;
  logic [NUM_ACCS-1:0][AXI_STRB_W-1:0] beat_strb;
  logic [NUM_ACCS-1:0][AXI_DATA_W-1:0] beat_data;
  logic [NUM_ACCS-1:0][BUFFER_COUNT_W-1:0] buffer_used;
  logic [NUM_ACCS-1:0] buffer_read;
  out_beat_t [NUM_ACCS-1:0] buffer_beat;
  burst_entry_t [NUM_ACCS-1:0] queue_head;
  logic [NUM_ACCS-1:0] queue_valid;
  logic [NUM_ACCS-1:0] queue_pop;
  logic [NUM_ACCS-1:0] head_killed;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic [NUM_ACCS-1:0][NUM_PACKET_IDS-1:0] kill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_ACCS-1:0] flush_result;
  logic [NUM_ACCS-1:0] result_error;
  logic [NUM_ACCS-1:0] result_length;
  logic [NUM_ACCS-1:0] header_presented;
  logic [NUM_ACCS-1:0] timed_out;

  for (genvar port = 0; port < NUM_ACCS; port++) begin : g_port
    ytd_result_writer_row_engine u_row_engine (
        .clk              (clk),
        .rst_n            (rst_n),
        .tvalid           (res_tvalid[port]),
        .tready           (res_tready[port]),
        .tdata            (res_tdata[port]),
        .tlast            (res_tlast[port]),
        .tuser            (res_tuser[port]),
        .flushing         (acc_status.flushing[port]),
        .acc_reset        (acc_reset[port]),
        .abandon          (result.abandon[port]),
        .abandon_tag_id   (result.abandon_tag_id),
        .timeout          (cfg.global_cfg.timeout),
        .header_presented (header_presented[port]),
        .header_request   (header_request[port]),
        .header_take      (header_take[port]),
        .geom_load        (geom_load[port]),
        .geom_in          (geom),
        .geom_ready       (geom_ready[port]),
        .decide           (decide[port]),
        .decide_kind      (decide_kind),
        .decide_frame_ok  (decide_frame_ok),
        .decide_context   (decide_context),
        .decide_tile_index(decide_tile_index),
        .beat_write       (beat_write[port]),
        .beat_strb        (beat_strb[port]),
        .beat_data        (beat_data[port]),
        .buffer_used      (buffer_used[port]),
        .queue_head       (queue_head[port]),
        .queue_valid      (queue_valid[port]),
        .queue_pop        (queue_pop[port]),
        .head_killed      (head_killed[port]),
        .kill             (kill[port]),
        .flush_result     (flush_result[port]),
        .result_error     (result_error[port]),
        .result_length    (result_length[port]),
        .timed_out        (timed_out[port])
    );

    ytd_result_writer_burst_buffer u_burst_buffer (
        .clk       (clk),
        .rst_n     (rst_n),
        .write     (beat_write[port]),
        .write_strb(beat_strb[port]),
        .write_data(beat_data[port]),
        .read      (buffer_read[port]),
        .read_beat (buffer_beat[port]),
        .used      (buffer_used[port])
    );
  end

  // ISSUE STAGE
  logic table_push;
  table_entry_t table_entry;
  logic table_room;
  logic token_room;
  logic burst_room;
  logic write_idle;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic issue_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  ytd_result_writer_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .drain         (cfg.global_cfg.drain),
      .queue_valid   (queue_valid),
      .queue_head    (queue_head),
      .queue_pop     (queue_pop),
      .head_killed   (head_killed),
      .buffer_read   (buffer_read),
      .buffer_beat   (buffer_beat),
      .record_valid  (frame.record_valid),
      .record_ready  (frame.record_ready),
      .record_addr   (frame.record_addr),
      .record_data   (frame.record_data),
      .table_push    (table_push),
      .table_entry   (table_entry),
      .table_room    (table_room),
      .token_room    (token_room),
      .burst_room    (burst_room),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .write_idle    (write_idle),
      .queue_overflow(issue_overflow)
  );

  // OUTSTANDING TABLE
  logic write_error;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic table_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BURST_COUNT_W-1:0] bursts_outstanding;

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
      .end_valid         (result.end_valid),
      .end_ready         (result.end_ready),
      .end_tag_id        (result.end_tag_id),
      .end_reason        (result.end_reason),
      .done_valid        (frame.done_valid),
      .done_ready        (frame.done_ready),
      .done_context      (frame.done_context),
      .done_tile_index   (frame.done_tile_index),
      .done_written      (frame.done_written),
      .record_done       (frame.record_done),
      .record_error      (frame.record_error),
      .write_error       (write_error),
      .bursts_outstanding(bursts_outstanding),
      .table_overflow    (table_overflow)
  );

  assign status.axi_idle = (bursts_outstanding == '0) && write_idle;

  // PORT ACTIVITY FOR THE TRACKER'S TIMERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result.port_ready   <= '0;
      result.header_valid <= '0;
    end else begin
      result.port_ready   <= res_tready;
      result.header_valid <= header_presented;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_ACCS; port++) begin
      result.header_tag_id[port] <= res_tdata[port][TAG_ID_W-1:0];
    end
  end

  // EVENTS
  localparam int unsigned PORT_COUNT_W = $clog2(NUM_ACCS) + 1;

  function automatic logic [COUNT_STEP_W-1:0] count_ports(logic [NUM_ACCS-1:0] pulses);
    logic [PORT_COUNT_W-1:0] total;
    total = '0;
    for (int port = 0; port < NUM_ACCS; port++) begin
      total = total + PORT_COUNT_W'(pulses[port]);
    end
    return COUNT_STEP_W'(total);
  endfunction

  // The port pulses are registered before they are counted, to keep the port count off
  // the result streams. Counters move two cycles after their event.
  logic stale_held;
  logic late_held;
  logic write_error_held;
  logic [NUM_ACCS-1:0] flush_held;
  logic [NUM_ACCS-1:0] result_error_held;
  logic [NUM_ACCS-1:0] result_length_held;
  logic [NUM_ACCS-1:0] timed_out_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_held <= 1'b0;
      late_held <= 1'b0;
      write_error_held <= 1'b0;
      flush_held <= '0;
      result_error_held <= '0;
      result_length_held <= '0;
      timed_out_held <= '0;
      events <= '0;
    end else begin
      stale_held <= stale_result;
      late_held <= late_result;
      write_error_held <= write_error;
      flush_held <= flush_result;
      result_error_held <= result_error;
      result_length_held <= result_length;
      timed_out_held <= timed_out;
      events <= '0;
      events[CNT_STALE_RESULT] <= COUNT_STEP_W'(stale_held);
      events[CNT_LATE_RESULT] <= COUNT_STEP_W'(late_held);
      events[CNT_FLUSH_RESULT] <= count_ports(flush_held);
      events[CNT_RESULT_ERROR] <= count_ports(result_error_held);
      events[CNT_RESULT_LENGTH] <= count_ports(result_length_held);
      events[CNT_WRITE_ERROR] <= COUNT_STEP_W'(write_error_held);
      events[CNT_TIMEOUT] <= count_ports(timed_out_held);
    end
  end

  // Keep is ignored, the geometry gives the row length
  logic unused_keep;
  assign unused_keep = ^res_tkeep;

endmodule
