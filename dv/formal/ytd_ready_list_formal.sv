// Ready lists under a tracker that grants a free tag, enqueues it once after its grant, and
// reuses a dequeued tag only after REUSE_GAP cycles.
module ytd_ready_list_formal
  import ytd_pkg::*;
#(
    parameter int unsigned REUSE_GAP = 0
) (
    input logic clk,
    input logic rst_n,

    input logic    grant_valid,
    input tag_t    grant_tag,
    input stream_t grant_stream,
    input time_t   grant_deadline,
    input logic    enq_valid,
    input tag_t    enq_tag,
    input cell_t   enq_head_cell,
    input logic    deq_valid,
    input stream_t deq_stream
);

  head_t [NUM_STREAMS-1:0] head;
  logic [NUM_STREAMS-1:0] queued;
  logic [NUM_STREAMS-1:0][TAG_COUNT_W-1:0] count;

  ytd_queue_manager_ready_lists u_ready_lists (
      .clk                (clk),
      .rst_n              (rst_n),
      .grant_valid        (grant_valid),
      .grant_tag          (grant_tag),
      .grant_stream       (grant_stream),
      .grant_cells        ('0),
      .grant_model        ('0),
      .grant_class        ('0),
      .grant_frame_seq    ('0),
      .grant_deadline     (grant_deadline),
      .grant_late_time    ('0),
      .grant_admit_time   ('0),
      .enq_valid          (enq_valid),
      .enq_tag            (enq_tag),
      .enq_head_cell      (enq_head_cell),
      .deq_valid          (deq_valid),
      .deq_stream         (deq_stream),
      .head               (head),
      .queued             (queued),
      .count              (count)
  );

  // RESET
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (first == !rst_n);
  end

  // TAG LIFE
  typedef enum logic [1:0] {
    LIFE_FREE,
    LIFE_GRANTED,
    LIFE_QUEUED
  } life_e;

  localparam int unsigned GAP_W = $clog2(REUSE_GAP + 2);

  life_e [NUM_TAGS-1:0] life;
  logic [NUM_TAGS-1:0][GAP_W-1:0] rest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      life <= '{default: LIFE_FREE};
      rest <= '0;
    end else begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (rest[tag] != '0) begin
          rest[tag] <= rest[tag] - 1'b1;
        end
      end
      if (grant_valid) begin
        life[grant_tag] <= LIFE_GRANTED;
      end
      if (enq_valid) begin
        life[enq_tag] <= LIFE_QUEUED;
      end
      if (deq_valid) begin
        life[head[deq_stream].tag] <= LIFE_FREE;
        rest[head[deq_stream].tag] <= GAP_W'(REUSE_GAP);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!grant_valid || (life[grant_tag] == LIFE_FREE && rest[grant_tag] == '0));
      assume (!enq_valid || life[enq_tag] == LIFE_GRANTED);
      assume (!deq_valid || head[deq_stream].valid);
      assume (!(deq_valid && grant_valid && head[deq_stream].tag == grant_tag));
    end
  end

endmodule
