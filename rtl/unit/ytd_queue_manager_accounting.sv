// Cell reservation per class, answered in the next cycle, with cell frees counted a few cycles late.
module ytd_queue_manager_accounting
  import ytd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input class_cfg_t [NUM_CLASSES-1:0] class_cfg,

    // ADMISSION
    input  logic          req_valid,
    input  class_t        req_class,
    input  tile_cells_t   req_cells,
    output logic          resp_valid,
    output admit_status_e resp_status,

    // WHOLE RELEASES
    input logic        release_valid,
    input class_t      release_class,
    input tile_cells_t release_cells,
    input logic        abort_valid,
    input class_t      abort_class,
    input tile_cells_t abort_cells,

    // SINGLE CELL FREES
    input logic   [NUM_QUARTERS-1:0] free_valid,
    input class_t [NUM_QUARTERS-1:0] free_class,

    output logic [NUM_CLASSES-1:0][CELL_COUNT_W-1:0] used
);

  // Signed sums carry two spare bits so an underflow shows as a negative value
  localparam int unsigned SUM_W = CELL_COUNT_W + 2;

  localparam int unsigned TAKE_AGES = 2;  // cycles the other classes' share lags the requests

  typedef logic signed [SUM_W-1:0] sum_t;

  // PREFIX ADDER
  // Synthesis builds a ripple-carry adder for these sums, which does not fit the cycle behind a
  // late release or in front of the admission compares, so the rooms and counts use this one.
  function automatic sum_t fast_add(sum_t a, sum_t b, logic carry_in);
    logic [SUM_W-1:0] half_sum;
    logic [SUM_W-1:0] carry_generate;
    logic [SUM_W-1:0] carry_propagate;

    half_sum = a ^ b;
    carry_generate = a & b;
    carry_propagate = half_sum;
    carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry_in);
    for (int distance = 1; distance < SUM_W; distance = distance * 2) begin
      for (int bit_index = SUM_W - 1; bit_index >= distance; bit_index--) begin
        carry_generate[bit_index] = carry_generate[bit_index]
            | (carry_propagate[bit_index] & carry_generate[bit_index-distance]);
        carry_propagate[bit_index] = carry_propagate[bit_index]
            & carry_propagate[bit_index-distance];
      end
    end
    return half_sum ^ {carry_generate[SUM_W-2:0], carry_in};
  endfunction

  // CONFIGURATION
  // The class sizes are taken from a register copy, so a write reaches the rooms a cycle later.
  // The copy and the rooms reset to the reset values of the class registers, not to the port,
  // because the registers clear in the same edge and a single reset cycle would keep the old sizes.
  class_cfg_t [NUM_CLASSES-1:0] cfg_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_held <= {NUM_CLASSES{CLASS_CFG_RESET}};
    end else begin
      cfg_held <= class_cfg;
    end
  end

  // CARRY-SAVE STEP
  // Three terms become a sum and a carry word, so that a sum of many terms needs one carry chain.
  function automatic sum_t save_sum(sum_t a, sum_t b, sum_t c);
    return a ^ b ^ c;
  endfunction

  function automatic sum_t save_carry(sum_t a, sum_t b, sum_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // FREES AND ABORT RELEASES
  logic abort_held;
  class_t abort_class_held;
  tile_cells_t abort_cells_held;
  logic [NUM_QUARTERS-1:0] free_held;
  class_t [NUM_QUARTERS-1:0] free_class_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_held <= 1'b0;
      abort_class_held <= '0;
      abort_cells_held <= '0;
      free_held <= '0;
      free_class_held <= '0;
    end else begin
      abort_held <= abort_valid;
      abort_class_held <= abort_class;
      abort_cells_held <= abort_cells;
      free_held <= free_valid;
      free_class_held <= free_class;
    end
  end

  // WHOLE RELEASES
  // A release is registered before it reaches the used count, because it arrives late from the
  // tracker's admission stage. Until then the rooms and the shared part add it back, so every
  // answer is the one that a count holding the release would give.
  logic release_held;
  class_t release_class_held;
  tile_cells_t release_cells_held;
  sum_t [NUM_CLASSES-1:0] released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_held <= 1'b0;
      release_class_held <= '0;
      release_cells_held <= '0;
    end else begin
      release_held <= release_valid;
      release_class_held <= release_class;
      release_cells_held <= release_cells;
    end
  end

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      released[class_index] = '0;
      if (release_held && (release_class_held == class_t'(class_index))) begin
        released[class_index] = sum_t'(release_cells_held);
      end
    end
  end

  // DECREMENT PER CLASS
  // The frees, the abort releases and the held whole release, all taken off the used count in
  // the next cycle
  sum_t [NUM_CLASSES-1:0] decrement;
  sum_t [NUM_CLASSES-1:0] decrement_next;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      sum_t freed;

      freed = '0;
      if (abort_held && (abort_class_held == class_t'(class_index))) begin
        freed += sum_t'(abort_cells_held);
      end
      for (int quarter = 0; quarter < NUM_QUARTERS; quarter++) begin
        if (free_held[quarter] && (free_class_held[quarter] == class_t'(class_index))) begin
          freed += sum_t'(1);
        end
      end
      decrement_next[class_index] = freed;
      if (release_valid && (release_class == class_t'(class_index))) begin
        decrement_next[class_index] = freed + sum_t'(release_cells);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decrement <= '0;
    end else begin
      decrement <= decrement_next;
    end
  end

  // SHARED PART, two cycles behind
  // The other classes' share is taken from registers two cycles old. Admissions of the
  // last two cycles are added back as takes, so back-to-back requests see each other,
  // and frees show up late, which only refuses more.
  sum_t shared_total;
  sum_t shared_total_next;
  sum_t [NUM_CLASSES-1:0] over_late;
  sum_t [NUM_CLASSES-1:0] over_late_next;
  sum_t [NUM_CLASSES-1:0] others_late;  // other classes' share minus the shared size
  sum_t [NUM_CLASSES-1:0] others_late_next;

  always_comb begin
    shared_total_next = sum_t'(NUM_CELLS);
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      shared_total_next -= sum_t'(cfg_held[class_index].reserve);
      over_late_next[class_index] = fast_add(
          save_sum(sum_t'(used[class_index]), ~released[class_index],
                   ~sum_t'(cfg_held[class_index].reserve)),
          save_carry(sum_t'(used[class_index]), ~released[class_index],
                     ~sum_t'(cfg_held[class_index].reserve)) | sum_t'(1), 1'b1);
      if (over_late_next[class_index] < 0) begin
        over_late_next[class_index] = '0;
      end
      others_late_next[class_index] = -shared_total;
      for (int other = 0; other < NUM_CLASSES; other++) begin
        if (other != class_index) begin
          others_late_next[class_index] += over_late[other];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      // Reset to what classes that hold no cell give, so the shared part is open from the
      // first cycle
      shared_total <= sum_t'(NUM_CELLS);
      over_late <= '0;
      others_late <= '{default: -sum_t'(NUM_CELLS)};
    end else begin
      shared_total <= shared_total_next;
      over_late <= over_late_next;
      others_late <= others_late_next;
    end
  end

  // RECENT TAKES FROM THE SHARED PART
  logic take_valid[TAKE_AGES];
  class_t take_class[TAKE_AGES];
  sum_t take_cells[TAKE_AGES];

  // ROOM PER CLASS
  // The request arrives late in its cycle, so the rule is checked as compares of it against
  // rooms, the largest request that passes each part. The reserve and limit rooms are registers
  // that already hold the previous cycle's admission and release. The shared room is registered
  // one admission behind, and the previous cycle's admission is taken off at the check.
  sum_t [NUM_CLASSES-1:0] shared_behind;  // reserve - used - others_late and the takes before it
  sum_t [NUM_CLASSES-1:0] last_shared;  // the last admission's share, per class
  sum_t [NUM_CLASSES-1:0] reserve_room;
  sum_t [NUM_CLASSES-1:0] limit_room;
  sum_t [NUM_CLASSES-1:0] shared_room;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      shared_room[class_index] = shared_behind[class_index] - last_shared[class_index];
    end
  end

  // ADMISSION RULE
  // The request is compared against the rooms of every class, and its class then picks the
  // outcome, because the class arrives as late as the cell count.
  sum_t request;
  sum_t take;
  logic [NUM_CLASSES-1:0] fits_reserve;
  logic [NUM_CLASSES-1:0] fits_limit;
  logic [NUM_CLASSES-1:0] fits_shared;
  logic [NUM_CLASSES-1:0] admit_class;
  sum_t [NUM_CLASSES-1:0] class_take;
  logic within_reserve;
  logic within_limit;
  logic within_shared;
  logic admit;
  admit_status_e status;

  assign request = sum_t'(req_cells);

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      fits_reserve[class_index] = request <= reserve_room[class_index];
      fits_limit[class_index] = request <= limit_room[class_index];
      fits_shared[class_index] = request <= shared_room[class_index];
      admit_class[class_index] = req_valid && (req_class == class_t'(class_index))
          && (fits_reserve[class_index] || (fits_limit[class_index] && fits_shared[class_index]));

      if (fits_reserve[class_index]) begin
        class_take[class_index] = '0;
      end else if (reserve_room[class_index] < 0) begin
        class_take[class_index] = request;
      end else begin
        class_take[class_index] = fast_add(request, ~reserve_room[class_index], 1'b1);
      end
    end

    within_reserve = fits_reserve[req_class];
    within_limit = fits_limit[req_class];
    within_shared = fits_shared[req_class];
    take = class_take[req_class];
    admit = admit_class != '0;

    if (within_reserve || (within_limit && within_shared)) begin
      status = ADMIT_OK;
    end else if (!within_limit) begin
      status = ADMIT_CLASS_LIMIT;
    end else begin
      status = ADMIT_NO_ROOM;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid  <= 1'b0;
      resp_status <= ADMIT_OK;
      take_valid  <= '{default: 1'b0};
      take_class  <= '{default: '0};
      take_cells  <= '{default: '0};
      last_shared <= '0;
    end else begin
      resp_valid <= req_valid;
      resp_status <= status;
      take_valid[0] <= admit;
      take_class[0] <= req_class;
      take_cells[0] <= take;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        last_shared[class_index] <= !admit ? '0
            : (req_class == class_t'(class_index)) ? request : take;
      end
      for (int age = 1; age < TAKE_AGES; age++) begin
        take_valid[age] <= take_valid[age-1];
        take_class[age] <= take_class[age-1];
        take_cells[age] <= take_cells[age-1];
      end
    end
  end

  // RESERVE AND LIMIT ROOMS
  // Registered, so that no carry chain lies between the held release and the request compare.
  // Each room is the class size less the count after this cycle's frees, releases and
  // admission, summed in carry-save steps. The last add is split in halves: the lower half is
  // registered with its carry, the upper half for both carries, and the carry picks one at the
  // compare, because a carry chain of the full width does not fit behind the late release and
  // request. The size is read from the port, so a write reaches the rooms one cycle later, as it
  // would through the register copy.
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  typedef struct packed {
    logic [HIGH_W-1:0] high_plus;  // upper half with the carry of the lower one
    logic [HIGH_W-1:0] high;
    logic              carry;
    logic [LOW_W-1:0]  low;
  } split_t;

  function automatic split_t split_add(sum_t a, sum_t b);
    split_t result;
    logic [LOW_W:0] low_sum;

    low_sum = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
    result.low = low_sum[LOW_W-1:0];
    result.carry = low_sum[LOW_W];
    result.high = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W];
    result.high_plus = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W] + 1'b1;
    return result;
  endfunction

  function automatic sum_t split_join(split_t value);
    return {value.carry ? value.high_plus : value.high, value.low};
  endfunction

  logic [NUM_CLASSES-1:0][1:0][CELL_COUNT_W-1:0] class_size;  // reserve and limit

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      class_size[class_index][0] = class_cfg[class_index].reserve;
      class_size[class_index][1] = class_cfg[class_index].limit;
    end
  end

  split_t [NUM_CLASSES-1:0][1:0] room_kept;
  split_t [NUM_CLASSES-1:0][1:0] room_grown;
  split_t [NUM_CLASSES-1:0][1:0] kept_held;
  split_t [NUM_CLASSES-1:0][1:0] grown_held;
  // The admission is kept in a register for each part, so that one flop does not drive the 48
  // room selects of its class.
  (* keep *) logic [NUM_CLASSES-1:0][1:0] grown_pick;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      sum_t releasing;

      releasing = '0;
      if (release_valid && (release_class == class_t'(class_index))) begin
        releasing = sum_t'(release_cells);
      end
      for (int part = 0; part < 2; part++) begin
        sum_t first_sum;
        sum_t first_carry;
        sum_t kept_sum;
        sum_t kept_carry;
        sum_t grown_sum;
        sum_t grown_carry;

        // size - used + decrement + release, and less the request when admitted
        first_sum = save_sum(sum_t'(class_size[class_index][part]), ~sum_t'(used[class_index]),
                             decrement[class_index]);
        first_carry = save_carry(sum_t'(class_size[class_index][part]),
                                 ~sum_t'(used[class_index]), decrement[class_index]) | sum_t'(1);
        kept_sum = save_sum(first_sum, first_carry, releasing);
        kept_carry = save_carry(first_sum, first_carry, releasing);
        room_kept[class_index][part] = split_add(kept_sum, kept_carry);
        grown_sum = save_sum(kept_sum, kept_carry, ~request);
        grown_carry = save_carry(kept_sum, kept_carry, ~request) | sum_t'(1);
        room_grown[class_index][part] = split_add(grown_sum, grown_carry);
      end
    end
  end

  // Both outcomes are registered, and the admission is registered to pick one, so that it
  // drives no wide pick in its own cycle.
  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int part = 0; part < 2; part++) begin
        if (!rst_n) begin
          kept_held[class_index][part] <= split_add(
              part == 0 ? sum_t'(CLASS_CFG_RESET.reserve) : sum_t'(CLASS_CFG_RESET.limit), '0);
        end else begin
          kept_held[class_index][part] <= room_kept[class_index][part];
        end
        grown_held[class_index][part] <= room_grown[class_index][part];
      end
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (!rst_n) begin
        grown_pick[class_index] <= '0;
      end else begin
        grown_pick[class_index] <= {2{admit_class[class_index]}};
      end
    end
  end

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_room
    assign reserve_room[class_index] = split_join(grown_pick[class_index][0]
        ? grown_held[class_index][0] : kept_held[class_index][0]);
    assign limit_room[class_index] = split_join(grown_pick[class_index][1]
        ? grown_held[class_index][1] : kept_held[class_index][1]);
  end

  // USED CELLS
  // Both outcomes of the admission are summed in parallel and picked by it. The decrement is
  // taken off ahead of the request, so only one carry chain follows it.
  sum_t [NUM_CLASSES-1:0] used_kept;
  sum_t [NUM_CLASSES-1:0] used_grown;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      used_kept[class_index] = fast_add(sum_t'(used[class_index]), ~decrement[class_index], 1'b1);
      used_grown[class_index] = fast_add(used_kept[class_index], sum_t'(req_cells), 1'b0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (admit_class[class_index]) begin
          used[class_index] <= used_grown[class_index][CELL_COUNT_W-1:0];
        end else begin
          used[class_index] <= used_kept[class_index][CELL_COUNT_W-1:0];
        end
      end
    end
  end

  // SHARED ROOM ONE ADMISSION BEHIND
  // others_late lags the used counts by two cycles. The two registered takes and this cycle's
  // admission, taken off at the next check, cover what it misses. A whole release reaches this
  // room one cycle after it reaches the rooms of its class.
  // The room is reserve - used + decrement - others_late - both takes, six terms and the four
  // ones of the negations, summed in carry-save steps ahead of one carry chain.
  sum_t [NUM_CLASSES-1:0][TAKE_AGES-1:0] take_other;
  sum_t [NUM_CLASSES-1:0] shared_behind_next;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      sum_t own_sum;
      sum_t own_carry;
      sum_t taken_sum;
      sum_t taken_carry;
      sum_t mid_sum;
      sum_t mid_carry;
      sum_t low_sum;
      sum_t low_carry;
      sum_t last_sum;
      sum_t last_carry;

      for (int age = 0; age < TAKE_AGES; age++) begin
        take_other[class_index][age] = '0;
        if (take_valid[age] && (take_class[age] != class_t'(class_index))) begin
          take_other[class_index][age] = take_cells[age];
        end
      end
      own_sum = save_sum(sum_t'(cfg_held[class_index].reserve), ~sum_t'(used[class_index]),
                         decrement[class_index]);
      own_carry = save_carry(sum_t'(cfg_held[class_index].reserve), ~sum_t'(used[class_index]),
                             decrement[class_index]);
      taken_sum = save_sum(~others_late[class_index], ~take_other[class_index][0],
                           ~take_other[class_index][1]);
      taken_carry = save_carry(~others_late[class_index], ~take_other[class_index][0],
                               ~take_other[class_index][1]);
      mid_sum = save_sum(own_sum, own_carry, taken_sum);
      mid_carry = save_carry(own_sum, own_carry, taken_sum);
      low_sum = save_sum(mid_sum, mid_carry, taken_carry);
      low_carry = save_carry(mid_sum, mid_carry, taken_carry);
      last_sum = save_sum(low_sum, low_carry, sum_t'(4));
      last_carry = save_carry(low_sum, low_carry, sum_t'(4));
      shared_behind_next[class_index] = fast_add(last_sum, last_carry, 1'b0);
    end
  end

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (!rst_n) begin
        shared_behind[class_index] <= sum_t'(CLASS_CFG_RESET.reserve) + sum_t'(NUM_CELLS);
      end else begin
        shared_behind[class_index] <= shared_behind_next[class_index];
      end
    end
  end

endmodule
