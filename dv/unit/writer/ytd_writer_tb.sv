// Result writer with flat ports for the testbench, one set of stream signals per result port.
module ytd_writer_tb
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input  global_cfg_t                                   global_cfg,
    input  stream_cfg_t [NUM_STREAMS-1:0]                 stream_cfg,
    input  level_cfg_t  [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_cfg,
    input  logic        [   NUM_ACCS-1:0]                 flushing,
    input  logic        [   NUM_ACCS-1:0]                 acc_reset,
    output time_t                                         now,
    output logic                                          axi_idle,

    // GRANT BUS
    input logic       grant_valid,
    input tag_id_t    grant_tag_id,
    input desc_t      grant_desc,
    input frame_seq_t grant_frame_seq,
    input time_t      grant_deadline,
    input time_t      grant_late_time,
    input time_t      grant_admit_time,

    // TRACKER SIDE
    output logic                    result_check_valid,
    input  logic                    result_check_ready,
    output tag_id_t                 result_check_tag_id,
    output acc_t                    result_check_acc,
    input  logic                    result_check_resp_valid,
    input  logic                    result_check_resp_ok,
    output logic                    result_end_valid,
    input  logic                    result_end_ready,
    output tag_id_t                 result_end_tag_id,
    output tag_end_e                result_end_reason,
    input  logic     [NUM_ACCS-1:0] result_abandon,
    input  tag_id_t                 result_abandon_tag_id,
    output logic     [NUM_ACCS-1:0] result_port_ready,
    output logic     [NUM_ACCS-1:0] result_header_valid,
    output tag_id_t  [NUM_ACCS-1:0] result_header_tag_id,

    // SEQUENCER SIDE
    output logic                                         frame_check_valid,
    input  logic                                         frame_check_ready,
    output stream_t                                      frame_check_stream,
    output frame_seq_t                                   frame_check_seq,
    input  logic                                         frame_check_resp_valid,
    input  logic                                         frame_check_resp_ok,
    input  context_t                                     frame_check_resp_context,
    output logic                                         frame_done_valid,
    input  logic                                         frame_done_ready,
    output context_t                                     frame_done_context,
    output tile_idx_t                                    frame_done_tile_index,
    output logic                                         frame_done_written,
    input  logic                                         frame_record_valid,
    output logic                                         frame_record_ready,
    input  addr_t                                        frame_record_addr,
    input  logic      [RECORD_BEATS-1:0][AXI_DATA_W-1:0] frame_record_data,
    output logic                                         frame_record_done,
    output logic                                         frame_record_error,

    // RESULT PORTS
    input  logic                     res0_tvalid,
    output logic                     res0_tready,
    input  logic [STREAM_DATA_W-1:0] res0_tdata,
    input  logic [STREAM_KEEP_W-1:0] res0_tkeep,
    input  logic                     res0_tlast,
    input  logic                     res0_tuser,

    input  logic                     res1_tvalid,
    output logic                     res1_tready,
    input  logic [STREAM_DATA_W-1:0] res1_tdata,
    input  logic [STREAM_KEEP_W-1:0] res1_tkeep,
    input  logic                     res1_tlast,
    input  logic                     res1_tuser,

    input  logic                     res2_tvalid,
    output logic                     res2_tready,
    input  logic [STREAM_DATA_W-1:0] res2_tdata,
    input  logic [STREAM_KEEP_W-1:0] res2_tkeep,
    input  logic                     res2_tlast,
    input  logic                     res2_tuser,

    input  logic                     res3_tvalid,
    output logic                     res3_tready,
    input  logic [STREAM_DATA_W-1:0] res3_tdata,
    input  logic [STREAM_KEEP_W-1:0] res3_tkeep,
    input  logic                     res3_tlast,
    input  logic                     res3_tuser,

    input  logic                     res4_tvalid,
    output logic                     res4_tready,
    input  logic [STREAM_DATA_W-1:0] res4_tdata,
    input  logic [STREAM_KEEP_W-1:0] res4_tkeep,
    input  logic                     res4_tlast,
    input  logic                     res4_tuser,

    input  logic                     res5_tvalid,
    output logic                     res5_tready,
    input  logic [STREAM_DATA_W-1:0] res5_tdata,
    input  logic [STREAM_KEEP_W-1:0] res5_tkeep,
    input  logic                     res5_tlast,
    input  logic                     res5_tuser,

    input  logic                     res6_tvalid,
    output logic                     res6_tready,
    input  logic [STREAM_DATA_W-1:0] res6_tdata,
    input  logic [STREAM_KEEP_W-1:0] res6_tkeep,
    input  logic                     res6_tlast,
    input  logic                     res6_tuser,

    input  logic                     res7_tvalid,
    output logic                     res7_tready,
    input  logic [STREAM_DATA_W-1:0] res7_tdata,
    input  logic [STREAM_KEEP_W-1:0] res7_tkeep,
    input  logic                     res7_tlast,
    input  logic                     res7_tuser,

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

  // UNIT INTERFACES
  ytd_cfg_if cfg ();
  ytd_grant_if grant ();
  ytd_result_if result ();
  ytd_frame_if frame ();
  ytd_acc_status_if acc_status ();
  ytd_status_if status ();

  logic [NUM_ACCS-1:0] res_tvalid;
  logic [NUM_ACCS-1:0] res_tready;
  logic [NUM_ACCS-1:0][STREAM_DATA_W-1:0] res_tdata;
  logic [NUM_ACCS-1:0][STREAM_KEEP_W-1:0] res_tkeep;
  logic [NUM_ACCS-1:0] res_tlast;
  logic [NUM_ACCS-1:0] res_tuser;

  // TIME BASE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  assign cfg.global_cfg = global_cfg;
  assign cfg.class_cfg = '0;
  assign cfg.acc_cfg = '0;
  assign cfg.stream_cfg = stream_cfg;
  assign cfg.level_cfg = level_cfg;
  assign cfg.min_estimate = '0;
  assign cfg.flush_request = '0;
  assign cfg.now = now;

  // Only the tracker's flush state matters to the writer, the rest is held idle
  assign acc_status.flushing = flushing;
  assign acc_status.slot_free = '0;
  assign acc_status.job_credits = '0;
  assign acc_status.cell_credits = '0;
  assign acc_status.queue_room = '0;

  assign status.ring_write = '0;
  assign status.irq_set = '0;
  assign status.window_start = '0;
  assign status.context_busy = '0;
  assign axi_idle = status.axi_idle;

  // GRANT BUS
  assign grant.valid = grant_valid;
  assign grant.tag_id = grant_tag_id;
  assign grant.desc = grant_desc;
  assign grant.frame_seq = grant_frame_seq;
  assign grant.deadline = grant_deadline;
  assign grant.late_time = grant_late_time;
  assign grant.admit_time = grant_admit_time;

  // TRACKER SIDE
  assign result_check_valid = result.check_valid;
  assign result.check_ready = result_check_ready;
  assign result_check_tag_id = result.check_tag_id;
  assign result_check_acc = result.check_acc;
  assign result.check_resp_valid = result_check_resp_valid;
  assign result.check_resp_ok = result_check_resp_ok;
  assign result_end_valid = result.end_valid;
  assign result.end_ready = result_end_ready;
  assign result_end_tag_id = result.end_tag_id;
  assign result_end_reason = result.end_reason;
  assign result.abandon = result_abandon;
  assign result.abandon_tag_id = result_abandon_tag_id;
  assign result_port_ready = result.port_ready;
  assign result_header_valid = result.header_valid;
  assign result_header_tag_id = result.header_tag_id;

  // SEQUENCER SIDE
  assign frame_check_valid = frame.check_valid;
  assign frame.check_ready = frame_check_ready;
  assign frame_check_stream = frame.check_stream;
  assign frame_check_seq = frame.check_seq;
  assign frame.check_resp_valid = frame_check_resp_valid;
  assign frame.check_resp_ok = frame_check_resp_ok;
  assign frame.check_resp_context = frame_check_resp_context;
  assign frame_done_valid = frame.done_valid;
  assign frame.done_ready = frame_done_ready;
  assign frame_done_context = frame.done_context;
  assign frame_done_tile_index = frame.done_tile_index;
  assign frame_done_written = frame.done_written;
  assign frame.record_valid = frame_record_valid;
  assign frame_record_ready = frame.record_ready;
  assign frame.record_addr = frame_record_addr;
  assign frame.record_data = frame_record_data;
  assign frame_record_done = frame.record_done;
  assign frame_record_error = frame.record_error;

  // RESULT PORTS
  assign res_tvalid[0] = res0_tvalid;
  assign res0_tready = res_tready[0];
  assign res_tdata[0] = res0_tdata;
  assign res_tkeep[0] = res0_tkeep;
  assign res_tlast[0] = res0_tlast;
  assign res_tuser[0] = res0_tuser;

  assign res_tvalid[1] = res1_tvalid;
  assign res1_tready = res_tready[1];
  assign res_tdata[1] = res1_tdata;
  assign res_tkeep[1] = res1_tkeep;
  assign res_tlast[1] = res1_tlast;
  assign res_tuser[1] = res1_tuser;

  assign res_tvalid[2] = res2_tvalid;
  assign res2_tready = res_tready[2];
  assign res_tdata[2] = res2_tdata;
  assign res_tkeep[2] = res2_tkeep;
  assign res_tlast[2] = res2_tlast;
  assign res_tuser[2] = res2_tuser;

  assign res_tvalid[3] = res3_tvalid;
  assign res3_tready = res_tready[3];
  assign res_tdata[3] = res3_tdata;
  assign res_tkeep[3] = res3_tkeep;
  assign res_tlast[3] = res3_tlast;
  assign res_tuser[3] = res3_tuser;

  assign res_tvalid[4] = res4_tvalid;
  assign res4_tready = res_tready[4];
  assign res_tdata[4] = res4_tdata;
  assign res_tkeep[4] = res4_tkeep;
  assign res_tlast[4] = res4_tlast;
  assign res_tuser[4] = res4_tuser;

  assign res_tvalid[5] = res5_tvalid;
  assign res5_tready = res_tready[5];
  assign res_tdata[5] = res5_tdata;
  assign res_tkeep[5] = res5_tkeep;
  assign res_tlast[5] = res5_tlast;
  assign res_tuser[5] = res5_tuser;

  assign res_tvalid[6] = res6_tvalid;
  assign res6_tready = res_tready[6];
  assign res_tdata[6] = res6_tdata;
  assign res_tkeep[6] = res6_tkeep;
  assign res_tlast[6] = res6_tlast;
  assign res_tuser[6] = res6_tuser;

  assign res_tvalid[7] = res7_tvalid;
  assign res7_tready = res_tready[7];
  assign res_tdata[7] = res7_tdata;
  assign res_tkeep[7] = res7_tkeep;
  assign res_tlast[7] = res7_tlast;
  assign res_tuser[7] = res7_tuser;

  ytd_result_writer u_result_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .grant        (grant),
      .result       (result),
      .frame        (frame),
      .acc_status   (acc_status),
      .status       (status),
      .acc_reset    (acc_reset),
      .res_tvalid   (res_tvalid),
      .res_tready   (res_tready),
      .res_tdata    (res_tdata),
      .res_tkeep    (res_tkeep),
      .res_tlast    (res_tlast),
      .res_tuser    (res_tuser),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .events       (events)
  );

endmodule
