// Row position of a result port: where the next beat lands, which of its bytes are core and
// the lane masks of the beat taken.
module ytd_result_writer_row_position
  import ytd_pkg::*;
  import ytd_result_writer_pkg::*;
#(
    localparam int unsigned REM_W = ROW_BYTE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // GEOMETRY
    input logic       geom_load,
    input tile_geom_t geom_in,

    // POSITION MOVES
    input logic position_load,  // in PORT_CHECK, before the first take
    input logic position_step,  // a beat of the rows taken

    // DECODE OF THE BEAT AT THE POSITION
    output logic [AXI_ADDR_W-LANE_W-1:0] beat_index,
    output logic [           LANE_W-1:0] shift,
    output logic                         packet_last_beat,
    output logic                         core_beat,
    output logic                         core_last_beat,
    output logic                         low_any,
    output logic                         high_any,
    output logic [       AXI_STRB_W-1:0] low_mask,          // one cycle after the take
    output logic [       AXI_STRB_W-1:0] high_mask          // one cycle after the take
);

  tile_geom_t geom;
  logic [ROW_COUNT_W-1:0] row;
  logic [ROW_BEAT_W-1:0] beat;
  logic signed [REM_W-1:0] start_rem;
  logic signed [REM_W-1:0] end_rem;
  addr_t row_addr;
  addr_t beat_addr;

  assign beat_index = beat_addr[AXI_ADDR_W-1:LANE_W];

  // ROW POSITION DECODE
  // The decode of a beat's position that the take needs is registered when the position
  // moves, from the next position, so that the take cycle starts from flops.
  logic core_row;
  logic row_last_beat;
  logic last_row;

  assign packet_last_beat = row_last_beat && last_row;

  // NEXT POSITION
  logic [LANE_W-1:0] shift_next;
  logic core_row_next;
  logic signed [REM_W-1:0] start_rem_next;
  logic signed [REM_W-1:0] end_rem_next;
  logic row_last_next;
  logic last_row_next;
  addr_t row_addr_next;  // row_addr plus one stride
  logic [ROW_COUNT_W-1:0] row_next;
  logic [ROW_BEAT_W-1:0] beat_next;

  assign row_next  = row + 1'b1;
  assign beat_next = beat + 1'b1;

  always_comb begin
    core_row_next  = core_row;
    start_rem_next = start_rem;
    end_rem_next   = end_rem;
    row_last_next  = row_last_beat;
    last_row_next  = last_row;
    if (position_load) begin
      core_row_next  = (geom.core_row_start == '0) && (geom.core_row_end != '0);
      start_rem_next = REM_W'(geom.core_start);
      end_rem_next   = REM_W'(geom.core_end);
      row_last_next  = geom.row_beats == ROW_BEAT_W'(1);
      last_row_next  = geom.rows == ROW_COUNT_W'(1);
    end else if (row_last_beat) begin
      core_row_next  = (row_next >= geom.core_row_start) && (row_next < geom.core_row_end);
      start_rem_next = REM_W'(geom.core_start);
      end_rem_next   = REM_W'(geom.core_end);
      row_last_next  = geom.row_beats == ROW_BEAT_W'(1);
      last_row_next  = row_next == geom.rows - 1'b1;
    end else begin
      start_rem_next = start_rem - REM_W'(IN_BYTES);
      end_rem_next   = end_rem - REM_W'(IN_BYTES);
      row_last_next  = beat_next == geom.row_beats - 1'b1;
    end
  end

  // Low bits of the next beat_addr
  always_comb begin
    if (position_load) begin
      shift_next = geom.row_origin[LANE_W-1:0];
    end else if (!row_last_beat) begin
      shift_next = shift + LANE_W'(IN_BYTES);
    end else if (core_row) begin
      shift_next = row_addr_next[LANE_W-1:0];
    end else begin
      shift_next = row_addr[LANE_W-1:0];
    end
  end

  // BEAT MASKS
  // The lane masks are only read by the data stage, one cycle after the take, so they are
  // formed from the position registers of the beat itself.
  logic [IN_BYTES-1:0] core_mask;
  logic [2*AXI_STRB_W-1:0] mask_wide;
  logic [AXI_STRB_W-1:0] rot_mask;
  logic [AXI_STRB_W-1:0] lanes_from_shift;

  always_comb begin
    for (int i = 0; i < IN_BYTES; i++) begin
      core_mask[i] = core_row && (REM_W'(i) >= start_rem) && (REM_W'(i) < end_rem);
    end
  end

  assign mask_wide = {{AXI_STRB_W{1'b0}}, {(AXI_STRB_W - IN_BYTES) {1'b0}}, core_mask} << shift;
  assign rot_mask = mask_wide[AXI_STRB_W-1:0] | mask_wide[2*AXI_STRB_W-1:AXI_STRB_W];
  assign lanes_from_shift = {AXI_STRB_W{1'b1}} << shift;
  assign low_mask = rot_mask & lanes_from_shift;
  assign high_mask = rot_mask & ~lanes_from_shift;

  // NEXT BEAT DECODE
  // Whether the next beat fills low or high lanes, and whether it holds the row's last core
  // byte, is found for each way the position can move and selected last, which keeps the
  // state decode off the arithmetic. A byte i of the beat goes to lane i + shift, and to the
  // following output beat when that passes the last lane.
  localparam int unsigned IN_BYTE_W = $clog2(IN_BYTES);
  localparam int unsigned LANE_SUM_W = LANE_W + 2;

  // Clamps a byte position of the row to the beat, 0 to IN_BYTES
  function automatic logic [LANE_SUM_W-1:0] clamp_byte(logic signed [REM_W-1:0] position);
    if (position[REM_W-1]) begin
      return '0;
    end else if (position[REM_W-2:IN_BYTE_W] != '0) begin
      return LANE_SUM_W'(IN_BYTES);
    end else begin
      return LANE_SUM_W'(position[IN_BYTE_W-1:0]);
    end
  endfunction

  function automatic logic [2:0] beat_decode(logic row_in_core, logic signed [REM_W-1:0] first,
                                             logic signed [REM_W-1:0] last,
                                             logic [LANE_W-1:0] lane_shift);
    logic [LANE_SUM_W-1:0] first_byte;
    logic [LANE_SUM_W-1:0] end_byte;  // one past the last core byte
    logic any;
    logic ends_here;
    first_byte = clamp_byte(first);
    end_byte = clamp_byte(last);
    any = row_in_core && (first_byte < end_byte);
    ends_here = row_in_core && !last[REM_W-1] && (last[REM_W-2:IN_BYTE_W+1] == '0) &&
        (last[IN_BYTE_W] ? (last[IN_BYTE_W-1:0] == '0) : (last[IN_BYTE_W-1:0] != '0));
    return {
      ends_here,
      any && ((end_byte + LANE_SUM_W'(lane_shift)) > LANE_SUM_W'(AXI_STRB_W)),
      any && ((first_byte + LANE_SUM_W'(lane_shift)) < LANE_SUM_W'(AXI_STRB_W))
    };
  endfunction

  logic [2:0] used_at_load;
  logic [2:0] used_at_row_end;
  logic [2:0] used_in_row;
  logic [2:0] used_next;

  assign used_at_load = beat_decode(
      (geom.core_row_start == '0) && (geom.core_row_end != '0),
      REM_W'(geom.core_start),
      REM_W'(geom.core_end),
      geom.row_origin[LANE_W-1:0]
  );
  assign used_at_row_end = beat_decode(
      (row_next >= geom.core_row_start) && (row_next < geom.core_row_end),
      REM_W'(geom.core_start),
      REM_W'(geom.core_end),
      core_row ? row_addr_next[LANE_W-1:0] : row_addr[LANE_W-1:0]
  );
  assign used_in_row = beat_decode(
      core_row, start_rem - REM_W'(IN_BYTES), end_rem - REM_W'(IN_BYTES), shift + LANE_W'(IN_BYTES)
  );
  assign used_next = position_load ? used_at_load : (row_last_beat ? used_at_row_end : used_in_row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_beat <= 1'b0;
      core_last_beat <= 1'b0;
      low_any <= 1'b0;
      high_any <= 1'b0;
    end else if (position_load || position_step) begin
      {core_last_beat, high_any, low_any} <= used_next;
      core_beat <= used_next[1] || used_next[0];
    end
  end

  // GEOMETRY
  always_ff @(posedge clk) begin
    if (geom_load) begin
      geom <= geom_in;
    end
  end

  // NEXT ROW ADDRESS
  // The next core row's address is held as low bits, high bits and the carry out of the
  // last step into the high bits, which is added at the following step. This keeps the
  // increment of the high bits behind a flop. The second row's address is summed when the
  // geometry is loaded, because a sum in PORT_CHECK would put the state decode in front of
  // the adder.
  logic [STRIDE_W-1:0] next_low;
  logic [STEP_HIGH_W-1:0] next_high;
  logic next_carry;
  logic [STRIDE_W-1:0] first_low;
  logic [STEP_HIGH_W-1:0] first_high;
  logic first_carry;
  logic [STRIDE_W:0] following_low;

  always_ff @(posedge clk) begin
    if (geom_load) begin
      {first_carry, first_low} <= add_stride(geom_in.row_origin[STRIDE_W-1:0], geom_in.stride);
      first_high <= geom_in.row_origin[AXI_ADDR_W-1:STRIDE_W];
    end
  end

  assign row_addr_next = {next_high + STEP_HIGH_W'(next_carry), next_low};
  assign following_low = add_stride(next_low, geom.stride);

  always_ff @(posedge clk) begin
    if (position_load) begin
      next_low   <= first_low;
      next_high  <= first_high;
      next_carry <= first_carry;
    end else if (position_step && row_last_beat && core_row) begin
      {next_carry, next_low} <= following_low;
      next_high <= row_addr_next[AXI_ADDR_W-1:STRIDE_W];
    end
  end

  logic [AXI_ADDR_W-IN_BYTE_W-1:0] beat_step;  // beat_addr plus one input beat, in input beats

  assign beat_step = (AXI_ADDR_W - IN_BYTE_W)'(add_one(beat_addr >> IN_BYTE_W));

  // The position's decode bits are reset, its counts and addresses are loaded in PORT_CHECK
  // before any use. Leaving the reset off the wide registers keeps it out of their enables.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_row <= 1'b0;
      row_last_beat <= 1'b0;
      last_row <= 1'b0;
    end else if (position_load || position_step) begin
      core_row <= core_row_next;
      row_last_beat <= row_last_next;
      last_row <= last_row_next;
    end
  end

  always_ff @(posedge clk) begin
    if (position_load) begin
      shift <= shift_next;
      row <= '0;
      beat <= '0;
      start_rem <= start_rem_next;
      end_rem <= end_rem_next;
      row_addr <= geom.row_origin;
      beat_addr <= geom.row_origin;
    end else if (position_step) begin
      shift <= shift_next;
      start_rem <= start_rem_next;
      end_rem <= end_rem_next;
      if (row_last_beat) begin
        row  <= row_next;
        beat <= '0;
        if (core_row) begin
          row_addr  <= row_addr_next;
          beat_addr <= row_addr_next;
        end else begin
          beat_addr <= row_addr;
        end
      end else begin
        beat <= beat_next;
        beat_addr <= {beat_step, beat_addr[IN_BYTE_W-1:0]};
      end
    end
  end

endmodule
