// Issue stage: arbitrates complete bursts and records, drives AW and W.
module ytd_result_writer_issue
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic drain,

    // PORT QUEUES AND BUFFERS
    input  logic         [NUM_ACCS-1:0] queue_valid,
    input  burst_entry_t [NUM_ACCS-1:0] queue_head,
    output logic         [NUM_ACCS-1:0] queue_pop,
    input  logic         [NUM_ACCS-1:0] head_killed,  // of the packet at the head
    output logic         [NUM_ACCS-1:0] buffer_read,
    input  out_beat_t    [NUM_ACCS-1:0] buffer_beat,

    // RECORDS
    input  logic                                     record_valid,
    output logic                                     record_ready,
    input  addr_t                                    record_addr,
    input  logic  [RECORD_BEATS-1:0][AXI_DATA_W-1:0] record_data,

    // OUTSTANDING TABLE
    output logic         table_push,
    output table_entry_t table_entry,
    input  logic         table_room,
    input  logic         token_room,
    input  logic         burst_room,

    // AXI AW AND W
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

    output logic write_idle,
    output logic queue_overflow
);

  localparam int unsigned JOB_QUEUE_COUNT_W = $clog2(WRITE_QUEUE_DEPTH) + 1;
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH) + 1;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_STRB_W));

  // FIXED AW FIELDS
  assign m_axi_awid = '0;
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;

  // REQUESTS
  logic job_room;
  logic aw_free;
  logic record_loaded;
  logic [NUM_SOURCES-1:0] request;
  logic [NUM_SOURCES-1:0] waiting;  // bursts held back by the outstanding limit alone
  logic [NUM_SOURCES-1:0] candidates;
  logic can_burst;
  logic can_burst_later;

  assign aw_free = !m_axi_awvalid || m_axi_awready;
  assign can_burst = !drain && burst_room && table_room && job_room;
  assign can_burst_later = !drain && !burst_room && table_room && job_room;

  always_comb begin
    for (int port = 0; port < NUM_ACCS; port++) begin
      waiting[port] = 1'b0;
      if (!queue_valid[port]) begin
        request[port] = 1'b0;
      end else if (queue_head[port].token) begin
        request[port] = table_room && token_room;
      end else if (head_killed[port]) begin
        request[port] = job_room;
      end else begin
        request[port] = can_burst;
        waiting[port] = can_burst_later;
      end
    end
    request[RECORD_SOURCE] = record_valid && !record_loaded && can_burst;
    waiting[RECORD_SOURCE] = record_valid && !record_loaded && can_burst_later;
  end

  // When no source can go, the pick is placed on a burst that waits for a B, so that it is
  // granted in the cycle in which the B frees its place.
  assign candidates = (request != '0) ? request : waiting;

  // ROUND ROBIN
  // The pick is registered, one-hot, and granted in the next cycle only if its source still
  // requests. This keeps the round robin off the pops, the job queue and the AW register. The
  // next pick is made from both possible bases at once, the source granted now and the last
  // one granted before, each held as the mask of the sources above it, and the grant selects
  // between them.
  logic [NUM_SOURCES-1:0] pick;  // one-hot
  logic [SOURCE_W-1:0] pick_index;
  logic [NUM_SOURCES-1:0] above_pick;
  logic [NUM_SOURCES-1:0] above_last;  // sources after the last granted one

  typedef struct packed {
    logic [NUM_SOURCES-1:0] chosen;
    logic [NUM_SOURCES-1:0] above;
  } rr_pick_t;

  function automatic rr_pick_t round_robin(logic [NUM_SOURCES-1:0] above_base,
                                           logic [NUM_SOURCES-1:0] requests);
    logic [NUM_SOURCES-1:0] masked;
    logic [NUM_SOURCES-1:0] pool;
    logic [NUM_SOURCES-1:0] below;
    rr_pick_t result;
    masked = requests & above_base;
    pool = (masked != '0) ? masked : requests;
    below[0] = 1'b0;
    for (int source = 1; source < NUM_SOURCES; source++) begin
      below[source] = below[source-1] | pool[source-1];
    end
    result.chosen = pool & ~below;
    result.above  = below;
    return result;
  endfunction

  function automatic logic [SOURCE_W-1:0] encode(logic [NUM_SOURCES-1:0] onehot);
    logic [SOURCE_W-1:0] index;
    index = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      index |= onehot[source] ? SOURCE_W'(source) : '0;
    end
    return index;
  endfunction

  rr_pick_t pick_after_grant;
  rr_pick_t pick_after_hold;
  rr_pick_t pick_next;

  assign pick_after_grant = round_robin(above_pick, candidates);
  assign pick_after_hold  = round_robin(above_last, candidates);

  // GRANT
  // A burst pick waits for a free AW register, which keeps AWREADY, arriving late, off the
  // arbiter.
  logic pick_live;
  logic pick_record;
  logic pick_token;
  logic pick_killed;
  logic pick_burst;
  logic grant;
  logic send_aw;
  logic job_push;
  write_job_t job_entry;
  burst_entry_t pick_entry;
  acc_t pick_port;

  assign pick_live   = (pick & request) != '0;
  assign pick_record = pick[RECORD_SOURCE] && request[RECORD_SOURCE];
  assign pick_port   = acc_t'(pick_index);

  always_comb begin
    pick_entry = '0;
    for (int port = 0; port < NUM_ACCS; port++) begin
      pick_entry |= pick[port] ? queue_head[port] : '0;
    end
  end

  // The kind of a port's pick is taken from its own head, not through the entry select
  logic [NUM_ACCS-1:0] head_token;

  always_comb begin
    for (int port = 0; port < NUM_ACCS; port++) begin
      head_token[port] = queue_head[port].token;
    end
  end

  assign pick_token = (pick[NUM_ACCS-1:0] & request[NUM_ACCS-1:0] & head_token) != '0;
  assign pick_killed =
      (pick[NUM_ACCS-1:0] & request[NUM_ACCS-1:0] & ~head_token & head_killed) != '0;
  assign pick_burst = pick_live && !pick_token && !pick_killed;
  assign grant = pick_live && (aw_free || !pick_burst);
  assign send_aw = pick_burst && aw_free;
  assign job_push = grant && !pick_token;
  assign record_ready = pick_record && aw_free && rst_n;

  // A port's pop is formed from its own head alone. The pick is one-hot, so this equals
  // grant && pick[port], without the other ports' heads in front of the pop.
  always_comb begin
    for (int port = 0; port < NUM_ACCS; port++) begin
      queue_pop[port] = pick[port] && request[port] &&
          (aw_free || head_token[port] || head_killed[port]);
    end
  end

  always_comb begin
    job_entry.source = pick_index;
    job_entry.len = pick_record ? BEAT_LEN_W'(RECORD_BEATS - 1) : pick_entry.len;
    job_entry.discard = pick_killed;
  end

  always_comb begin
    table_push = pick_token || send_aw;
    table_entry.token = pick_token;
    table_entry.record = pick_record;
    table_entry.port = pick_port;
    table_entry.tile = pick_entry.tile;
  end

  assign pick_next = grant ? pick_after_grant : pick_after_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick          <= '0;
      pick_index    <= '0;
      above_pick    <= '0;
      above_last    <= '0;
      m_axi_awvalid <= 1'b0;
    end else begin
      pick       <= pick_next.chosen;
      pick_index <= encode(pick_next.chosen);
      above_pick <= pick_next.above;
      if (grant) begin
        above_last <= above_pick;
      end
      if (send_aw) begin
        m_axi_awvalid <= 1'b1;
      end else if (m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_aw) begin
      m_axi_awaddr <= pick_record ? record_addr : pick_entry.addr;
      m_axi_awlen  <= 8'(job_entry.len);
    end
  end

  // RECORD BEATS
  // Loaded on every record pick that still requests, granted or not. The record stays
  // presented until it is taken, and no older record is still being read while the
  // record requests.
  logic [RECORD_BEATS-1:0][AXI_DATA_W-1:0] record_beats;

  always_ff @(posedge clk) begin
    if (pick_record) begin
      record_beats <= record_data;
    end
  end

  // WRITE JOBS
  write_job_t job_head;
  logic job_valid;
  logic job_full;
  logic job_pop;
  logic [JOB_QUEUE_COUNT_W-1:0] job_count;

  assign job_room = job_count < JOB_QUEUE_COUNT_W'(WRITE_QUEUE_DEPTH);

  ytd_result_writer_fifo #(
      .WIDTH($bits(write_job_t)),
      .DEPTH(WRITE_QUEUE_DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(job_entry),
      .pop      (job_pop),
      .head     (job_head),
      .not_empty(job_valid),
      .full     (job_full),
      .count    (job_count)
  );

  // BEAT READ
  typedef struct packed {
    logic [SOURCE_W-1:0] source;
    logic [BEAT_LEN_W-1:0] index;
    logic last;
    logic discard;
  } beat_read_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
    logic discard;
  } skid_beat_t;

  logic [BEAT_LEN_W-1:0] read_index;
  logic read_go;
  logic read_pending;
  beat_read_t read_info;
  logic [SKID_COUNT_W-1:0] skid_count;
  logic skid_full;
  logic skid_valid;
  logic skid_pop;
  skid_beat_t skid_in;
  skid_beat_t skid_head;
  logic record_read_done;

  assign read_go = job_valid && ((skid_count + SKID_COUNT_W'(read_pending)) < SKID_COUNT_W'(SKID_DEPTH - 1));
  assign job_pop = read_go && (read_index == job_head.len);
  assign record_read_done = job_pop && (job_head.source == SOURCE_W'(RECORD_SOURCE));

  always_comb begin
    buffer_read = '0;
    if (job_head.source != SOURCE_W'(RECORD_SOURCE)) begin
      buffer_read[acc_t'(job_head.source)] = read_go;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      read_pending <= 1'b0;
      record_loaded <= 1'b0;
    end else begin
      read_pending <= read_go;
      if (job_pop) begin
        read_index <= '0;
      end else if (read_go) begin
        read_index <= read_index + 1'b1;
      end
      if (record_ready) begin
        record_loaded <= 1'b1;
      end else if (record_read_done) begin
        record_loaded <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_info <= '{
          source: job_head.source,
          index: read_index,
          last: read_index == job_head.len,
          discard: job_head.discard
      };
    end
  end

  always_comb begin
    if (read_info.source == SOURCE_W'(RECORD_SOURCE)) begin
      skid_in.data = '0;
      for (int index = 0; index < RECORD_BEATS; index++) begin
        if (read_info.index == BEAT_LEN_W'(index)) begin
          skid_in.data = record_beats[index];
        end
      end
      skid_in.strb = '1;
    end else begin
      skid_in.data = buffer_beat[acc_t'(read_info.source)].data;
      skid_in.strb = buffer_beat[acc_t'(read_info.source)].strb;
    end
    skid_in.last = read_info.last;
    skid_in.discard = read_info.discard;
  end

  // W OUTPUT
  ytd_result_writer_fifo #(
      .WIDTH($bits(skid_beat_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_pending),
      .push_data(skid_in),
      .pop      (skid_pop),
      .head     (skid_head),
      .not_empty(skid_valid),
      .full     (skid_full),
      .count    (skid_count)
  );

  assign m_axi_wvalid = skid_valid && !skid_head.discard;
  assign m_axi_wdata = skid_head.data;
  assign m_axi_wstrb = skid_head.strb;
  assign m_axi_wlast = skid_head.last;
  assign skid_pop = skid_valid && (skid_head.discard || m_axi_wready);

  assign write_idle = !job_valid && !read_pending && !skid_valid && !m_axi_awvalid;
  assign queue_overflow = (job_push && job_full) || (read_pending && skid_full);

endmodule
