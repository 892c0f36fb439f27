// Scheduler class pick by deficit round robin, with the class quanta, charge terms and deficits.
module ytd_scheduler_class_pick
  import ytd_pkg::*;
#(
    parameter int unsigned DEFICIT_W = WEIGHT_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] weight,  // on the configuration bus
    input head_t [NUM_STREAMS-1:0] head,
    input logic [NUM_STREAMS-1:0] queued,

    input logic        [NUM_CLASSES-1:0] winner_valid,
    input tile_cells_t [NUM_CLASSES-1:0] winner_cells,
    input tile_cells_t [NUM_CLASSES-1:0] runner_cells,

    input logic                   check_valid,
    input logic                   dispatch,
    input logic [NUM_CLASSES-1:0] dispatch_class,
    input logic [NUM_CLASSES-1:0] use_second,      // runner-up taken in place of the winner

    output logic   [NUM_CLASSES-1:0] serve,  // one-hot of the class served
    output class_t                   served
);

  localparam int unsigned SURPLUS = 128;  // cells a positive deficit may hold above its quantum

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // CLASS QUANTA
  // The weights pass two registers. The charge terms of a decision are summed from the first in
  // the winner fetch and meet the deficits with the second, so both see the same weight.
  // The flags after the quantum are read by the next update, which adds the weight now in the first
  // register. They are formed from that next quantum, not from the one being added, because a
  // weight write would otherwise leave a flag stale for one decision.
  typedef logic signed [DEFICIT_W+1:0] wide_t;

  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] quantum_ahead;
  wide_t [NUM_CLASSES-1:0] ceiling_ahead;  // quantum + SURPLUS
  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] quantum;
  wide_t [NUM_CLASSES-1:0] quantum_less;  // quantum - 1
  wide_t [NUM_CLASSES-1:0] next_less;  // next quantum - 1
  wide_t [NUM_CLASSES-1:0] pair_less;  // quantum + next quantum - 1
  deficit_t [NUM_CLASSES-1:0] ceiling;
  logic [NUM_CLASSES-1:0] next_positive;  // next quantum above zero

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quantum_ahead <= '0;
      ceiling_ahead <= '0;
      quantum <= '0;
      quantum_less <= '1;
      next_less <= '1;
      pair_less <= '1;
      ceiling <= '0;
      next_positive <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        quantum_ahead[class_index] <= weight[class_index];
        ceiling_ahead[class_index] <= wide_t'(weight[class_index]) + wide_t'(SURPLUS);
        quantum[class_index] <= quantum_ahead[class_index];
        quantum_less[class_index] <= wide_t'(quantum_ahead[class_index]) - wide_t'(1);
        next_less[class_index] <= wide_t'(weight[class_index]) - wide_t'(1);
        pair_less[class_index] <= wide_t'(quantum_ahead[class_index])
            + wide_t'(weight[class_index]) - wide_t'(1);
        ceiling[class_index] <= deficit_t'(ceiling_ahead[class_index]);
        next_positive[class_index] <= weight[class_index] != '0;
      end
    end
  end

  // CHARGE TERMS
  // Everything a dispatch adds to a deficit besides the deficit itself is summed here in the winner
  // fetch cycle, from the cells carried through the tree, so each sum in the deficit update has
  // two terms. A term less one gives the sign of "above zero" without a zero detect. The cells
  // match the head file whenever the candidate is still current, which is the only case in which
  // they are used.
  typedef struct packed {
    wide_t cells;
    wide_t quantum_net;  // quantum - cells
    wide_t quantum_net_less;  // quantum - cells - 1
    wide_t next_net_less;  // next quantum - cells - 1
    wide_t pair_net_less;  // quantum + next quantum - cells - 1
    wide_t ceiling_net;  // ceiling - cells
    logic ceiling_net_positive;  // ceiling - cells > 0
    logic ceiling_grown_net_positive;  // ceiling + next quantum - cells > 0
  } charge_t;

  localparam int unsigned SPLIT_W = (DEFICIT_W + 2) / 2;

  // Carry-select sum, so each deficit sum holds a chain of half the width. Plain sums left the
  // unit 10.9 ps to spare.
  function automatic wide_t add_split(input wide_t left, input wide_t right, input logic carry);
    logic [SPLIT_W:0] low;
    logic [DEFICIT_W+1-SPLIT_W:0] high;
    logic [DEFICIT_W+1-SPLIT_W:0] high_carried;
    low = {1'b0, left[SPLIT_W-1:0]} + {1'b0, right[SPLIT_W-1:0]} + (SPLIT_W + 1)'(carry);
    high = left[DEFICIT_W+1:SPLIT_W] + right[DEFICIT_W+1:SPLIT_W];
    high_carried = left[DEFICIT_W+1:SPLIT_W] + right[DEFICIT_W+1:SPLIT_W] + 1'b1;
    add_split = {low[SPLIT_W] ? high_carried : high, low[SPLIT_W-1:0]};
  endfunction

  function automatic logic negative(input wide_t left, input wide_t right);
    negative = add_split(left, right, 1'b0) [DEFICIT_W+1];
  endfunction

  // The next quantum is the weight on the configuration bus in this cycle, so the terms with it
  // add three operands. Their sum and carry rows are formed first to keep one carry chain, because
  // plain three-operand sums left the unit 10.2 ps to spare.
  function automatic wide_t add_three(input wide_t first, input wide_t second, input wide_t third);
    wide_t sum_row;
    wide_t carry_row;
    sum_row   = first ^ second ^ third;
    carry_row = ((first & second) | (first & third) | (second & third)) << 1;
    add_three = add_split(sum_row, carry_row, 1'b0);
  endfunction

  function automatic charge_t charge(input tile_cells_t tile_cells, input wide_t quantity,
                                     input wide_t next_quantity, input wide_t limit);
    wide_t cells;
    wide_t inverse;  // -cells - 1
    cells = wide_t'({1'b0, tile_cells});
    inverse = ~cells;
    charge = '{
        cells: cells,
        quantum_net: add_split(quantity, inverse, 1'b1),
        quantum_net_less: add_split(quantity, inverse, 1'b0),
        next_net_less: add_split(next_quantity, inverse, 1'b0),
        pair_net_less: add_three(quantity, next_quantity, inverse),
        ceiling_net: add_split(limit, inverse, 1'b1),
        ceiling_net_positive: !negative(limit, inverse),
        ceiling_grown_net_positive: !add_three(limit, next_quantity, inverse) [DEFICIT_W+1]
    };
  endfunction

  charge_t [NUM_CLASSES-1:0][1:0] class_charge;  // by candidate, winner first
  logic [NUM_CLASSES-1:0] class_winner;

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      class_charge[class_index][0] <= charge(
          winner_cells[class_index],
          wide_t'(quantum_ahead[class_index]),
          wide_t'(weight[class_index]),
          ceiling_ahead[class_index]
      );
      class_charge[class_index][1] <= charge(
          runner_cells[class_index],
          wide_t'(quantum_ahead[class_index]),
          wide_t'(weight[class_index]),
          ceiling_ahead[class_index]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_winner <= '0;
    end else begin
      class_winner <= winner_valid;
    end
  end

  // QUEUED CLASSES
  // A stream keeps the class of its last head through a refill, so a backlogged class is not
  // seen as idle for the cycles in which its head is reloaded.
  class_t [NUM_STREAMS-1:0] stream_class;
  logic   [NUM_CLASSES-1:0] queued_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_class <= '0;
      queued_class <= '0;
    end else begin
      queued_class <= '0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (head[stream].valid) begin
          stream_class[stream] <= head[stream].tile_class;
        end
        if (queued[stream]) begin
          queued_class[head[stream].valid?head[stream].tile_class : stream_class[stream]] <= 1'b1;
        end
      end
    end
  end

  // CLASS PICK
  // The deficit carries its two sign flags as state, so the round robin reads flops only and the
  // adders run beside it on the way to the next value.
  typedef struct packed {
    deficit_t value;
    logic positive;
    logic grown_positive;  // positive once the quantum is added
  } balance_t;

  deficit_t [NUM_CLASSES-1:0] deficit;
  (* keep *) deficit_t [NUM_CLASSES-1:0] deficit_copy;  // for the sign sums only
  logic [NUM_CLASSES-1:0] positive;
  logic [NUM_CLASSES-1:0] grown_positive;
  class_t last_class;
  logic [NUM_CLASSES-1:0] found;
  logic [NUM_CLASSES-1:0] backlog;
  balance_t [NUM_CLASSES-1:0] cleared;
  balance_t [NUM_CLASSES-1:0] keep;
  balance_t [NUM_CLASSES-1:0][1:0] keep_charged;  // by candidate, winner first
  balance_t [NUM_CLASSES-1:0] grown;
  balance_t [NUM_CLASSES-1:0][1:0] grown_charged;
  logic [NUM_CLASSES-1:0] candidates;
  logic [NUM_CLASSES-1:0] grow;
  logic adding;
  logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] passed;  // by class, the classes ahead of it in the turn

  // A class whose winner and runner-up were both taken by earlier commits still counts as having an
  // eligible head, so the stale pair costs the turn and does not trigger the quantum additions.
  assign found   = check_valid ? class_winner : '0;
  assign backlog = queued_class | found;

  // Candidate sums
  // Each sum is kept whole, so that synthesis does not fold the choice between the winner and the
  // runner-up into the operands of one adder, which would put the late candidate checks ahead of
  // the carry chain (the unit missed the clock by 70.5 ps without the keeps). The sums that give
  // only a sign read a copy of the deficits, which keeps the load on the deficit flops to the sums
  // of the next value (9.9 ps missed without the copy).
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] charged_sum;  // deficit - cells
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] charged_less_sum;  // deficit - cells - 1
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] added_charged_sum;  // deficit + quantum - cells
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] added_charged_less_sum;
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] next_charged_less_sum;  // deficit + next quantum - cells - 1
  (* keep *) wide_t [NUM_CLASSES-1:0][1:0] pair_charged_less_sum;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_sums
    for (genvar pick = 0; pick < 2; pick++) begin : g_pick
      wide_t current;
      wide_t current_copy;
      wide_t cells_inverse;  // -cells - 1

      assign current = wide_t'(deficit[class_index]);
      assign current_copy = wide_t'(deficit_copy[class_index]);
      assign cells_inverse = ~class_charge[class_index][pick].cells;
      assign charged_sum[class_index][pick] = add_split(current, cells_inverse, 1'b1);
      assign charged_less_sum[class_index][pick] = add_split(current_copy, cells_inverse, 1'b0);
      assign added_charged_sum[class_index][pick] = add_split(
          current, class_charge[class_index][pick].quantum_net, 1'b0
      );
      assign added_charged_less_sum[class_index][pick] = add_split(
          current_copy, class_charge[class_index][pick].quantum_net_less, 1'b0
      );
      assign next_charged_less_sum[class_index][pick] = add_split(
          current_copy, class_charge[class_index][pick].next_net_less, 1'b0
      );
      assign pair_charged_less_sum[class_index][pick] = add_split(
          current_copy, class_charge[class_index][pick].pair_net_less, 1'b0
      );
    end
  end

  // Next values
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      wide_t current;
      wide_t current_copy;
      wide_t limit;
      logic above_surplus;
      logic above_ceiling;
      logic current_positive;
      logic added_positive;  // current + quantum > 0
      logic next_added_positive;  // current + next quantum > 0
      balance_t bound;

      current = wide_t'(deficit[class_index]);
      current_copy = wide_t'(deficit_copy[class_index]);
      limit = wide_t'(ceiling[class_index]);
      above_surplus = current > wide_t'(SURPLUS);
      above_ceiling = add_split(limit, ~current, 1'b1) < 0;
      current_positive = current_copy > 0;
      added_positive = !negative(current_copy, quantum_less[class_index]);
      next_added_positive = !negative(current_copy, next_less[class_index]);
      bound = '{value: limit[DEFICIT_W-1:0], positive: 1'b1, grown_positive: 1'b1};

      cleared[class_index] = positive[class_index] ?
      '{value: '0, positive: 1'b0, grown_positive: next_positive[class_index]}
      :
      '{value: deficit[class_index], positive: 1'b0, grown_positive: next_added_positive};
      keep[class_index] = above_ceiling ? bound : '{
          value: deficit[class_index],
          positive: current_positive,
          grown_positive: next_added_positive
      };
      grown[class_index] = above_surplus ? bound : '{
          value: deficit_t'(add_split(current, wide_t'(quantum[class_index]), 1'b0)),
          positive: added_positive,
          grown_positive: !negative(current_copy, pair_less[class_index])
      };
      for (int pick = 0; pick < 2; pick++) begin
        balance_t ceiling_charged;
        ceiling_charged = '{
            value: class_charge[class_index][pick].ceiling_net[DEFICIT_W-1:0],
            positive: class_charge[class_index][pick].ceiling_net_positive,
            grown_positive: class_charge[class_index][pick].ceiling_grown_net_positive
        };
        keep_charged[class_index][pick] = above_ceiling ? ceiling_charged : '{
            value: deficit_t'(charged_sum[class_index][pick]),
            positive: !charged_less_sum[class_index][pick][DEFICIT_W+1],
            grown_positive: !next_charged_less_sum[class_index][pick][DEFICIT_W+1]
        };
        grown_charged[class_index][pick] = above_surplus ? ceiling_charged : '{
            value: deficit_t'(added_charged_sum[class_index][pick]),
            positive: !added_charged_less_sum[class_index][pick][DEFICIT_W+1],
            grown_positive: !pair_charged_less_sum[class_index][pick][DEFICIT_W+1]
        };
      end
    end
  end

  // Round robin after the class served last
  // The classes ahead of each class in the turn come from last_class alone, so a class is served
  // by a mask test on the candidates, and the deficit update needs no encoded class number.
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int other = 0; other < NUM_CLASSES; other++) begin
        passed[class_index][other] = class_t'(other - 32'(last_class) - 1)
            < class_t'(class_index - 32'(last_class) - 1);
      end
    end
  end

  always_comb begin
    adding = check_valid && ((found & positive) == '0);
    grow = adding ? backlog : '0;
    candidates = adding ? (found & grown_positive) : (found & positive);

    served = '0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      serve[class_index] = candidates[class_index] && ((passed[class_index] & candidates) == '0);
      if (serve[class_index]) begin
        served = class_t'(class_index);
      end
    end
  end

  // DEFICITS
  // Every decision without an eligible class of positive deficit adds the quanta, also one that
  // finds no eligible head or then fails its re-validation. Small quanta would otherwise
  // recover only on the turns of the few accelerators that can take the class.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit <= '0;
      deficit_copy <= '0;
      positive <= '0;
      grown_positive <= '0;
      last_class <= class_t'(NUM_CLASSES - 1);
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        balance_t charged;
        balance_t idle;
        balance_t next;

        // A dispatched class is always backlogged, so the dispatch is the last select
        charged = grow[class_index] ? grown_charged[class_index][use_second[class_index]]
            : keep_charged[class_index][use_second[class_index]];
        if (!backlog[class_index]) begin
          idle = cleared[class_index];
        end else begin
          idle = grow[class_index] ? grown[class_index] : keep[class_index];
        end
        next = dispatch_class[class_index] ? charged : idle;
        deficit[class_index] <= next.value;
        deficit_copy[class_index] <= next.value;
        positive[class_index] <= next.positive;
        grown_positive[class_index] <= next.grown_positive;
      end
      if (dispatch) begin
        last_class <= served;
      end
    end
  end

endmodule
