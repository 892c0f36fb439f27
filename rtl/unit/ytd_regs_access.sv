// Register block APB access: setup and access stages, read views, write check and write apply stage.
module ytd_regs_access
  import ytd_pkg::*;
  import ytd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 SLAVE
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // CONFIGURATION AND STATUS READ
    input global_cfg_t global_q,
    input logic [NUM_STREAMS-1:0] irq_status,
    input logic [NUM_STREAMS-1:0] irq_enable,
    input class_cfg_t [NUM_CLASSES-1:0] class_q,
    input acc_cfg_t [NUM_ACCS-1:0] acc_q,
    input stream_cfg_t [NUM_STREAMS-1:0] stream_q,
    input level_cfg_t [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_q,
    input time_t now,
    input logic [NUM_STREAMS-1:0][NUM_LEVELS-1:0][SUM_W-1:0] level_base,
    input logic [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_over,
    input logic [NUM_STREAMS-1:0][TILE_COUNT_W-1:0] expected_tiles,
    input logic axi_idle,
    input logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] ring_write,
    input logic [NUM_STREAMS-1:0][FRAME_W-1:0] window_start,
    input logic [NUM_STREAMS-1:0][CONTEXTS_PER_STREAM-1:0] context_busy,
    input logic [NUM_ACCS-1:0][JOB_COUNT_W-1:0] job_credits,
    input logic [NUM_ACCS-1:0] flushing,
    input logic [NUM_ACCS-1:0][CELL_COUNT_W-1:0] cell_credits_shown,
    input count_vec_t [NUM_EVENT_SOURCES-1:0] events,

    // CHECKED WRITE
    output logic apply,
    output decode_t apply_hit,
    output logic [12:2] apply_addr,
    output word_t apply_stream_word,
    output word_t apply_level_word,
    output word_t apply_other_word,
    output word_t apply_clear,  // written ones of an IRQ_STATUS write
    output logic apply_flush,

    // GRID WRITE
    output logic grid_write,
    output stream_t grid_stream,
    output level_t grid_level,
    output logic [GRID_COUNT_W-1:0] grid_x,
    output logic [GRID_COUNT_W-1:0] grid_y
);

  localparam int unsigned COUNTER_INDEX_W = 9;

  function automatic word_t merge_bytes(word_t old_word, word_t new_word,
                                        logic [APB_DATA_W/8-1:0] strobe);
    word_t merged;
    for (int byte_index = 0; byte_index < APB_DATA_W / 8; byte_index++) begin
      merged[byte_index*8+:8] = strobe[byte_index] ? new_word[byte_index*8+:8]
                                                   : old_word[byte_index*8+:8];
    end
    return merged;
  endfunction

  // READ VIEWS
  function automatic word_t class_word(class_cfg_t cfg_class, logic [1:0] offset);
    word_t word = '0;
    unique case (offset)
      CLASS_WEIGHT:  word[WEIGHT_W-1:0] = cfg_class.weight;
      CLASS_RESERVE: word[CELL_COUNT_W-1:0] = cfg_class.reserve;
      CLASS_LIMIT:   word[CELL_COUNT_W-1:0] = cfg_class.limit;
      CLASS_TAGS: begin
        word[TAG_COUNT_W-1:0] = cfg_class.tag_reserve;
        word[16+:TAG_COUNT_W] = cfg_class.tag_limit;
      end
    endcase
    return word;
  endfunction

  // The derived fields of the structures are read from their own flops
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t stream_word(
      stream_cfg_t cfg_stream, logic [3:0] offset, logic [RING_IDX_W-1:0] write_index,
      frame_t window, logic [CONTEXTS_PER_STREAM-1:0] busy, logic [TILE_COUNT_W-1:0] expected);
    word_t word = '0;
    case (offset)
      STREAM_CTRL: begin
        word[0] = cfg_stream.enable;
        word[1] = cfg_stream.late_drop;
        word[4+:LEVEL_W] = cfg_stream.last_level;
        word[8+:BPP_W] = cfg_stream.bytes_per_pixel;
      end
      STREAM_BUDGET: word = cfg_stream.budget;
      STREAM_GRACE: word = cfg_stream.grace;
      STREAM_LIMITS: begin
        word[LEN_W-1:0]  = cfg_stream.max_payload;
        word[16+:HALO_W] = cfg_stream.max_halo;
      end
      STREAM_RING_BASE_LO: word[31:8] = cfg_stream.ring_base[31:8];
      STREAM_RING_BASE_HI: word[7:0] = cfg_stream.ring_base[AXI_ADDR_W-1:32];
      STREAM_RING_SIZE: word[RING_LOG2_W-1:0] = cfg_stream.ring_log2;
      STREAM_RING_WRITE: word[RING_IDX_W-1:0] = write_index;
      STREAM_RING_READ: word[RING_IDX_W-1:0] = cfg_stream.ring_read;
      STREAM_STATUS: begin
        word[FRAME_W-1:0] = window;
        word[16+:CONTEXTS_PER_STREAM] = busy;
        word[20+:TILE_COUNT_W] = expected;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic word_t level_word(level_cfg_t cfg_level, logic [2:0] offset,
                                       logic [TILE_COUNT_W-1:0] tile_base);
    word_t word = '0;
    unique case (offset)
      LEVEL_GRID: begin
        word[GRID_COUNT_W-1:0] = cfg_level.tiles_x;
        word[8+:GRID_COUNT_W]  = cfg_level.tiles_y;
      end
      LEVEL_TILE: begin
        word[DIM_W-1:0] = cfg_level.tile_width;
        word[16+:DIM_W] = cfg_level.tile_height;
      end
      LEVEL_FRAME: begin
        word[FRAME_DIM_W-1:0] = cfg_level.frame_width;
        word[16+:FRAME_DIM_W] = cfg_level.frame_height;
      end
      LEVEL_SURFACE_LO: word = cfg_level.surface_base[31:0];
      LEVEL_SURFACE_HI: word[7:0] = cfg_level.surface_base[AXI_ADDR_W-1:32];
      LEVEL_BUFFER_PITCH: word = cfg_level.buffer_pitch;
      LEVEL_ROW_STRIDE: word[STRIDE_W-1:0] = cfg_level.stride;
      default: word[TILE_COUNT_W-1:0] = tile_base;
    endcase
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic decode_t decode(logic [APB_ADDR_W-1:0] addr);
    decode_t hit;
    logic aligned = addr[1:0] == 2'b00;
    hit.global_hit = aligned && addr[15:5] == '0 && addr[4:2] <= GLOBAL_NOW;
    hit.class_hit = aligned && addr[15:6] == 10'h001;
    hit.acc_hit = aligned && addr[15:8] == 8'h01 && addr[4:2] <= ACC_STATUS;
    hit.estimate_hit = aligned && addr[15:9] == 7'h02;
    hit.counter_hit = aligned && addr[15:11] == 5'h01 &&
        addr[10:2] < COUNTER_INDEX_W'(NUM_COUNTERS);
    hit.stream_hit = aligned && addr[15:11] == 5'h02 && addr[5:2] <= STREAM_STATUS;
    hit.level_hit = aligned && addr[15:13] == 3'h1 && !addr[5];
    return hit;
  endfunction

  // APB SETUP STAGE
  logic                       setup;
  logic                       access;
  logic                       access_q;
  logic                       write_q;
  logic    [            12:2] addr_q;
  word_t                      wdata_q;
  logic    [APB_DATA_W/8-1:0] strb_q;
  decode_t                    hit_q;
  word_t                      global_read;
  word_t                      class_read;
  word_t                      acc_read;
  word_t                      estimate_read;
  word_t                      stream_read;
  word_t                      level_read;
  word_t                      counter_read;

  // A requester that is not reset with the fabric can hold an access across rst_n, already in its
  // access phase. The first cycle after reset therefore takes psel alone as a setup, and the access
  // completes as if it had started there.
  logic after_reset;

  assign setup  = psel && (!penable || after_reset) && !access_q && !pready;
  assign access = access_q && psel && penable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_reset <= 1'b1;
    end else begin
      after_reset <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      write_q <= 1'b0;
      addr_q <= '0;
      wdata_q <= '0;
      strb_q <= '0;
      hit_q <= '0;
    end else begin
      access_q <= setup;
      if (setup) begin
        write_q <= pwrite;
        addr_q  <= paddr[12:2];
        wdata_q <= pwdata;
        strb_q  <= pstrb;
        hit_q   <= decode(paddr);
      end
    end
  end

  // FLUSH VIEW
  // The credit counters load one cycle after the tracker ends a flush, so the status keeps its
  // flush bit for that cycle. A read then never shows a finished flush with zero credits.
  logic [NUM_ACCS-1:0] flushing_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing_before <= '1;
    end else begin
      flushing_before <= flushing;
    end
  end

  // The first mux level is registered at the setup edge to halve the read path. These words
  // have no reset, which would be one more input on that path, and are only used under hit_q.
  // They follow paddr in every cycle outside an access and hold from the setup edge until pready,
  // so that psel stays off their load enable. The stream and level groups are read in the access
  // cycle instead, from a copy of the registered address (see APB ACCESS STAGE).
  logic read_hold;

  assign read_hold = access_q || pready;

  always_ff @(posedge clk) begin
    if (!read_hold) begin
      automatic class_t class_index = paddr[5:4];
      automatic acc_t   acc = paddr[7:5];
      automatic acc_t   estimate_acc = paddr[8:6];
      automatic model_t estimate_model = paddr[5:2];

      unique case (paddr[4:2])
        GLOBAL_ID: global_read <= BLOCK_ID;
        GLOBAL_CTRL: global_read <= word_t'(global_q.drain);
        GLOBAL_STATUS: global_read <= word_t'(axi_idle);
        GLOBAL_TIMEOUT: global_read <= global_q.timeout;
        GLOBAL_IRQ_STATUS: global_read <= word_t'(irq_status);
        GLOBAL_IRQ_ENABLE: global_read <= word_t'(irq_enable);
        default: global_read <= now;
      endcase

      class_read <= class_word(class_q[class_index], paddr[3:2]);

      case (paddr[4:2])
        ACC_CTRL: acc_read <= word_t'(acc_q[acc].enable);
        ACC_AFFINITY: acc_read <= word_t'(acc_q[acc].affinity);
        ACC_JOBS: acc_read <= word_t'(acc_q[acc].jobs);
        ACC_CELLS: acc_read <= word_t'(acc_q[acc].cells);
        default: begin
          acc_read <= '0;
          acc_read[JOB_COUNT_W-1:0] <= job_credits[acc];
          acc_read[8] <= flushing[acc] || flushing_before[acc];
          acc_read[16+:CELL_COUNT_W] <= cell_credits_shown[acc];
        end
      endcase

      estimate_read <= word_t'(acc_q[estimate_acc].estimate[estimate_model]);
    end
  end

  ytd_regs_counters u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .events    (events),
      .read_index(paddr[10:2]),
      .read_data (counter_read)
  );

  // APB ACCESS STAGE
  stream_t write_stream;
  stream_t write_level_stream;
  level_t  write_level;
  logic    mapped;
  logic    stream_locked;
  logic    enable_refused;
  logic    write_error;
  logic    write_enable;
  word_t   stream_merged;
  word_t   level_merged;
  word_t   other_merged;
  word_t   read_word;

  assign write_stream = addr_q[10:6];
  assign write_level_stream = addr_q[12:8];
  assign write_level = addr_q[7:6];
  assign mapped = hit_q != '0;

  // Stream and level reads
  // These groups hold most of the configuration, so their whole read mux runs in the access cycle
  // from a copy of the address register rather than from paddr after the input delay.
  (* keep *) logic [12:2] read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_addr <= '0;
    end else if (setup) begin
      read_addr <= paddr[12:2];
    end
  end

  assign stream_read = stream_word(
      stream_q[read_addr[10:6]],
      read_addr[5:2],
      ring_write[read_addr[10:6]],
      window_start[read_addr[10:6]],
      context_busy[read_addr[10:6]],
      expected_tiles[read_addr[10:6]]
  );

  assign level_read = level_word(
      level_q[read_addr[12:8]][read_addr[7:6]],
      read_addr[4:2],
      TILE_COUNT_W'(level_base[read_addr[12:8]][read_addr[7:6]])
  );

  // The merged words reuse the reads of this access, which no other write can change in between
  assign stream_merged = merge_bytes(stream_read, wdata_q, strb_q);
  assign level_merged = merge_bytes(level_read, wdata_q, strb_q);
  assign other_merged = merge_bytes(
      hit_q.global_hit ? global_read : hit_q.class_hit ? class_read :
      hit_q.acc_hit ? acc_read : estimate_read,
      wdata_q,
      strb_q
  );

  always_comb begin
    stream_locked = 1'b0;
    if (hit_q.stream_hit && stream_q[write_stream].enable) begin
      stream_locked = !(addr_q[5:2] inside {STREAM_CTRL, STREAM_RING_WRITE, STREAM_RING_READ,
                                             STREAM_STATUS});
    end
    if (hit_q.level_hit && stream_q[write_level_stream].enable) begin
      stream_locked = addr_q[4:2] != LEVEL_BASE;
    end
  end

  // Setting ENABLE checks the tile count of the levels up to the LAST_LEVEL being written. The
  // fields are merged here from the stream's flops, not taken from the read word, to keep the
  // read mux off the write check.
  logic [LEVEL_W-1:0] ctrl_last_level;

  assign ctrl_last_level = strb_q[0] ? wdata_q[4+:LEVEL_W] : stream_q[write_stream].last_level;
  assign enable_refused = hit_q.stream_hit && addr_q[5:2] == STREAM_CTRL &&
      !stream_q[write_stream].enable && strb_q[0] && wdata_q[0] &&
      level_over[write_stream][ctrl_last_level];

  assign write_error = !mapped || (write_q && (stream_locked || enable_refused));
  assign write_enable = access && write_q && !write_error;

  // WRITE APPLY STAGE
  // A checked write is registered with its merged words and applied one cycle later, which keeps
  // the write check off the load enables of the configuration flops. The write lands at the end of
  // the cycle with pready, and the next access reads at its setup edge one cycle later at the
  // earliest, so it sees the write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply <= 1'b0;
    end else begin
      apply <= write_enable;
    end
  end

  // The words load in every cycle and are used only in the cycle after a checked write, so the
  // check stays off their load enable.
  always_ff @(posedge clk) begin
    apply_hit <= hit_q;
    apply_addr <= addr_q;
    apply_stream_word <= stream_merged;
    apply_level_word <= level_merged;
    apply_other_word <= other_merged;
    apply_clear <= merge_bytes('0, wdata_q, strb_q);
    apply_flush <= strb_q[0] && wdata_q[1];
  end

  // The decode is one-hot, so the read mux is an AND-OR that holds no priority
  assign read_word = ({APB_DATA_W{hit_q.global_hit}} & global_read)
      | ({APB_DATA_W{hit_q.class_hit}} & class_read)
      | ({APB_DATA_W{hit_q.acc_hit}} & acc_read)
      | ({APB_DATA_W{hit_q.estimate_hit}} & estimate_read)
      | ({APB_DATA_W{hit_q.counter_hit}} & counter_read)
      | ({APB_DATA_W{hit_q.stream_hit}} & stream_read)
      | ({APB_DATA_W{hit_q.level_hit}} & level_read);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else begin
      pready  <= access;
      pslverr <= access && write_error;
      prdata  <= (access && !write_q && mapped) ? read_word : '0;
    end
  end

  // GRID WRITE
  // The tile counts take the grid from the access stage, not from the apply stage, so that their
  // sums settle before the next access can check ENABLE.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grid_write <= 1'b0;
      grid_stream <= '0;
      grid_level <= '0;
      grid_x <= '0;
      grid_y <= '0;
    end else begin
      grid_write <= write_enable && hit_q.level_hit && addr_q[4:2] == LEVEL_GRID;
      grid_stream <= write_level_stream;
      grid_level <= write_level;
      grid_x <= level_merged[GRID_COUNT_W-1:0];
      grid_y <= level_merged[8+:GRID_COUNT_W];
    end
  end

endmodule
