// Ingress tile port: header checks, admission and cell assembly.
module ytd_ingress_port
  import ytd_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Every port runs the same logic, the number only names the instance
    parameter int unsigned PORT_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    ytd_cfg_if.unit cfg,

    input  logic                     tvalid,
    output logic                     tready,
    input  logic [STREAM_DATA_W-1:0] tdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // The header gives the payload length, so the byte enables carry nothing
    input  logic [STREAM_KEEP_W-1:0] tkeep,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     tlast,

    ytd_admit_if.port   admit,
    ytd_cell_wr_if.port cell_wr,
    ytd_enq_if.port     enq,

    output count_vec_t events
);

  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned WORD_W = $clog2(WORDS_PER_CELL);
  localparam int unsigned BEAT_COUNT_W = LEN_W - 4 + 1;
  localparam int unsigned ORIGIN_SPLIT = 3;

  typedef enum logic [2:0] {
    FRONT_HEADER,
    FRONT_CHECK,
    FRONT_ADMIT,
    FRONT_PAYLOAD,
    FRONT_DISCARD
  } front_state_e;

  typedef enum logic [1:0] {
    BACK_WRITE,
    BACK_ENQ,
    BACK_ABORT
  } back_state_e;

  typedef struct packed {
    logic enable;
    logic [LEVEL_W-1:0] last_level;
    logic [LEN_W-1:0] max_payload;
    logic [HALO_W-1:0] max_halo;
  } stream_limits_t;

  typedef struct packed {
    logic [GRID_COUNT_W-1:0] tiles_x;
    logic [GRID_COUNT_W-1:0] tiles_y;
    logic [DIM_W-1:0] tile_width;
    logic [DIM_W-1:0] tile_height;
    logic [FRAME_DIM_W-1:0] frame_width;
    logic [FRAME_DIM_W-1:0] frame_height;
    logic [TILE_COUNT_W-1:0] tile_base;
  } level_grid_t;

  typedef struct packed {
    logic first;
    logic finish;  // last entry of the tile
    logic malformed;
    class_t tile_class;
    tag_t tag;
    tile_cells_t cells;
    logic [CELL_DATA_W-1:0] data;
  } stage_entry_t;

  // FRONT END STATE
  front_state_e front_state;
  logic active;
  /* verilator lint_off UNUSEDSIGNAL */
  ingress_header_t header;  // reserved and spare bits are ignored
  /* verilator lint_on UNUSEDSIGNAL */
  logic header_last;
  logic [1:0] check_step;
  stream_limits_t stream_sel;
  level_grid_t [NUM_LEVELS-1:0] level_row;
  level_grid_t level_sel;

  // CHECK RESULTS
  logic fail_disabled;
  logic fail_level;
  logic fail_tile;
  logic fail_halo;
  logic fail_length;
  logic column_last;
  logic row_last;
  logic [TILE_IDX_W-1:0] index_offset;
  logic [DIM_W-1:0] origin_x_low;  // origin from the low three bits of the tile number
  logic [DIM_W-1:0] origin_x_high;  // and from the bits above
  logic [DIM_W-1:0] origin_y_low;
  logic [DIM_W-1:0] origin_y_high;

  // ADMISSION
  logic request_valid;
  desc_t request_desc;
  tag_t tile_tag;

  // CELL ASSEMBLY
  logic [WORDS_PER_CELL-1:0][STREAM_DATA_W-1:0] build_data;
  logic [WORD_W-1:0] build_word;
  logic build_full;
  logic build_first;
  logic build_finish;
  logic build_malformed;
  class_t build_class;
  tag_t build_tag;
  tile_cells_t build_cells;
  logic first_cell;
  logic [BEAT_COUNT_W-1:0] beats_left;

  // STAGING FIFO
  stage_entry_t stage[STAGE_DEPTH];
  logic stage_write_ptr;
  logic stage_read_ptr;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic stage_push;
  logic stage_pop;
  stage_entry_t stage_head;

  // BACK END
  back_state_e back_state;
  cell_t head_cell;
  tile_cells_t cells_taken;
  tile_cells_t cells_left;
  tag_t back_tag;
  class_t back_class;
  logic enq_valid;
  logic abort_valid;
  logic end_valid;

  logic beat;
  logic beat_last_expected;
  logic cell_take;
  logic [DIM_W-1:0] core_width_full;
  logic [DIM_W-1:0] core_height_full;
  count_vec_t events_next;

  // INGRESS HANDSHAKE
  always_comb begin
    tready = 1'b0;
    if (active) begin
      unique case (front_state)
        FRONT_HEADER: tready = 1'b1;
        FRONT_PAYLOAD: tready = !build_full || (stage_count < STAGE_COUNT_W'(STAGE_DEPTH));
        FRONT_DISCARD: tready = 1'b1;
        default: tready = 1'b0;
      endcase
    end
  end

  assign beat = tvalid && tready;
  assign beat_last_expected = beats_left == BEAT_COUNT_W'(1);
  assign stage_push = build_full && (stage_count < STAGE_COUNT_W'(STAGE_DEPTH));

  // CORE SIZE AT THE FRAME EDGE
  // Only the low bits matter because a clipped core is never wider than its tile. The tile origin
  // is kept as two partial products, because the whole multiply does not fit one check step.
  assign core_width_full = DIM_W'(level_sel.frame_width) - origin_x_low - origin_x_high;
  assign core_height_full = DIM_W'(level_sel.frame_height) - origin_y_low - origin_y_high;

  // FRONT END
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      front_state <= FRONT_HEADER;
      check_step <= '0;
      request_valid <= 1'b0;
      build_full <= 1'b0;
      build_word <= '0;
      first_cell <= 1'b0;
    end else begin
      active <= 1'b1;

      if (stage_push) begin
        build_full <= 1'b0;
      end

      unique case (front_state)
        FRONT_HEADER: begin
          if (beat) begin
            front_state <= FRONT_CHECK;
            check_step  <= '0;
          end
        end

        FRONT_CHECK: begin
          check_step <= check_step + 2'd1;
          if (check_step == 2'd3) begin
            if (fail_disabled || fail_level || fail_tile || fail_halo || fail_length) begin
              front_state <= header_last ? FRONT_HEADER : FRONT_DISCARD;
            end else if (header_last) begin
              front_state <= FRONT_HEADER;
            end else begin
              front_state   <= FRONT_ADMIT;
              request_valid <= 1'b1;
            end
          end
        end

        FRONT_ADMIT: begin
          if (admit.resp_valid) begin
            request_valid <= 1'b0;
            if (admit.resp_status == ADMIT_OK) begin
              front_state <= FRONT_PAYLOAD;
              first_cell  <= 1'b1;
            end else begin
              front_state <= FRONT_DISCARD;
            end
          end
        end

        FRONT_PAYLOAD: begin
          if (beat) begin
            if (build_word == WORD_W'(WORDS_PER_CELL - 1) || beat_last_expected || tlast) begin
              build_full <= 1'b1;
              build_word <= '0;
              first_cell <= 1'b0;
            end else begin
              build_word <= build_word + WORD_W'(1);
            end
            if (tlast) begin
              front_state <= FRONT_HEADER;
            end else if (beat_last_expected) begin
              front_state <= FRONT_DISCARD;
            end
          end
        end

        FRONT_DISCARD: begin
          if (beat && tlast) begin
            front_state <= FRONT_HEADER;
          end
        end

        default: front_state <= FRONT_HEADER;
      endcase
    end
  end

  // HEADER PIPELINE
  // The stream and level selects are wide muxes, so they take one stage each.
  always_ff @(posedge clk) begin
    if (front_state == FRONT_HEADER && beat) begin
      header <= ingress_header_t'(tdata);
      header_last <= tlast;
    end

    if (front_state == FRONT_CHECK) begin
      unique case (check_step)
        2'd0: begin
          stream_sel.enable <= cfg.stream_cfg[header.stream].enable;
          stream_sel.last_level <= cfg.stream_cfg[header.stream].last_level;
          stream_sel.max_payload <= cfg.stream_cfg[header.stream].max_payload;
          stream_sel.max_halo <= cfg.stream_cfg[header.stream].max_halo;
          for (int level = 0; level < NUM_LEVELS; level++) begin
            level_row[level].tiles_x <= cfg.level_cfg[header.stream][level].tiles_x;
            level_row[level].tiles_y <= cfg.level_cfg[header.stream][level].tiles_y;
            level_row[level].tile_width <= cfg.level_cfg[header.stream][level].tile_width;
            level_row[level].tile_height <= cfg.level_cfg[header.stream][level].tile_height;
            level_row[level].frame_width <= cfg.level_cfg[header.stream][level].frame_width;
            level_row[level].frame_height <= cfg.level_cfg[header.stream][level].frame_height;
            level_row[level].tile_base <= cfg.level_cfg[header.stream][level].tile_base;
          end
        end

        2'd1: begin
          level_sel <= level_row[header.level];
        end

        2'd2: begin
          fail_disabled <= !stream_sel.enable;
          fail_level <= header.level > stream_sel.last_level;
          fail_tile <= (GRID_COUNT_W'(header.tile_x) >= level_sel.tiles_x)
              || (GRID_COUNT_W'(header.tile_y) >= level_sel.tiles_y);
          fail_halo <= (header.halo_left > stream_sel.max_halo)
              || (header.halo_right > stream_sel.max_halo)
              || (header.halo_top > stream_sel.max_halo)
              || (header.halo_bottom > stream_sel.max_halo)
              || (header.tile_x == '0 && header.halo_left != '0)
              || (header.tile_y == '0 && header.halo_top != '0)
              || (GRID_COUNT_W'(header.tile_x) + GRID_COUNT_W'(1) == level_sel.tiles_x
                  && header.halo_right != '0)
              || (GRID_COUNT_W'(header.tile_y) + GRID_COUNT_W'(1) == level_sel.tiles_y
                  && header.halo_bottom != '0);
          fail_length <= (header.payload_len == '0)
              || (header.payload_len > stream_sel.max_payload);
          column_last <= GRID_COUNT_W'(header.tile_x) + GRID_COUNT_W'(1) == level_sel.tiles_x;
          row_last <= GRID_COUNT_W'(header.tile_y) + GRID_COUNT_W'(1) == level_sel.tiles_y;
          index_offset <= TILE_IDX_W'(header.tile_y) * TILE_IDX_W'(level_sel.tiles_x);
          origin_x_low <= DIM_W'(header.tile_x[ORIGIN_SPLIT-1:0]) * level_sel.tile_width;
          origin_x_high <= DIM_W'({header.tile_x[GRID_W-1:ORIGIN_SPLIT], ORIGIN_SPLIT'(0)})
              * level_sel.tile_width;
          origin_y_low <= DIM_W'(header.tile_y[ORIGIN_SPLIT-1:0]) * level_sel.tile_height;
          origin_y_high <= DIM_W'({header.tile_y[GRID_W-1:ORIGIN_SPLIT], ORIGIN_SPLIT'(0)})
              * level_sel.tile_height;
        end

        default: begin
          request_desc.stream <= header.stream;
          request_desc.frame <= header.frame;
          request_desc.level <= header.level;
          request_desc.tile_x <= header.tile_x;
          request_desc.tile_y <= header.tile_y;
          request_desc.model <= header.model;
          request_desc.tile_class <= header.tile_class;
          request_desc.payload_len <= header.payload_len;
          request_desc.cells <= TILE_CELLS_W'(header.payload_len[LEN_W-1:6])
              + TILE_CELLS_W'(header.payload_len[5:0] != '0);
          request_desc.halo_left <= header.halo_left;
          request_desc.halo_right <= header.halo_right;
          request_desc.halo_top <= header.halo_top;
          request_desc.halo_bottom <= header.halo_bottom;
          request_desc.core_width <= column_last ? core_width_full : level_sel.tile_width;
          request_desc.core_height <= row_last ? core_height_full : level_sel.tile_height;
          request_desc.tile_index <= TILE_IDX_W'(level_sel.tile_base) + index_offset
              + TILE_IDX_W'(header.tile_x);
        end
      endcase
    end
  end

  // PAYLOAD COUNT AND TAG
  always_ff @(posedge clk) begin
    if (front_state == FRONT_ADMIT && admit.resp_valid) begin
      tile_tag <= admit.resp_tag_id.tag;
      beats_left <= BEAT_COUNT_W'(request_desc.payload_len[LEN_W-1:4])
          + BEAT_COUNT_W'(request_desc.payload_len[3:0] != '0);
    end else if (front_state == FRONT_PAYLOAD && beat) begin
      beats_left <= beats_left - BEAT_COUNT_W'(1);
    end
  end

  // CELL ASSEMBLY
  always_ff @(posedge clk) begin
    if (front_state == FRONT_PAYLOAD && beat) begin
      build_data[build_word] <= tdata;
      build_first <= first_cell;
      build_finish <= tlast || beat_last_expected;
      build_malformed <= tlast != beat_last_expected;
      build_class <= request_desc.tile_class;
      build_tag <= tile_tag;
      build_cells <= request_desc.cells;
    end
  end

  // STAGING FIFO
  assign stage_head = stage[stage_read_ptr];

  always_ff @(posedge clk) begin
    if (stage_push) begin
      stage[stage_write_ptr] <= '{
          first: build_first,
          finish: build_finish,
          malformed: build_malformed,
          tile_class: build_class,
          tag: build_tag,
          cells: build_cells,
          data: build_data
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_write_ptr <= 1'b0;
      stage_read_ptr <= 1'b0;
      stage_count <= '0;
    end else begin
      if (stage_push) begin
        stage_write_ptr <= !stage_write_ptr;
      end
      if (stage_pop) begin
        stage_read_ptr <= !stage_read_ptr;
      end
      stage_count <= stage_count + STAGE_COUNT_W'(stage_push) - STAGE_COUNT_W'(stage_pop);
    end
  end

  // CELL WRITE
  assign cell_wr.cell_valid = back_state == BACK_WRITE && stage_count != '0;
  assign cell_wr.cell_first = stage_head.first;
  assign cell_wr.cell_class = stage_head.tile_class;
  assign cell_wr.cell_data = stage_head.data;
  assign cell_take = cell_wr.cell_take;
  assign stage_pop = cell_take;

  // BACK END
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_state  <= BACK_WRITE;
      enq_valid   <= 1'b0;
      abort_valid <= 1'b0;
      end_valid   <= 1'b0;
    end else begin
      unique case (back_state)
        BACK_WRITE: begin
          if (cell_take && stage_head.finish) begin
            if (stage_head.malformed) begin
              back_state  <= BACK_ABORT;
              abort_valid <= 1'b1;
              end_valid   <= 1'b1;
            end else begin
              back_state <= BACK_ENQ;
              enq_valid  <= 1'b1;
            end
          end
        end

        BACK_ENQ: begin
          if (enq.enq_ready) begin
            back_state <= BACK_WRITE;
            enq_valid  <= 1'b0;
          end
        end

        BACK_ABORT: begin
          if (enq.abort_ready) begin
            abort_valid <= 1'b0;
          end
          if (admit.end_ready) begin
            end_valid <= 1'b0;
          end
          if ((!abort_valid || enq.abort_ready) && (!end_valid || admit.end_ready)) begin
            back_state <= BACK_WRITE;
          end
        end

        default: back_state <= BACK_WRITE;
      endcase
    end
  end

  // TILE BOOKKEEPING
  always_ff @(posedge clk) begin
    if (cell_take) begin
      back_tag   <= stage_head.tag;
      back_class <= stage_head.tile_class;
      if (stage_head.first) begin
        head_cell   <= cell_wr.cell_id;
        cells_taken <= TILE_CELLS_W'(1);
        cells_left  <= stage_head.cells - TILE_CELLS_W'(1);
      end else begin
        cells_taken <= cells_taken + TILE_CELLS_W'(1);
        cells_left  <= cells_left - TILE_CELLS_W'(1);
      end
    end
  end

  // QUEUE AND TRACKER OUTPUTS
  assign enq.enq_valid = enq_valid;
  assign enq.enq_tag = back_tag;
  assign enq.enq_head_cell = head_cell;
  assign enq.abort_valid = abort_valid;
  assign enq.abort_class = back_class;
  assign enq.abort_head_cell = head_cell;
  assign enq.abort_written = cells_taken;
  assign enq.abort_unwritten = cells_left;
  assign admit.req_valid = request_valid;
  assign admit.req_desc = request_desc;
  assign admit.end_valid = end_valid;
  assign admit.end_tag = back_tag;

  // EVENTS
  always_comb begin
    events_next = '0;
    if (front_state == FRONT_CHECK && check_step == 2'd3) begin
      if (fail_disabled) begin
        events_next[CNT_DROP_DISABLED] = COUNT_STEP_W'(1);
      end else if (fail_level) begin
        events_next[CNT_DROP_LEVEL] = COUNT_STEP_W'(1);
      end else if (fail_tile) begin
        events_next[CNT_DROP_TILE] = COUNT_STEP_W'(1);
      end else if (fail_halo) begin
        events_next[CNT_DROP_HALO] = COUNT_STEP_W'(1);
      end else if (fail_length) begin
        events_next[CNT_DROP_LENGTH] = COUNT_STEP_W'(1);
      end else if (header_last) begin
        events_next[CNT_DROP_MALFORMED] = COUNT_STEP_W'(1);
      end
    end

    if (front_state == FRONT_ADMIT && admit.resp_valid) begin
      unique case (admit.resp_status)
        ADMIT_CLASS_LIMIT: events_next[CNT_DROP_CLASS_LIMIT] = COUNT_STEP_W'(1);
        ADMIT_NO_ROOM: events_next[CNT_DROP_NO_ROOM] = COUNT_STEP_W'(1);
        ADMIT_FRAME_OLD: events_next[CNT_DROP_FRAME_OLD] = COUNT_STEP_W'(1);
        ADMIT_FRAME_AHEAD: events_next[CNT_DROP_FRAME_AHEAD] = COUNT_STEP_W'(1);
        ADMIT_FRAME_CLOSED: events_next[CNT_DROP_FRAME_CLOSED] = COUNT_STEP_W'(1);
        default: ;
      endcase
    end

    if (front_state == FRONT_PAYLOAD && beat && (tlast != beat_last_expected)) begin
      events_next[CNT_DROP_MALFORMED] = COUNT_STEP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= events_next;
    end
  end

endmodule
