// Result admission: header checks with the tracker and the sequencer, and tile geometry.
module ytd_result_writer_admission
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DESCRIPTOR COPY
    input logic grant_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the generation and the dispatch fields are not kept
    input tag_id_t grant_tag_id,
    input desc_t grant_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input frame_seq_t grant_frame_seq,

    // CONFIGURATION
    input stream_cfg_t [NUM_STREAMS-1:0]                 stream_cfg,
    input level_cfg_t  [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_cfg,

    // HEADER BEATS
    input  logic [NUM_ACCS-1:0]                    header_request,
    input  logic [NUM_ACCS-1:0][STREAM_DATA_W-1:0] header_data,
    output logic [NUM_ACCS-1:0]                    header_take,

    // TRACKER CHECK
    output logic    result_check_valid,
    input  logic    result_check_ready,
    output tag_id_t result_check_tag_id,
    output acc_t    result_check_acc,
    input  logic    result_resp_valid,
    input  logic    result_resp_ok,

    // SEQUENCER CHECK
    output logic       frame_check_valid,
    input  logic       frame_check_ready,
    output stream_t    frame_check_stream,
    output frame_seq_t frame_check_seq,
    input  logic       frame_resp_valid,
    input  logic       frame_resp_ok,
    input  context_t   frame_resp_context,

    // ROW ENGINES
    output logic       [NUM_ACCS-1:0] geom_load,
    output tile_geom_t                geom,
    input  logic       [NUM_ACCS-1:0] geom_ready,
    output logic       [NUM_ACCS-1:0] decide,
    output decide_e                   decide_kind,
    output logic                      decide_frame_ok,
    output context_t                  decide_context,
    output tile_idx_t                 decide_tile_index,

    // EVENTS
    output logic stale_result,
    output logic late_result,
    output logic queue_overflow
);

  // DESCRIPTOR COPY
  tile_desc_t grant_copy;
  tile_desc_t read_desc;
  logic [$bits(tile_desc_t)-1:0] read_word;
  logic header_read;
  tag_t header_tag;

  always_comb begin
    grant_copy.stream = grant_desc.stream;
    grant_copy.frame_seq = grant_frame_seq;
    grant_copy.level = grant_desc.level;
    grant_copy.tile_x = grant_desc.tile_x;
    grant_copy.tile_y = grant_desc.tile_y;
    grant_copy.halo_left = grant_desc.halo_left;
    grant_copy.halo_right = grant_desc.halo_right;
    grant_copy.halo_top = grant_desc.halo_top;
    grant_copy.halo_bottom = grant_desc.halo_bottom;
    grant_copy.core_width = grant_desc.core_width;
    grant_copy.core_height = grant_desc.core_height;
    grant_copy.tile_index = grant_desc.tile_index;
  end

  ytd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(tile_desc_t))
  ) u_desc_ram (
      .clk       (clk),
      .write     (grant_valid),
      .write_addr(grant_tag_id.tag),
      .write_data(grant_copy),
      .read      (header_read),
      .read_addr (header_tag),
      .read_data (read_word)
  );

  assign read_desc = read_word;

  // HEADER ARBITER
  // Round robin from the port after the last pick, which is held as the mask of the ports
  // above it. The pick is one-hot, so the take and the header select need no decoder.
  // The pick is registered, made among the ports that present a header and are not taken,
  // which keeps the round robin off the header select, the descriptor read and tready. A
  // picked port is only taken while it still presents its header out of a flush, because a
  // flush or the accelerator's reset can withdraw the header in the cycle of the pick.
  typedef struct packed {
    logic [NUM_ACCS-1:0] chosen;
    logic [NUM_ACCS-1:0] above;
  } rr_pick_t;

  logic check_busy;
  logic check_done;
  logic check_free;  // a header can be read in this cycle
  logic [NUM_ACCS-1:0] above_last;
  logic [NUM_ACCS-1:0] above_pick;
  logic [NUM_ACCS-1:0] pick;
  logic [NUM_ACCS-1:0] pick_live;
  rr_pick_t pick_after_read;  // the next pick if a header is read
  rr_pick_t pick_after_hold;  // and if none is
  acc_t pick_port;
  logic pick_valid;
  logic [STREAM_DATA_W-1:0] picked_header;

  // Lowest port of the requests above the base, else of all requests, and the ports above it
  function automatic rr_pick_t round_robin(logic [NUM_ACCS-1:0] requests,
                                           logic [NUM_ACCS-1:0] above_base);
    logic [NUM_ACCS-1:0] masked;
    logic [NUM_ACCS-1:0] pool;
    rr_pick_t result;
    masked = requests & above_base;
    pool = (masked != '0) ? masked : requests;
    result.above[0] = 1'b0;
    for (int port = 1; port < NUM_ACCS; port++) begin
      result.above[port] = result.above[port-1] || pool[port-1];
    end
    result.chosen = pool & ~result.above;
    return result;
  endfunction

  // The next pick is made for both outcomes of this cycle's check at once, and check_free,
  // which the tracker's and the sequencer's ready signals reach late, selects between them.
  assign pick_after_read = round_robin(
      header_request & ~pick_live, pick_valid ? above_pick : above_last
  );
  assign pick_after_hold = round_robin(header_request, above_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick <= '0;
      above_pick <= '0;
    end else if (check_free) begin
      pick <= pick_after_read.chosen;
      above_pick <= pick_after_read.above;
    end else begin
      pick <= pick_after_hold.chosen;
      above_pick <= pick_after_hold.above;
    end
  end

  assign pick_live  = pick & header_request;
  assign pick_valid = pick_live != '0;

  always_comb begin
    pick_port = '0;
    picked_header = '0;
    for (int port = 0; port < NUM_ACCS; port++) begin
      pick_port |= pick[port] ? acc_t'(port) : '0;
      picked_header |= pick[port] ? header_data[port] : '0;
    end
  end

  // A port's take is formed from its own request, which equals pick_live & header_read
  // because the pick is one-hot, and keeps the other ports off its tready.
  assign check_free  = !check_busy || check_done;
  assign header_read = pick_valid && check_free;
  assign header_tag  = picked_header[TAG_W-1:0];
  assign header_take = pick_live & {NUM_ACCS{check_free}};

  // CHECK REQUESTS
  logic check_new;
  acc_t check_port;
  tag_id_t check_tag_id;
  logic result_sent;
  logic frame_sent;
  logic result_sent_now;
  logic frame_sent_now;

  assign result_check_valid = check_busy && !result_sent;
  assign result_check_tag_id = check_tag_id;
  assign result_check_acc = check_port;
  assign frame_check_valid = check_busy && !frame_sent;
  assign frame_check_stream = read_desc.stream;
  assign frame_check_seq = read_desc.frame_seq;
  assign result_sent_now = result_sent || result_check_ready;
  assign frame_sent_now = frame_sent || frame_check_ready;
  assign check_done = check_busy && result_sent_now && frame_sent_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_busy  <= 1'b0;
      check_new   <= 1'b0;
      result_sent <= 1'b0;
      frame_sent  <= 1'b0;
      above_last  <= '0;
    end else begin
      check_new <= header_read;
      if (header_read) begin
        check_busy  <= 1'b1;
        result_sent <= 1'b0;
        frame_sent  <= 1'b0;
        above_last  <= above_pick;
      end else if (check_done) begin
        check_busy <= 1'b0;
      end else begin
        result_sent <= result_sent_now;
        frame_sent  <= frame_sent_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_read) begin
      check_port   <= pick_port;
      check_tag_id <= picked_header[TAG_ID_W-1:0];
    end
  end

  // PENDING CHECKS AND ANSWERS
  localparam int unsigned PEND_COUNT_W = $clog2(QUEUE_DEPTH) + 1;

  typedef struct packed {
    acc_t port;
    tile_idx_t tile_index;
  } pending_t;

  typedef struct packed {
    logic ok;
    context_t context_id;
  } frame_answer_t;

  pending_t pending_head;
  frame_answer_t frame_head;
  frame_answer_t frame_answer;
  logic pending_valid;
  logic result_valid;
  logic result_ok;
  logic frame_valid;
  logic decide_now;
  /* verilator lint_off UNUSEDSIGNAL */  // fullness is enough here
  logic [PEND_COUNT_W-1:0] pending_count;
  logic [PEND_COUNT_W-1:0] result_count;
  logic [PEND_COUNT_W-1:0] frame_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pending_full;
  logic result_full;
  logic frame_full;

  assign frame_answer = '{ok: frame_resp_ok, context_id: frame_resp_context};

  // The heads are registered, to keep the queue storage off the decision and its fan-out
  // into the row engines.

  ytd_result_writer_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(QUEUE_DEPTH),
      .HEAD_REGISTERED(1'b1)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (check_done),
      .push_data({check_port, read_desc.tile_index}),
      .pop      (decide_now),
      .head     (pending_head),
      .not_empty(pending_valid),
      .full     (pending_full),
      .count    (pending_count)
  );

  ytd_result_writer_fifo #(
      .WIDTH(1),
      .DEPTH(QUEUE_DEPTH),
      .HEAD_REGISTERED(1'b1)
  ) u_result_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (result_resp_valid),
      .push_data(result_resp_ok),
      .pop      (decide_now),
      .head     (result_ok),
      .not_empty(result_valid),
      .full     (result_full),
      .count    (result_count)
  );

  ytd_result_writer_fifo #(
      .WIDTH($bits(frame_answer_t)),
      .DEPTH(QUEUE_DEPTH),
      .HEAD_REGISTERED(1'b1)
  ) u_frame_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (frame_resp_valid),
      .push_data(frame_answer),
      .pop      (decide_now),
      .head     (frame_head),
      .not_empty(frame_valid),
      .full     (frame_full),
      .count    (frame_count)
  );

  assign queue_overflow = (check_done && pending_full) || (result_resp_valid && result_full) ||
      (frame_resp_valid && frame_full);

  // DECISION
  assign decide_now = pending_valid && result_valid && frame_valid && geom_ready[pending_head.port];

  always_comb begin
    decide = '0;
    decide[pending_head.port] = decide_now;
    decide_frame_ok = frame_head.ok;
    decide_context = frame_head.context_id;
    decide_tile_index = pending_head.tile_index;
    if (!result_ok) begin
      decide_kind = DECIDE_STALE;
    end else if (!frame_head.ok) begin
      decide_kind = DECIDE_LATE;
    end else begin
      decide_kind = DECIDE_START;
    end
  end

  assign stale_result = decide_now && !result_ok;
  assign late_result  = decide_now && result_ok && !frame_head.ok;

  // GEOMETRY STAGE 1, descriptor
  // The descriptor is registered before the configuration select, because the select
  // behind the RAM's read data takes most of a cycle.
  logic geom1_valid;
  acc_t geom1_port;
  /* verilator lint_off UNUSEDSIGNAL */  // synthesis drops the fields that the geometry does not use
  tile_desc_t geom1_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom1_valid <= 1'b0;
    end else begin
      geom1_valid <= check_new;
    end
  end

  always_ff @(posedge clk) begin
    if (check_new) begin
      geom1_port <= check_port;
      geom1_desc <= read_desc;
    end
  end

  // GEOMETRY STAGE 2, configuration select
  logic geom2_valid;
  acc_t geom2_port;
  logic [BPP_W-1:0] geom2_bpp;
  /* verilator lint_off UNUSEDSIGNAL */  // synthesis drops the fields that the geometry does not use
  tile_desc_t geom2_desc;
  level_cfg_t geom2_level;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom2_valid <= 1'b0;
    end else begin
      geom2_valid <= geom1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (geom1_valid) begin
      geom2_port  <= geom1_port;
      geom2_desc  <= geom1_desc;
      geom2_bpp   <= stream_cfg[geom1_desc.stream].bytes_per_pixel;
      geom2_level <= level_cfg[geom1_desc.stream][geom1_desc.level];
    end
  end

  // GEOMETRY STAGE 3, grid products and tile sizes
  // The pixels left of the tile are kept as a sum word and a carry word, which stage 4
  // scales by the bytes per pixel and stage 5 adds in.
  logic geom3_valid;
  acc_t geom3_port;
  logic [BPP_W-1:0] geom3_bpp;
  logic [GRID_PIXEL_W-1:0] geom3_rows_above;
  addr_t geom3_left_sum;
  addr_t geom3_left_carry;
  addr_t left_sum;
  addr_t left_carry;
  addr_t geom3_pitch_once;
  addr_t geom3_pitch_twice;
  addr_t geom3_surface_base;
  logic [STRIDE_W-1:0] geom3_stride;
  logic [ROW_BYTE_W-1:0] geom3_left_bytes;  // halo bytes of a row before the core
  logic [ROW_BYTE_W-1:0] geom3_core_bytes;
  logic [ROW_BYTE_W-1:0] geom3_right_bytes;
  logic [ROW_COUNT_W-1:0] geom3_rows;
  logic [ROW_COUNT_W-1:0] geom3_core_row_start;
  logic [ROW_COUNT_W-1:0] geom3_core_row_end;

  // The rows above are summed from their partial products in carry-select halves, because
  // they select the row offset's partial products in stage 4.
  localparam int unsigned ROWS_LOW_W = GRID_PIXEL_W / 2;
  localparam int unsigned ROWS_HIGH_W = GRID_PIXEL_W - ROWS_LOW_W;

  logic [GRID_PIXEL_W-1:0] rows_above;

  always_comb begin
    logic [GRID_PIXEL_W-1:0] rows_sum;
    logic [GRID_PIXEL_W-1:0] rows_carry;
    logic [GRID_PIXEL_W-1:0] rows_term;
    logic [GRID_PIXEL_W-1:0] next_sum;
    logic [ROWS_LOW_W:0] low;
    logic [ROWS_HIGH_W-1:0] high;
    /* verilator lint_off UNUSEDSIGNAL */  // bit 0 only makes the carry in
    logic [ROWS_HIGH_W:0] high_plus;
    /* verilator lint_on UNUSEDSIGNAL */
    rows_sum   = '0;
    rows_carry = '0;
    for (int y_bit = 0; y_bit < GRID_W; y_bit++) begin
      rows_term = geom2_desc.tile_y[y_bit] ?
          (GRID_PIXEL_W'(geom2_level.tile_height) << y_bit) : '0;
      next_sum = rows_sum ^ rows_carry ^ rows_term;
      rows_carry = ((rows_sum & rows_carry) | (rows_sum & rows_term) | (rows_carry & rows_term)) << 1;
      rows_sum = next_sum;
    end
    low = {1'b0, rows_sum[ROWS_LOW_W-1:0]} + {1'b0, rows_carry[ROWS_LOW_W-1:0]};
    high = rows_sum[GRID_PIXEL_W-1:ROWS_LOW_W] + rows_carry[GRID_PIXEL_W-1:ROWS_LOW_W];
    high_plus = {rows_sum[GRID_PIXEL_W-1:ROWS_LOW_W], 1'b1} +
        {rows_carry[GRID_PIXEL_W-1:ROWS_LOW_W], 1'b1};
    rows_above = {low[ROWS_LOW_W] ? high_plus[ROWS_HIGH_W:1] : high, low[ROWS_LOW_W-1:0]};
  end

  always_comb begin
    addr_t term;
    left_sum   = '0;
    left_carry = '0;
    for (int x_bit = 0; x_bit < GRID_W; x_bit++) begin
      term = geom2_desc.tile_x[x_bit] ? (addr_t'(geom2_level.tile_width) << x_bit) : '0;
      {left_sum, left_carry} = {
        save_sum(left_sum, left_carry, term), save_carry(left_sum, left_carry, term)
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom3_valid <= 1'b0;
    end else begin
      geom3_valid <= geom2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (geom2_valid) begin
      geom3_port <= geom2_port;
      geom3_bpp <= geom2_bpp;
      geom3_rows_above <= rows_above;
      geom3_left_sum <= left_sum;
      geom3_left_carry <= left_carry;
      geom3_pitch_once <= geom2_desc.frame_seq[0] ? addr_t'(geom2_level.buffer_pitch) : '0;
      geom3_pitch_twice <= geom2_desc.frame_seq[1] ? addr_t'(geom2_level.buffer_pitch) << 1 : '0;
      geom3_surface_base <= geom2_level.surface_base;
      geom3_stride <= geom2_level.stride;
      geom3_left_bytes <= ROW_BYTE_W'(geom2_desc.halo_left) * ROW_BYTE_W'(geom2_bpp);
      geom3_core_bytes <= ROW_BYTE_W'(geom2_desc.core_width) * ROW_BYTE_W'(geom2_bpp);
      geom3_right_bytes <= ROW_BYTE_W'(geom2_desc.halo_right) * ROW_BYTE_W'(geom2_bpp);
      geom3_rows <= ROW_COUNT_W'(geom2_desc.halo_top) + ROW_COUNT_W'(geom2_desc.core_height) +
          ROW_COUNT_W'(geom2_desc.halo_bottom);
      geom3_core_row_start <= ROW_COUNT_W'(geom2_desc.halo_top);
      geom3_core_row_end <= ROW_COUNT_W'(geom2_desc.halo_top) + ROW_COUNT_W'(geom2_desc.core_height);
    end
  end

  // GEOMETRY STAGE 4, byte scaling and row offset as partial products
  // The row offset (rows above times stride), the buffer base, the column offset and the
  // row origin after them are kept as a sum word and a carry word until stage 6, so no stage
  // holds more than one carry chain. Partial products are reduced by a tree of carry-save
  // adders.
  function automatic addr_t save_sum(addr_t first, addr_t second, addr_t third);
    return first ^ second ^ third;
  endfunction

  function automatic addr_t save_carry(addr_t first, addr_t second, addr_t third);
    return ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  // Each tree takes its words three at a time in order and appends the sum and carry, so
  // N words meet in N - 2 adders and ceil(log1.5(N / 2)) levels.
  localparam int unsigned ROW_TERMS = GRID_PIXEL_W;
  localparam int unsigned PLACE_TERMS = 2 * BPP_W;
  localparam int unsigned ORIGIN_TERMS = 7;

  logic geom4_valid;
  acc_t geom4_port;
  addr_t geom4_rows_sum;
  addr_t geom4_rows_carry;
  addr_t rows_sum;
  addr_t rows_carry;
  addr_t geom4_place_sum;
  addr_t geom4_place_carry;
  addr_t place_sum;
  addr_t place_carry;

  logic [ROW_BYTE_W-1:0] geom4_row_bytes;
  logic [ROW_BYTE_W-1:0] geom4_core_start;
  logic [ROW_BYTE_W-1:0] geom4_core_end;
  addr_t geom4_base_sum;
  addr_t geom4_base_carry;
  logic [STRIDE_W-1:0] geom4_stride;
  logic [ROW_COUNT_W-1:0] geom4_rows;
  logic [ROW_COUNT_W-1:0] geom4_core_row_start;
  logic [ROW_COUNT_W-1:0] geom4_core_row_end;

  always_comb begin
    addr_t words[3*ROW_TERMS-4];
    for (int row_bit = 0; row_bit < ROW_TERMS; row_bit++) begin
      words[row_bit] = geom3_rows_above[row_bit] ? (addr_t'(geom3_stride) << row_bit) : '0;
    end
    for (int step = 0; step < ROW_TERMS - 2; step++) begin
      words[ROW_TERMS+2*step] = save_sum(words[3*step], words[3*step+1], words[3*step+2]);
      words[ROW_TERMS+2*step+1] = save_carry(words[3*step], words[3*step+1], words[3*step+2]);
    end
    rows_sum   = words[3*ROW_TERMS-6];
    rows_carry = words[3*ROW_TERMS-5];
  end

  always_comb begin
    addr_t words[3*PLACE_TERMS-4];
    for (int bpp_bit = 0; bpp_bit < BPP_W; bpp_bit++) begin
      words[2*bpp_bit]   = geom3_bpp[bpp_bit] ? (geom3_left_sum << bpp_bit) : '0;
      words[2*bpp_bit+1] = geom3_bpp[bpp_bit] ? (geom3_left_carry << bpp_bit) : '0;
    end
    for (int step = 0; step < PLACE_TERMS - 2; step++) begin
      words[PLACE_TERMS+2*step] = save_sum(words[3*step], words[3*step+1], words[3*step+2]);
      words[PLACE_TERMS+2*step+1] = save_carry(words[3*step], words[3*step+1], words[3*step+2]);
    end
    place_sum   = words[3*PLACE_TERMS-6];
    place_carry = words[3*PLACE_TERMS-5];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom4_valid <= 1'b0;
    end else begin
      geom4_valid <= geom3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (geom3_valid) begin
      geom4_port <= geom3_port;
      geom4_rows_sum <= rows_sum;
      geom4_rows_carry <= rows_carry;
      geom4_place_sum <= place_sum;
      geom4_place_carry <= place_carry;
      geom4_row_bytes <= geom3_left_bytes + geom3_core_bytes + geom3_right_bytes;
      geom4_core_start <= geom3_left_bytes;
      geom4_core_end <= geom3_left_bytes + geom3_core_bytes;
      geom4_base_sum <= save_sum(geom3_surface_base, geom3_pitch_once, geom3_pitch_twice);
      geom4_base_carry <= save_carry(geom3_surface_base, geom3_pitch_once, geom3_pitch_twice);
      geom4_stride <= geom3_stride;
      geom4_rows <= geom3_rows;
      geom4_core_row_start <= geom3_core_row_start;
      geom4_core_row_end <= geom3_core_row_end;
    end
  end

  // GEOMETRY STAGE 5, row origin in carry-save form
  // The column offset is the pixels left times the bytes per pixel, less the core start.
  // The core start is added as its complement, and the one that this leaves out goes into
  // the lowest bit of the carry word, which is always clear.
  logic geom5_valid;
  acc_t geom5_port;
  addr_t geom5_origin_sum;
  addr_t geom5_origin_carry;
  tile_geom_t geom5;
  addr_t origin_sum;
  addr_t origin_carry;

  always_comb begin
    addr_t words[3*ORIGIN_TERMS-4];
    words[0] = geom4_rows_sum;
    words[1] = geom4_rows_carry;
    words[2] = geom4_base_sum;
    words[3] = geom4_base_carry;
    words[4] = geom4_place_sum;
    words[5] = geom4_place_carry;
    words[6] = ~addr_t'(geom4_core_start);
    for (int step = 0; step < ORIGIN_TERMS - 2; step++) begin
      words[ORIGIN_TERMS+2*step] = save_sum(words[3*step], words[3*step+1], words[3*step+2]);
      words[ORIGIN_TERMS+2*step+1] = save_carry(words[3*step], words[3*step+1], words[3*step+2]);
    end
    origin_sum   = words[3*ORIGIN_TERMS-6];
    origin_carry = words[3*ORIGIN_TERMS-5];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom5_valid <= 1'b0;
    end else begin
      geom5_valid <= geom4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (geom4_valid) begin
      geom5_port <= geom4_port;
      geom5_origin_sum <= origin_sum;
      geom5_origin_carry <= origin_carry | addr_t'(1);
      geom5.row_origin <= '0;  // assembled in stage 7
      geom5.stride <= geom4_stride;
      geom5.core_start <= geom4_core_start;
      geom5.core_end <= geom4_core_end;
      geom5.row_beats <= ROW_BEAT_W'((geom4_row_bytes + ROW_BYTE_W'(IN_BYTES - 1)) >> $clog2(
          IN_BYTES
      ));
      geom5.rows <= geom4_rows;
      geom5.core_row_start <= geom4_core_row_start;
      geom5.core_row_end <= geom4_core_row_end;
    end
  end

  // GEOMETRY STAGE 6, row origin low half
  localparam int unsigned ORIGIN_LOW_W = AXI_ADDR_W / 2;
  localparam int unsigned ORIGIN_HIGH_W = AXI_ADDR_W - ORIGIN_LOW_W;

  logic geom6_valid;
  acc_t geom6_port;
  tile_geom_t geom6;
  logic [ORIGIN_LOW_W-1:0] geom6_origin_low;
  logic geom6_carry;
  logic [ORIGIN_HIGH_W-1:0] geom6_sum_high;
  logic [ORIGIN_HIGH_W-1:0] geom6_carry_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom6_valid <= 1'b0;
    end else begin
      geom6_valid <= geom5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (geom5_valid) begin
      geom6_port <= geom5_port;
      geom6 <= geom5;
      {geom6_carry, geom6_origin_low} <= (ORIGIN_LOW_W + 1)'(geom5_origin_sum[ORIGIN_LOW_W-1:0]) +
          (ORIGIN_LOW_W + 1)'(geom5_origin_carry[ORIGIN_LOW_W-1:0]);
      geom6_sum_high <= geom5_origin_sum[AXI_ADDR_W-1:ORIGIN_LOW_W];
      geom6_carry_high <= geom5_origin_carry[AXI_ADDR_W-1:ORIGIN_LOW_W];
    end
  end

  // GEOMETRY STAGE 7, row origin high half
  logic geom7_valid;
  acc_t geom7_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom7_valid <= 1'b0;
    end else begin
      geom7_valid <= geom6_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (geom6_valid) begin
      geom7_port <= geom6_port;
      geom <= geom6;
      geom.row_origin <= {
        geom6_sum_high + geom6_carry_high + ORIGIN_HIGH_W'(geom6_carry), geom6_origin_low
      };
    end
  end

  always_comb begin
    geom_load = '0;
    geom_load[geom7_port] = geom7_valid;
  end

endmodule
