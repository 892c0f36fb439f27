// Testbench that starts the fabric from unknown state and fails on any unknown control output after reset.
module ytd_reset_x_tb;
  import ytd_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;

  // PORTS
  logic clk;
  logic rst_n;

  logic [NUM_PORTS-1:0] in_tvalid;
  logic [NUM_PORTS-1:0] in_tready;
  logic [NUM_PORTS-1:0][STREAM_DATA_W-1:0] in_tdata;
  logic [NUM_PORTS-1:0][STREAM_KEEP_W-1:0] in_tkeep;
  logic [NUM_PORTS-1:0] in_tlast;

  logic [NUM_ACCS-1:0] acc_tvalid;
  logic [NUM_ACCS-1:0] acc_tready;
  logic [NUM_ACCS-1:0][STREAM_DATA_W-1:0] acc_tdata;
  logic [NUM_ACCS-1:0][STREAM_KEEP_W-1:0] acc_tkeep;
  logic [NUM_ACCS-1:0] acc_tlast;

  logic [NUM_ACCS-1:0] credit_valid;
  logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] credit_jobs;
  logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] credit_cells;

  logic [NUM_ACCS-1:0] res_tvalid;
  logic [NUM_ACCS-1:0] res_tready;
  logic [NUM_ACCS-1:0][STREAM_DATA_W-1:0] res_tdata;
  logic [NUM_ACCS-1:0][STREAM_KEEP_W-1:0] res_tkeep;
  logic [NUM_ACCS-1:0] res_tlast;
  logic [NUM_ACCS-1:0] res_tuser;

  logic [NUM_ACCS-1:0] acc_error;
  logic [NUM_ACCS-1:0] acc_reset;
  logic [NUM_ACCS-1:0] acc_reset_req;

  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic irq;

  ytd_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_tvalid    (in_tvalid),
      .in_tready    (in_tready),
      .in_tdata     (in_tdata),
      .in_tkeep     (in_tkeep),
      .in_tlast     (in_tlast),
      .acc_tvalid   (acc_tvalid),
      .acc_tready   (acc_tready),
      .acc_tdata    (acc_tdata),
      .acc_tkeep    (acc_tkeep),
      .acc_tlast    (acc_tlast),
      .credit_valid (credit_valid),
      .credit_jobs  (credit_jobs),
      .credit_cells (credit_cells),
      .res_tvalid   (res_tvalid),
      .res_tready   (res_tready),
      .res_tdata    (res_tdata),
      .res_tkeep    (res_tkeep),
      .res_tlast    (res_tlast),
      .res_tuser    (res_tuser),
      .acc_error    (acc_error),
      .acc_reset    (acc_reset),
      .acc_reset_req(acc_reset_req),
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
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // CONTROL OUTPUTS
  // Data, keep, last, IDs and the AW fields other than valid only count while
  // their valid is asserted, so they are left out.
  logic [NUM_PORTS+3*NUM_ACCS+5:0] control;

  assign control = {
    in_tready,
    acc_tvalid,
    res_tready,
    acc_reset_req,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    pready,
    pslverr,
    irq
  };

  // STIMULUS
  // Data inputs stay unknown, so that nothing but the reset and the idle
  // handshakes brings the control outputs to known values.
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    in_tvalid = '0;
    in_tdata = 'x;
    in_tkeep = 'x;
    in_tlast = 'x;
    acc_tready = '0;
    credit_valid = '0;
    credit_jobs = 'x;
    credit_cells = 'x;
    res_tvalid = '0;
    res_tdata = 'x;
    res_tkeep = 'x;
    res_tlast = 'x;
    res_tuser = 'x;
    acc_error = '0;
    acc_reset = '0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = 'x;
    m_axi_bresp = 'x;
    m_axi_bvalid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 'x;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
  end

  // CHECK
  int unsigned unknown_cycles = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        $error("cycle %0d after reset: unknown control output %b", cycle, control);
      end
    end
    if (unknown_cycles != 0) begin
      $fatal(1, "%0d cycles with an unknown control output", unknown_cycles);
    end
    $display("reset from unknown state: every control output known for %0d cycles", CHECK_CYCLES);
    $finish;
  end

endmodule
