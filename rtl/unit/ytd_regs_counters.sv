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

  localparam int unsigned HALF_SOURCES = NUM_EVENT_SOURCES / 2;
  localparam int unsigned PART_W = COUNT_STEP_W + $clog2(HALF_SOURCES + 1);
  localparam int unsigned STEP_W = PART_W + 1;

  logic [NUM_COUNTERS-1:0][PART_W-1:0] low_sum;
  logic [NUM_COUNTERS-1:0][PART_W-1:0] high_sum;
  logic [NUM_COUNTERS-1:0][STEP_W-1:0] step;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count;

  // SUM OVER SOURCES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_sum <= '0;
      high_sum <= '0;
      step <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        automatic logic [PART_W-1:0] low = '0;
        automatic logic [PART_W-1:0] high = '0;
        for (int source = 0; source < HALF_SOURCES; source++) begin
          low = low + PART_W'(events[source][index]);
        end
        for (int source = HALF_SOURCES; source < NUM_EVENT_SOURCES; source++) begin
          high = high + PART_W'(events[source][index]);
        end
        low_sum[index] <= low;
        high_sum[index] <= high;
        step[index] <= STEP_W'(low_sum[index]) + STEP_W'(high_sum[index]);
      end
    end
  end

  // COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        count[index] <= count[index] + COUNTER_W'(step[index]);
      end
    end
  end

  // READ
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data <= '0;
    end else if (read_index < COUNTER_INDEX_W'(NUM_COUNTERS)) begin
      read_data <= count[read_index];
    end else begin
      read_data <= '0;
    end
  end

endmodule
