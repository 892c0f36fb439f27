// Testbench wrapper that splits the fabric's packed port arrays into one named bus per port.

// One ingress port
`define YTD_TB_INGRESS_PORTS(n) \
    input  logic                     in``n``_tvalid, \
    output logic                     in``n``_tready, \
    input  logic [STREAM_DATA_W-1:0] in``n``_tdata, \
    input  logic [STREAM_KEEP_W-1:0] in``n``_tkeep, \
    input  logic                     in``n``_tlast,

`define YTD_TB_INGRESS_MAP(n) \
  assign in_tvalid[n] = in``n``_tvalid; \
  assign in``n``_tready = in_tready[n]; \
  assign in_tdata[n] = in``n``_tdata; \
  assign in_tkeep[n] = in``n``_tkeep; \
  assign in_tlast[n] = in``n``_tlast;

// One accelerator with its tile, credit, result and control signals
`define YTD_TB_ACC_PORTS(n) \
    output logic                     acc``n``_tvalid, \
    input  logic                     acc``n``_tready, \
    output logic [STREAM_DATA_W-1:0] acc``n``_tdata, \
    output logic [STREAM_KEEP_W-1:0] acc``n``_tkeep, \
    output logic                     acc``n``_tlast, \
    input  logic                     acc``n``_credit_valid, \
    input  logic [  JOB_COUNT_W-1:0] acc``n``_credit_jobs, \
    input  logic [ CELL_COUNT_W-1:0] acc``n``_credit_cells, \
    input  logic                     res``n``_tvalid, \
    output logic                     res``n``_tready, \
    input  logic [STREAM_DATA_W-1:0] res``n``_tdata, \
    input  logic [STREAM_KEEP_W-1:0] res``n``_tkeep, \
    input  logic                     res``n``_tlast, \
    input  logic                     res``n``_tuser, \
    input  logic                     acc``n``_error, \
    input  logic                     acc``n``_reset, \
    output logic                     acc``n``_reset_req,

`define YTD_TB_ACC_MAP(n) \
  assign acc``n``_tvalid = acc_tvalid[n]; \
  assign acc_tready[n] = acc``n``_tready; \
  assign acc``n``_tdata = acc_tdata[n]; \
  assign acc``n``_tkeep = acc_tkeep[n]; \
  assign acc``n``_tlast = acc_tlast[n]; \
  assign credit_valid[n] = acc``n``_credit_valid; \
  assign credit_jobs[n] = acc``n``_credit_jobs; \
  assign credit_cells[n] = acc``n``_credit_cells; \
  assign res_tvalid[n] = res``n``_tvalid; \
  assign res``n``_tready = res_tready[n]; \
  assign res_tdata[n] = res``n``_tdata; \
  assign res_tkeep[n] = res``n``_tkeep; \
  assign res_tlast[n] = res``n``_tlast; \
  assign res_tuser[n] = res``n``_tuser; \
  assign acc_error[n] = acc``n``_error; \
  assign acc_reset[n] = acc``n``_reset; \
  assign acc``n``_reset_req = acc_reset_req[n];

