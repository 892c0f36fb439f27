// Register block configuration files, written one cycle after the checked access, and interrupt status.
module ytd_regs_config
  import ytd_pkg::*;
  import ytd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic apply,
    /* verilator lint_off UNUSEDSIGNAL */
    input decode_t apply_hit,  // the counter hit is never written
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [12:2] apply_addr,
    input word_t apply_stream_word,
    input word_t apply_level_word,
    input word_t apply_other_word,
    input word_t apply_clear,
    input logic apply_flush,
    input logic [NUM_STREAMS-1:0] irq_set,

    output global_cfg_t global_q,
    output logic [NUM_STREAMS-1:0] irq_status,
    output logic [NUM_STREAMS-1:0] irq_enable,
    output logic irq,
    output class_cfg_t [NUM_CLASSES-1:0] class_q,
    output acc_cfg_t [NUM_ACCS-1:0] acc_q,
    output stream_cfg_t [NUM_STREAMS-1:0] stream_q,
    output level_cfg_t [NUM_STREAMS-1:0][NUM_LEVELS-1:0] level_q,
    output logic [NUM_ACCS-1:0] flush_request
);


  // WRITE ADDRESS FIELDS
  stream_t apply_stream;
  stream_t apply_level_stream;
  level_t  apply_level;
  class_t  apply_class;
  acc_t    apply_acc;
  acc_t    apply_estimate_acc;
  model_t  apply_estimate_model;

  assign apply_stream = apply_addr[10:6];
  assign apply_level_stream = apply_addr[12:8];
  assign apply_level = apply_addr[7:6];
  assign apply_class = apply_addr[5:4];
  assign apply_acc = apply_addr[7:5];
  assign apply_estimate_acc = apply_addr[8:6];
  assign apply_estimate_model = apply_addr[5:2];

  // GLOBAL, CLASS, ACCELERATOR AND ESTIMATE WRITES
  logic  irq_clear_write;
  word_t irq_clear;

  assign irq_clear_write = apply && apply_hit.global_hit && apply_addr[4:2] == GLOBAL_IRQ_STATUS;
  assign irq_clear = irq_clear_write ? apply_clear : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_q <= '0;
      irq_enable <= '0;
      acc_q <= '0;
      flush_request <= '0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_q[class_index] <= CLASS_CFG_RESET;
      end
    end else begin
      flush_request <= '0;
      if (apply && apply_hit.global_hit) begin
        unique case (apply_addr[4:2])
          GLOBAL_CTRL: global_q.drain <= apply_other_word[0];
          GLOBAL_TIMEOUT: global_q.timeout <= apply_other_word;
          GLOBAL_IRQ_ENABLE: irq_enable <= apply_other_word[NUM_STREAMS-1:0];
          default: ;
        endcase
      end
      if (apply && apply_hit.class_hit) begin
        unique case (apply_addr[3:2])
          CLASS_WEIGHT:  class_q[apply_class].weight <= apply_other_word[WEIGHT_W-1:0];
          CLASS_RESERVE: class_q[apply_class].reserve <= apply_other_word[CELL_COUNT_W-1:0];
          CLASS_LIMIT:   class_q[apply_class].limit <= apply_other_word[CELL_COUNT_W-1:0];
          CLASS_TAGS: begin
            class_q[apply_class].tag_reserve <= apply_other_word[TAG_COUNT_W-1:0];
            class_q[apply_class].tag_limit   <= apply_other_word[16+:TAG_COUNT_W];
          end
        endcase
      end
      if (apply && apply_hit.acc_hit) begin
        case (apply_addr[4:2])
          ACC_CTRL: begin
            acc_q[apply_acc].enable  <= apply_other_word[0];
            flush_request[apply_acc] <= apply_flush;
          end
          ACC_AFFINITY: acc_q[apply_acc].affinity <= apply_other_word[NUM_MODELS-1:0];
          ACC_JOBS: acc_q[apply_acc].jobs <= apply_other_word[JOB_COUNT_W-1:0];
          ACC_CELLS: acc_q[apply_acc].cells <= apply_other_word[CELL_COUNT_W-1:0];
          default: ;
        endcase
      end
      if (apply && apply_hit.estimate_hit) begin
        acc_q[apply_estimate_acc].estimate[apply_estimate_model] <= apply_other_word[ESTIMATE_W-1:0];
      end
    end
  end

  // INTERRUPT STATUS, a hardware set wins over a clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear[NUM_STREAMS-1:0]) | irq_set;
      irq <= |(irq_status & irq_enable);
    end
  end

  // STREAM AND LEVEL WRITES

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_q <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        level_q[s] <= '0;
      end
    end else begin
      if (apply && apply_hit.stream_hit) begin
        unique case (apply_addr[5:2])
          STREAM_CTRL: begin
            stream_q[apply_stream].enable <= apply_stream_word[0];
            stream_q[apply_stream].late_drop <= apply_stream_word[1];
            if (!stream_q[apply_stream].enable) begin
              stream_q[apply_stream].last_level <= apply_stream_word[4+:LEVEL_W];
              stream_q[apply_stream].bytes_per_pixel <= apply_stream_word[8+:BPP_W];
            end
          end
          STREAM_BUDGET: stream_q[apply_stream].budget <= apply_stream_word;
          STREAM_GRACE: stream_q[apply_stream].grace <= apply_stream_word;
          STREAM_LIMITS: begin
            stream_q[apply_stream].max_payload <= apply_stream_word[LEN_W-1:0];
            stream_q[apply_stream].max_halo <= apply_stream_word[16+:HALO_W];
          end
          STREAM_RING_BASE_LO: stream_q[apply_stream].ring_base[31:8] <= apply_stream_word[31:8];
          STREAM_RING_BASE_HI:
          stream_q[apply_stream].ring_base[AXI_ADDR_W-1:32] <= apply_stream_word[7:0];
          STREAM_RING_SIZE: stream_q[apply_stream].ring_log2 <= apply_stream_word[RING_LOG2_W-1:0];
          STREAM_RING_READ: stream_q[apply_stream].ring_read <= apply_stream_word[RING_IDX_W-1:0];
          default: ;
        endcase
      end
      if (apply && apply_hit.level_hit) begin
        unique case (apply_addr[4:2])
          LEVEL_GRID: begin
            level_q[apply_level_stream][apply_level].tiles_x <= apply_level_word[GRID_COUNT_W-1:0];
            level_q[apply_level_stream][apply_level].tiles_y <= apply_level_word[8+:GRID_COUNT_W];
          end
          LEVEL_TILE: begin
            level_q[apply_level_stream][apply_level].tile_width  <= apply_level_word[DIM_W-1:0];
            level_q[apply_level_stream][apply_level].tile_height <= apply_level_word[16+:DIM_W];
          end
          LEVEL_FRAME: begin
            level_q[apply_level_stream][apply_level].frame_width  <= apply_level_word[FRAME_DIM_W-1:0];
            level_q[apply_level_stream][apply_level].frame_height <= apply_level_word[16+:FRAME_DIM_W];
          end
          LEVEL_SURFACE_LO:
          level_q[apply_level_stream][apply_level].surface_base[31:0] <= apply_level_word;
          LEVEL_SURFACE_HI:
          level_q[apply_level_stream][apply_level].surface_base[AXI_ADDR_W-1:32] <=
              apply_level_word[7:0];
          LEVEL_BUFFER_PITCH:
          level_q[apply_level_stream][apply_level].buffer_pitch <= apply_level_word;
          LEVEL_ROW_STRIDE:
          level_q[apply_level_stream][apply_level].stride <= apply_level_word[STRIDE_W-1:0];
          default: ;
        endcase
      end
    end
  end

endmodule
