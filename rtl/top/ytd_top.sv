// Tile dispatch and reassembly fabric, flat-port top level.
module ytd_top
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // INGRESS TILE PORTS
    input  logic [NUM_PORTS-1:0]                    in_tvalid,
    output logic [NUM_PORTS-1:0]                    in_tready,
    input  logic [NUM_PORTS-1:0][STREAM_DATA_W-1:0] in_tdata,
    input  logic [NUM_PORTS-1:0][STREAM_KEEP_W-1:0] in_tkeep,
    input  logic [NUM_PORTS-1:0]                    in_tlast,

    // ACCELERATOR TILE PORTS
    output logic [NUM_ACCS-1:0]                    acc_tvalid,
    input  logic [NUM_ACCS-1:0]                    acc_tready,
    output logic [NUM_ACCS-1:0][STREAM_DATA_W-1:0] acc_tdata,
    output logic [NUM_ACCS-1:0][STREAM_KEEP_W-1:0] acc_tkeep,
    output logic [NUM_ACCS-1:0]                    acc_tlast,

    // CREDIT RETURN
    input logic [NUM_ACCS-1:0]                   credit_valid,
    input logic [NUM_ACCS-1:0][ JOB_COUNT_W-1:0] credit_jobs,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] credit_cells,

    // RESULT PORTS
    input  logic [NUM_ACCS-1:0]                    res_tvalid,
    output logic [NUM_ACCS-1:0]                    res_tready,
    input  logic [NUM_ACCS-1:0][STREAM_DATA_W-1:0] res_tdata,
    input  logic [NUM_ACCS-1:0][STREAM_KEEP_W-1:0] res_tkeep,
    input  logic [NUM_ACCS-1:0]                    res_tlast,
    input  logic [NUM_ACCS-1:0]                    res_tuser,

    // ACCELERATOR CONTROL
    input  logic [NUM_ACCS-1:0] acc_error,
    input  logic [NUM_ACCS-1:0] acc_reset,
    output logic [NUM_ACCS-1:0] acc_reset_req,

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

    // APB4 REGISTERS
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  // UNIT INTERFACES
  ytd_cfg_if cfg ();
  ytd_status_if status ();
  ytd_acc_status_if acc_status ();
  ytd_admit_if admit[NUM_PORTS] ();
  ytd_cell_wr_if cell_wr[NUM_PORTS] ();
  ytd_enq_if enq[NUM_PORTS] ();
  ytd_grant_if grant ();
  ytd_reserve_if reserve ();
  ytd_window_if window ();
  ytd_buffer_queue_if buffer_queue ();
  ytd_head_if head_file ();
  ytd_commit_if commit ();
  ytd_cell_rd_if cell_rd[NUM_ACCS] ();
  ytd_sent_if sent ();
  ytd_result_if result ();
  ytd_frame_if frame ();

  count_vec_t [NUM_EVENT_SOURCES-1:0] events;

  // HANDSHAKES HELD LOW IN RESET
  // The units reset on the clock, so their outputs are gated here to keep every
  // port quiet from the first cycle in which rst_n is low.
  logic [NUM_PORTS-1:0] unit_in_tready;
  logic [NUM_ACCS-1:0] unit_acc_tvalid;
  logic [NUM_ACCS-1:0] unit_res_tready;
  logic [NUM_ACCS-1:0] unit_acc_reset_req;
  logic unit_awvalid;
  logic unit_wvalid;
  logic unit_bready;
  logic unit_pready;
  logic unit_irq;

  assign in_tready = rst_n ? unit_in_tready : '0;
  assign acc_tvalid = rst_n ? unit_acc_tvalid : '0;
  assign res_tready = rst_n ? unit_res_tready : '0;
  assign acc_reset_req = rst_n ? unit_acc_reset_req : '1;
  assign m_axi_awvalid = rst_n && unit_awvalid;
  assign m_axi_wvalid = rst_n && unit_wvalid;
  assign m_axi_bready = rst_n && unit_bready;
  assign pready = rst_n && unit_pready;
  assign irq = rst_n && unit_irq;

  // REGISTERS
  ytd_regs u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (unit_pready),
      .pslverr   (pslverr),
      .irq       (unit_irq),
      .cfg       (cfg),
      .status    (status),
      .acc_status(acc_status),
      .events    (events)
  );

  // INGRESS PORTS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    ytd_ingress_port #(
        .PORT_INDEX(port)
    ) u_ingress (
        .clk    (clk),
        .rst_n  (rst_n),
        .cfg    (cfg),
        .tvalid (in_tvalid[port]),
        .tready (unit_in_tready[port]),
        .tdata  (in_tdata[port]),
        .tkeep  (in_tkeep[port]),
        .tlast  (in_tlast[port]),
        .admit  (admit[port]),
        .cell_wr(cell_wr[port]),
        .enq    (enq[port]),
        .events (events[EVENT_INGRESS+port])
    );
  end

  // CELL BUFFER AND QUEUES
  ytd_cell_buffer u_cell_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .cell_wr     (cell_wr),
      .cell_rd     (cell_rd),
      .buffer_queue(buffer_queue)
  );

  ytd_queue_manager u_queue_manager (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .enq         (enq),
      .reserve     (reserve),
      .grant       (grant),
      .head        (head_file),
      .commit      (commit),
      .buffer_queue(buffer_queue),
      .events      (events[EVENT_QUEUE])
  );

  // TRACKER AND SCHEDULER
  ytd_tile_tracker u_tile_tracker (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .admit        (admit),
      .grant        (grant),
      .reserve      (reserve),
      .window       (window),
      .commit       (commit),
      .acc_status   (acc_status),
      .sent         (sent),
      .result       (result),
      .acc_error    (acc_error),
      .acc_reset    (acc_reset),
      .acc_reset_req(unit_acc_reset_req),
      .events       (events[EVENT_TRACKER])
  );

  ytd_scheduler u_scheduler (
      .clk       (clk),
      .rst_n     (rst_n),
      .now_reset ('0),
      .cfg       (cfg),
      .head      (head_file),
      .acc_status(acc_status),
      .status    (status),
      .commit    (commit),
      .events    (events[EVENT_SCHEDULER])
  );

  // DISPATCHER
  ytd_dispatcher u_dispatcher (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .grant       (grant),
      .commit      (commit),
      .cell_rd     (cell_rd),
      .acc_status  (acc_status),
      .sent        (sent),
      .acc_tvalid  (unit_acc_tvalid),
      .acc_tready  (acc_tready),
      .acc_tdata   (acc_tdata),
      .acc_tkeep   (acc_tkeep),
      .acc_tlast   (acc_tlast),
      .credit_valid(credit_valid),
      .credit_jobs (credit_jobs),
      .credit_cells(credit_cells),
      .acc_reset   (acc_reset),
      .events      (events[EVENT_DISPATCHER])
  );

  // RESULT WRITER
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
      .res_tready   (unit_res_tready),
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
      .m_axi_awvalid(unit_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (unit_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (unit_bready),
      .events       (events[EVENT_WRITER])
  );

  // FRAME SEQUENCER
  ytd_frame_sequencer u_frame_sequencer (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .window(window),
      .frame (frame),
      .status(status),
      .events(events[EVENT_SEQUENCER])
  );

endmodule