module ytd_tb_top
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // INGRESS
    `YTD_TB_INGRESS_PORTS(0)
    `YTD_TB_INGRESS_PORTS(1)
    `YTD_TB_INGRESS_PORTS(2)
    `YTD_TB_INGRESS_PORTS(3)

    // ACCELERATORS
    `YTD_TB_ACC_PORTS(0)
    `YTD_TB_ACC_PORTS(1)
    `YTD_TB_ACC_PORTS(2)
    `YTD_TB_ACC_PORTS(3)
    `YTD_TB_ACC_PORTS(4)
    `YTD_TB_ACC_PORTS(5)
    `YTD_TB_ACC_PORTS(6)
    `YTD_TB_ACC_PORTS(7)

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

    // APB4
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

  // PACKED PORT ARRAYS
  logic [NUM_PORTS-1:0]                    in_tvalid;
  logic [NUM_PORTS-1:0]                    in_tready;
  logic [NUM_PORTS-1:0][STREAM_DATA_W-1:0] in_tdata;
  logic [NUM_PORTS-1:0][STREAM_KEEP_W-1:0] in_tkeep;
  logic [NUM_PORTS-1:0]                    in_tlast;

  logic [ NUM_ACCS-1:0]                    acc_tvalid;
  logic [ NUM_ACCS-1:0]                    acc_tready;
  logic [ NUM_ACCS-1:0][STREAM_DATA_W-1:0] acc_tdata;
  logic [ NUM_ACCS-1:0][STREAM_KEEP_W-1:0] acc_tkeep;
  logic [ NUM_ACCS-1:0]                    acc_tlast;
  logic [ NUM_ACCS-1:0]                    credit_valid;
  logic [ NUM_ACCS-1:0][  JOB_COUNT_W-1:0] credit_jobs;
  logic [ NUM_ACCS-1:0][ CELL_COUNT_W-1:0] credit_cells;
  logic [ NUM_ACCS-1:0]                    res_tvalid;
  logic [ NUM_ACCS-1:0]                    res_tready;
  logic [ NUM_ACCS-1:0][STREAM_DATA_W-1:0] res_tdata;
  logic [ NUM_ACCS-1:0][STREAM_KEEP_W-1:0] res_tkeep;
  logic [ NUM_ACCS-1:0]                    res_tlast;
  logic [ NUM_ACCS-1:0]                    res_tuser;
  logic [ NUM_ACCS-1:0]                    acc_error;
  logic [ NUM_ACCS-1:0]                    acc_reset;
  logic [ NUM_ACCS-1:0]                    acc_reset_req;

  `YTD_TB_INGRESS_MAP(0)
  `YTD_TB_INGRESS_MAP(1)
  `YTD_TB_INGRESS_MAP(2)
  `YTD_TB_INGRESS_MAP(3)

  `YTD_TB_ACC_MAP(0)
  `YTD_TB_ACC_MAP(1)
  `YTD_TB_ACC_MAP(2)
  `YTD_TB_ACC_MAP(3)
  `YTD_TB_ACC_MAP(4)
  `YTD_TB_ACC_MAP(5)
  `YTD_TB_ACC_MAP(6)
  `YTD_TB_ACC_MAP(7)

  // DESIGN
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

  // PORT RULES
  // Each rule compares a port with what it offered and did not have taken in the cycle before.
  logic [NUM_ACCS-1:0] acc_pending;
  logic [NUM_ACCS-1:0][STREAM_DATA_W+STREAM_KEEP_W:0] acc_offered;
  logic aw_pending;
  logic [AXI_ADDR_W+7:0] aw_offered;
  logic w_pending;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_offered;

  always_ff @(posedge clk) begin
    acc_pending <= acc_tvalid & ~acc_tready & ~acc_reset;
    for (int acc = 0; acc < NUM_ACCS; acc++) begin
      acc_offered[acc] <= {acc_tlast[acc], acc_tkeep[acc], acc_tdata[acc]};
    end
    aw_pending <= m_axi_awvalid && !m_axi_awready;
    aw_offered <= {m_axi_awlen, m_axi_awaddr};
    w_pending  <= m_axi_wvalid && !m_axi_wready;
    w_offered  <= {m_axi_wlast, m_axi_wstrb, m_axi_wdata};
  end

  // An accelerator link may drop a pending beat only while that accelerator is held in reset
  for (genvar acc = 0; acc < NUM_ACCS; acc++) begin : g_acc_rules
    a_acc_beat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        acc_pending[acc] && !acc_reset[acc]
        |-> acc_tvalid[acc] && {acc_tlast[acc], acc_tkeep[acc], acc_tdata[acc]} == acc_offered[acc]);
  end

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_pending |-> m_axi_awvalid && {m_axi_awlen, m_axi_awaddr} == aw_offered);

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_pending |-> m_axi_wvalid && {m_axi_wlast, m_axi_wstrb, m_axi_wdata} == w_offered);

  a_apb_ready_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |-> ##[1:2] pready);

endmodule

`undef YTD_TB_INGRESS_PORTS
`undef YTD_TB_INGRESS_MAP
`undef YTD_TB_ACC_PORTS
`undef YTD_TB_ACC_MAP
