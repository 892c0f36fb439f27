// Event counters summed over every source, with a registered read port.
module ytd_regs_counters
  import ytd_pkg::*;
#(
    localparam int unsigned COUNTER_INDEX_W = 9
) (
    input logic clk,
    input logic rst_n,

    input count_vec_t [NUM_EVENT_SOURCES-1:0] events,

    input  logic [COUNTER_INDEX_W-1:0] read_index,
    output logic [      COUNTER_W-1:0] read_data
);

  localparam int unsigned PART_SOURCES = 2;  // sources summed in the cycle after the port
  localparam int unsigned PARTS = (NUM_EVENT_SOURCES + PART_SOURCES - 1) / PART_SOURCES;
  localparam int unsigned PART_W = COUNT_STEP_W + $clog2(PART_SOURCES + 1);
  localparam int unsigned STEP_W = COUNT_STEP_W + $clog2(NUM_EVENT_SOURCES + 1);
  localparam int unsigned LOW_W = COUNTER_W / 2;
  localparam int unsigned HIGH_W = COUNTER_W - LOW_W;

  logic [NUM_COUNTERS-1:0][PARTS-1:0][PART_W-1:0] part_sum;
  logic [NUM_COUNTERS-1:0][STEP_W-1:0] step;
  logic [NUM_COUNTERS-1:0][LOW_W-1:0] count_low;
  logic [NUM_COUNTERS-1:0][HIGH_W-1:0] count_high;
  logic [NUM_COUNTERS-1:0] carry;  // owed to count_high
  logic [LOW_W-1:0] read_low;
  logic [HIGH_W-1:0] read_high;
  logic read_carry;

  // SUM OVER SOURCES
  // The events arrive late in the cycle from the other units, so only pairs of sources are added
  // before the first register and the parts are summed from flops.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_sum <= '0;
      step <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        automatic logic [STEP_W-1:0] total = '0;
        for (int part = 0; part < PARTS; part++) begin
          automatic logic [PART_W-1:0] sum = '0;
          for (
              int source = part * PART_SOURCES;
              source < (part + 1) * PART_SOURCES && source < NUM_EVENT_SOURCES;
              source++
          ) begin
            sum = sum + PART_W'(events[source][index]);
          end
          part_sum[index][part] <= sum;
          total = total + STEP_W'(part_sum[index][part]);
        end
        step[index] <= total;
      end
    end
  end

  if (STEP_W > LOW_W) begin : g_step_check
    $error("a step must fit the low half of a counter");
  end

  // COUNT
  // The add is split in two halves with the carry between them registered. The
  // count is the halves plus the carry owed, and the read adds the carry back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_low <= '0;
      count_high <= '0;
      carry <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        {carry[index], count_low[index]} <= (LOW_W + 1)'(count_low[index])
            + (LOW_W + 1)'(step[index]);
        count_high[index] <= count_high[index] + HIGH_W'(carry[index]);
      end
    end
  end

  // READ
  logic [LOW_W-1:0] select_low;
  logic [HIGH_W-1:0] select_high;
  logic select_carry;

  always_comb begin
    select_low   = '0;
    select_high  = '0;
    select_carry = 1'b0;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (read_index == COUNTER_INDEX_W'(index)) begin
        select_low   = count_low[index];
        select_high  = count_high[index];
        select_carry = carry[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_low   <= '0;
      read_high  <= '0;
      read_carry <= 1'b0;
    end else begin
      read_low   <= select_low;
      read_high  <= select_high;
      read_carry <= select_carry;
    end
  end

  assign read_data = {read_high + HIGH_W'(read_carry), read_low};

endmodule
