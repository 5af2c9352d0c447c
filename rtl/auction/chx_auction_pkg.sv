// Churu-XBAR auction definitions

package chx_auction_pkg;

  import chx_pkg::*;

  // Frame and iteration counting
  localparam int unsigned SLOT_CYCLES = 1 << PHASE_W;
  localparam int unsigned FRAME_W = CTX_W + PHASE_W;
  localparam int unsigned FRAME_CYCLES = 1 << FRAME_W;
  localparam int unsigned ITER_W = $clog2(NITER);

  // Inputs served by one copy of the stage 1 prices
  localparam int unsigned S1_COPY_ROWS = 4;

  // Context k starts in frame cycle k * START_STAGGER, one slot and one cycle after context k-1
  localparam int unsigned START_STAGGER = SLOT_CYCLES + 1;

  // Arithmetic widths
  localparam int unsigned VALUE_W = PRICE_W + 1;
  localparam int unsigned KEY_W = VALUE_W + 1;
  localparam int unsigned BID_W = PRICE_W + 2;
  localparam int unsigned CLAIM_W = 2;

  // A capped pair count of three stands for three or more cells, so it is never fully claimed
  localparam pair_cells_t PAIR_CELLS_MANY = pair_cells_t'(PAIR_CELLS_MAX);

  // The price-folded pair compare needs one bit more than a key
  localparam int unsigned FOLD_W = KEY_W + 1;

  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [ITER_W-1:0] iteration_t;
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [KEY_W-1:0] key_t;
  typedef logic [BID_W-1:0] bid_t;
  typedef logic [PRICE_W:0] price_or_none_t;
  typedef logic [CLAIM_W-1:0] claim_t;
  typedef logic signed [FOLD_W-1:0] fold_t;
  typedef logic [VALUE_W-1:0] increment_t;

  // A key is the value with the rotating-priority bit below it, so one signed compare ranks both
  // An unscheduled output carries this price and a zero weight, so its value -2^18 lies below
  // that of every scheduled output and no scheduled mask reaches the value logic
  localparam price_or_none_t PRICE_NONE = {1'b1, {PRICE_W{1'b0}}};

  // Best and second-best keys of one input over a range of outputs, with the best one's weight
  typedef struct packed {
    key_t    best;
    port_t   choice;
    weight_t weight;
    key_t    second;
  } top_two_t;

  // One candidate for the second value u, with the increment v - u it gives
  typedef struct packed {
    increment_t increment;
    value_t     second_value;
  } second_candidate_t;

  // Stage control of one cycle
  typedef struct packed {
    ctx_t context_id;
    logic first;
    logic last;
  } stage_ctl_t;

  typedef struct packed {
    stage_ctl_t stage;
    logic [NCONTEXTS-1:0] latch;
  } frame_ctl_t;

  typedef logic [NCONTEXTS-1:0] ctx_onehot_t;

  // One-hot form of a context
  function automatic ctx_onehot_t context_onehot(input ctx_t context_id);
    return ctx_onehot_t'(1) << context_id;
  endfunction

  // One-hot context of the next cycle; each stage moves to the next context every cycle
  function automatic ctx_onehot_t context_advance(input ctx_onehot_t current);
    return {current[NCONTEXTS-2:0], current[NCONTEXTS-1]};
  endfunction

  // Generate and propagate of a whole word, from those of its bits
  typedef struct packed {
    logic generate_all;
    logic propagate_all;
  } carry_group_t;

  function automatic carry_group_t carry_tree(input logic [KEY_W-1:0] bit_generate,
                                              input logic [KEY_W-1:0] bit_propagate);
    logic [KEY_W-1:0] generate_bits;
    logic [KEY_W-1:0] propagate_bits;

    generate_bits  = bit_generate;
    propagate_bits = bit_propagate;
    for (int unsigned width = KEY_W; width > 1; width = (width + 1) / 2) begin
      for (int unsigned node = 0; node < width / 2; node++) begin
        generate_bits[node] = generate_bits[2*node+1]
            | propagate_bits[2*node+1] & generate_bits[2*node];
        propagate_bits[node] = propagate_bits[2*node+1] & propagate_bits[2*node];
      end
      if (width % 2 == 1) begin
        generate_bits[width/2]  = generate_bits[width-1];
        propagate_bits[width/2] = propagate_bits[width-1];
      end
    end
    return carry_group_t'({generate_bits[0], propagate_bits[0]});
  endfunction

  // Sign of a + b - c - d, modulo 2^FOLD_W
  // Only the carry into the sign bit is formed, by a balanced tree over generate and propagate
  // pairs, because a whole adder would put twice as many carry levels on the compare path.
  function automatic logic fold_negative(input fold_t plus_first, input fold_t plus_second,
                                         input fold_t minus_first, input fold_t minus_second);
    fold_t                     sum_first;
    logic         [FOLD_W-2:0] majority_first;
    fold_t                     carry_first;
    fold_t                     sum_second;
    logic         [FOLD_W-2:0] majority_second;
    fold_t                     carry_second;
    carry_group_t              carry_group;

    // Add the inverted subtrahends, their two +1 in the free low carry bits
    sum_first = plus_first ^ plus_second ^ ~minus_first;
    majority_first = plus_first[FOLD_W-2:0] & plus_second[FOLD_W-2:0]
        | plus_first[FOLD_W-2:0] & ~minus_first[FOLD_W-2:0]
        | plus_second[FOLD_W-2:0] & ~minus_first[FOLD_W-2:0];
    carry_first = {majority_first, 1'b1};
    sum_second = sum_first ^ carry_first ^ ~minus_second;
    majority_second = sum_first[FOLD_W-2:0] & carry_first[FOLD_W-2:0]
        | sum_first[FOLD_W-2:0] & ~minus_second[FOLD_W-2:0]
        | carry_first[FOLD_W-2:0] & ~minus_second[FOLD_W-2:0];
    carry_second = {majority_second, 1'b1};

    // Reduce the lower bits to the carry into the sign bit
    carry_group = carry_tree(
        sum_second[FOLD_W-2:0] & carry_second[FOLD_W-2:0],
        sum_second[FOLD_W-2:0] | carry_second[FOLD_W-2:0]
    );
    return sum_second[FOLD_W-1] ^ carry_second[FOLD_W-1] ^ carry_group.generate_all;
  endfunction

  // Whether one unsigned word lies below another
  // Only the carry out of a + ~b + 1 is formed, by carry_tree as in fold_negative. It spares the
  // two carry-save levels that fold_negative would spend on zero operands.
  function automatic logic unsigned_less(input logic [KEY_W-1:0] first,
                                         input logic [KEY_W-1:0] second);
    carry_group_t carry_group;

    carry_group = carry_tree(first & ~second, first | ~second);

    // The +1 is the carry in, so the sum carries out unless first < second
    return !(carry_group.generate_all | carry_group.propagate_all);
  endfunction

  // Whether one key ranks below another, a signed compare
  function automatic logic key_less(input key_t first, input key_t second);
    // Flip both sign bits to turn it into an unsigned compare
    return unsigned_less(
        {~first[KEY_W-1], first[KEY_W-2:0]}, {~second[KEY_W-1], second[KEY_W-2:0]}
    );
  endfunction

  // Control of the cycle with a given frame position
  function automatic frame_ctl_t frame_control(input frame_t frame);
    frame_ctl_t control;
    iteration_t iteration;
    control.stage.context_id = ctx_t'(frame[PHASE_W-1:0]);
    // The context's start has the phase of this cycle, so the iteration is a slot difference
    iteration = iteration_t'(frame[FRAME_W-1:PHASE_W]
        - ctx_t'((control.stage.context_id * START_STAGGER) >> PHASE_W));
    control.stage.first = iteration == '0;
    control.stage.last = iteration == iteration_t'(NITER - 1);
    for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
      control.latch[context_index] = frame == frame_t'(context_index * START_STAGGER - 1);
    end
    return control;
  endfunction

endpackage
