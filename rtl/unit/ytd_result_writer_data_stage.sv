// Data stage of a row engine: rotates the taken beat and forms the output strobes and bytes.
module ytd_result_writer_data_stage
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [STREAM_DATA_W-1:0] tdata,
    input  logic         [       LANE_W-1:0] shift,
    input  logic         [   AXI_STRB_W-1:0] low_mask,
    input  logic         [   AXI_STRB_W-1:0] high_mask,
    input  logic                             same_beat,
    input  emit_select_e                     emit_select,
    input  next_select_e                     next_select,
    output logic         [   AXI_STRB_W-1:0] beat_strb,
    output logic         [   AXI_DATA_W-1:0] beat_data
);

  // The input beat, its masks, the beat choices and a one-hot byte select per lane are
  // registered, so the strobes and bytes of the emitted beat and of the open beat are formed
  // one cycle after the take. The open beat's strobes and bytes are held here, one cycle
  // behind its address in the row engine.
  logic [STREAM_DATA_W-1:0] data_in;
  logic [AXI_STRB_W-1:0][IN_BYTES-1:0] lane_select;
  logic [AXI_STRB_W-1:0] data_low_mask;
  logic [AXI_STRB_W-1:0] data_high_mask;
  logic data_same_beat;
  emit_select_e data_emit_select;
  next_select_e data_next_select;
  logic [AXI_DATA_W-1:0] rot_data;
  logic [AXI_DATA_W-1:0] acc_data;
  logic [AXI_STRB_W-1:0] acc_strb;

  always_ff @(posedge clk) begin
    data_in <= tdata;
    data_low_mask <= low_mask;
    data_high_mask <= high_mask;
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      for (int in_byte = 0; in_byte < IN_BYTES; in_byte++) begin
        lane_select[lane][in_byte] <= shift == LANE_W'(lane - in_byte);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_same_beat   <= 1'b0;
      data_emit_select <= EMIT_OPEN;
      data_next_select <= NEXT_HOLD;
    end else begin
      data_same_beat   <= same_beat;
      data_emit_select <= emit_select;
      data_next_select <= next_select;
    end
  end

  // Lane sources
  logic [AXI_STRB_W-1:0] merged_from_open;
  logic [AXI_STRB_W-1:0] merged_strb;
  logic [AXI_STRB_W-1:0] next_from_input;
  logic [AXI_STRB_W-1:0] next_from_open;
  logic [AXI_STRB_W-1:0] next_strb;
  logic [AXI_STRB_W-1:0] emit_from_input;
  logic [AXI_STRB_W-1:0] emit_from_open;

  assign merged_from_open = data_same_beat ? ~data_low_mask : '0;
  assign merged_strb = data_low_mask | (data_same_beat ? acc_strb : '0);

  always_comb begin
    unique case (data_next_select)
      NEXT_MERGED: begin
        next_from_input = data_low_mask;
        next_from_open = merged_from_open;
        next_strb = merged_strb;
      end
      NEXT_HIGH: begin
        next_from_input = '1;
        next_from_open = '0;
        next_strb = data_high_mask;
      end
      default: begin
        next_from_input = '0;
        next_from_open = '1;
        next_strb = acc_strb;
      end
    endcase

    unique case (data_emit_select)
      EMIT_MERGED: begin
        emit_from_input = data_low_mask;
        emit_from_open = merged_from_open;
        beat_strb = merged_strb;
      end
      EMIT_NEXT: begin
        emit_from_input = next_from_input;
        emit_from_open = next_from_open;
        beat_strb = next_strb;
      end
      default: begin
        emit_from_input = '0;
        emit_from_open = '1;
        beat_strb = acc_strb;
      end
    endcase
  end

  // Bytes
  always_comb begin
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      rot_data[8*lane+:8] = 8'h00;
      for (int in_byte = 0; in_byte < IN_BYTES; in_byte++) begin
        rot_data[8*lane+:8] |= {8{lane_select[lane][in_byte]}} & data_in[8*in_byte+:8];
      end
      beat_data[8*lane+:8] = emit_from_input[lane] ? rot_data[8*lane+:8] :
          (emit_from_open[lane] ? acc_data[8*lane+:8] : 8'h00);
    end
  end

  always_ff @(posedge clk) begin
    acc_strb <= next_strb;
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      acc_data[8*lane+:8] <= next_from_input[lane] ? rot_data[8*lane+:8] :
          (next_from_open[lane] ? acc_data[8*lane+:8] : 8'h00);
    end
  end

endmodule
