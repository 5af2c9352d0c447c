// Auction stage timing wrapper

// The module keeps the house prefix while the file keeps the wrapper's file name
// verilog_lint: waive module-filename
module chx_auction_iter_wrap
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 32,
    parameter int unsigned STAGE = 1,
    parameter int unsigned GROUP_LEVELS = 2,
    parameter int unsigned RESULT_PINS = 1024
) (
    input logic clk,
    // Resets the stage flags of stages 1 to 3 and is left untimed, as the unit's own reset is;
    // stage 4 has no reset flop
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic load_shift,
    input logic load_data,
    output logic [RESULT_PINS-1:0] result_fold
);

  localparam int unsigned NGROUPS = NPORTS >> GROUP_LEVELS;
  localparam int unsigned S1_COPIES = NPORTS / S1_COPY_ROWS;
  localparam int unsigned RESULT_MAX_W = 1 << 16;
  localparam int unsigned CHUNK_W = RESULT_MAX_W / RESULT_PINS;
  localparam int unsigned RESULT_W = NPORTS * (PRICE_W + 1 + PORT_W + WEIGHT_W) + 1
      + MATCH_WEIGHT_W + 1;

  // Operands of each stage, loaded through one shift chain
  typedef struct packed {
    weight_t [NPORTS-1:0][NPORTS-1:0] snapshot;
    price_or_none_t [S1_COPIES-1:0][NPORTS-1:0] price;
    logic [NPORTS-1:0][NPORTS-1:0] priority_row;
    logic [NPORTS-1:0] bidder;
    logic first;
  } value_operands_t;

  typedef struct packed {
    top_two_t [NPORTS-1:0][NGROUPS-1:0] group;
    logic [NPORTS-1:0] bidder;
    logic [NPORTS-1:0] lone;
  } reduce_operands_t;

  typedef struct packed {
    port_t [NPORTS-1:0] choice;
    weight_t [NPORTS-1:0] best_weight;
    second_candidate_t [NPORTS-1:0] own_candidate;
    second_candidate_t [NPORTS-1:0] runner_up_candidate;
    logic [NPORTS-1:0] take_own;
    logic [NPORTS-1:0] bidder;
    price_t [NPORTS-1:0] price;
    logic [NPORTS-1:0] priority_input;
    logic first;
    logic [NPORTS-1:0] assigned;
    port_t [NPORTS-1:0] output_port;
    weight_t [NPORTS-1:0] held_weight;
    weight_t epsilon;
    price_t renorm_price;
  } increment_operands_t;

  typedef struct packed {
    logic [NPORTS-1:0] won;
    port_t [NPORTS-1:0] choice;
    logic [NPORTS-1:0][NPORTS-1:0] choice_onehot;
    price_t [NPORTS-1:0] bid_price;
    logic [NPORTS-1:0] saturated;
    price_t [NPORTS-1:0] kept_price;
    logic [NPORTS-1:0] keep;
    port_t [NPORTS-1:0] output_port;
    weight_t [NPORTS-1:0] weight_choice;
    weight_t [NPORTS-1:0] weight_kept;
    logic [NPORTS-1:0] weight_select;
    logic [NPORTS-1:0] scheduled;
  } assign_operands_t;

  localparam int unsigned INPUT_W = (STAGE == 1) ? $bits(
      value_operands_t
  ) : (STAGE == 2) ? $bits(
      reduce_operands_t
  ) : (STAGE == 3) ? $bits(
      increment_operands_t
  ) : $bits(
      assign_operands_t
  );

  logic [INPUT_W-1:0] input_chain_q;

  // Serial operand load
  always_ff @(posedge clk) begin
    if (load_shift) begin
      input_chain_q <= {input_chain_q[INPUT_W-2:0], load_data};
    end
  end

  // Fold every stage output bit into a pin, one contiguous chunk a pin
  // A chunk lies within a few neighbouring rows, so the fold pulls no stage output flop across
  // the die, which the stage's own consumers would not do either.
  function automatic logic [RESULT_PINS-1:0] fold(input logic [RESULT_MAX_W-1:0] bits);
    logic [RESULT_PINS-1:0] folded;
    for (int unsigned pin_index = 0; pin_index < RESULT_PINS; pin_index++) begin
      folded[pin_index] = ^bits[pin_index*CHUNK_W+:CHUNK_W];
    end
    return folded;
  endfunction

  if (STAGE == 1) begin : g_value
    value_operands_t operands;
    top_two_t [NPORTS-1:0][NGROUPS-1:0] s2_group;
    logic [NPORTS-1:0] s2_bidder;
    price_t s3_renorm_price;
    price_or_none_t [NPORTS-1:0][NPORTS-1:0] row_price;

    always_comb begin
      operands = input_chain_q;
      for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
        row_price[input_index] = operands.price[input_index/S1_COPY_ROWS];
      end
    end

    chx_auction_value #(
        .NPORTS(NPORTS),
        .GROUP_LEVELS(GROUP_LEVELS)
    ) u_value (
        .clk(clk),
        .rst_n(rst_n),
        .s1_snapshot(operands.snapshot),
        .s1_price(row_price),
        .s1_priority(operands.priority_row),
        .s1_bidder(operands.bidder),
        .s2_group(s2_group),
        .s2_bidder(s2_bidder)
    );

    chx_auction_min_tree #(
        .NPORTS(NPORTS),
        .FIRST_LEVELS(2)
    ) u_min_tree (
        .clk(clk),
        .s1_price(operands.price[0]),
        .s2_first(operands.first),
        .s3_renorm_price(s3_renorm_price)
    );

    always_comb begin
      result_fold = fold(RESULT_MAX_W'({s2_group, s2_bidder, s3_renorm_price}));
    end
  end else if (STAGE == 2) begin : g_reduce
    reduce_operands_t operands;
    port_t [NPORTS-1:0] s3_choice;
    weight_t [NPORTS-1:0] s3_best_weight;
    second_candidate_t [NPORTS-1:0] s3_own_candidate;
    second_candidate_t [NPORTS-1:0] s3_runner_up_candidate;
    logic [NPORTS-1:0] s3_take_own;
    logic [NPORTS-1:0] s3_bidder;

    always_comb begin
      operands = input_chain_q;
    end

    chx_auction_reduce #(
        .NPORTS (NPORTS),
        .NGROUPS(NGROUPS)
    ) u_reduce (
        .clk(clk),
        .rst_n(rst_n),
        .s2_group(operands.group),
        .s2_bidder(operands.bidder),
        .s2_lone(operands.lone),
        .s3_choice(s3_choice),
        .s3_best_weight(s3_best_weight),
        .s3_own_candidate(s3_own_candidate),
        .s3_runner_up_candidate(s3_runner_up_candidate),
        .s3_take_own(s3_take_own),
        .s3_bidder(s3_bidder)
    );

    always_comb begin
      result_fold = fold(
        RESULT_MAX_W'({
          s3_choice,
          s3_best_weight,
          s3_own_candidate,
          s3_runner_up_candidate,
          s3_take_own,
          s3_bidder
        })
      );
    end
  end else if (STAGE == 3) begin : g_increment
    increment_operands_t operands;
    logic [NPORTS-1:0] s4_won;
    port_t [NPORTS-1:0] s4_choice;
    logic [NPORTS-1:0][NPORTS-1:0] s4_choice_onehot;
    price_t [NPORTS-1:0] s4_bid_price;
    logic [NPORTS-1:0] s4_saturated;
    price_t [NPORTS-1:0] s4_kept_price;
    logic [NPORTS-1:0] s4_keep;
    port_t [NPORTS-1:0] s4_output;
    weight_t [NPORTS-1:0] s4_weight_choice;
    weight_t [NPORTS-1:0] s4_weight_kept;
    logic [NPORTS-1:0] s4_weight_select;

    always_comb begin
      operands = input_chain_q;
    end

    chx_auction_increment #(
        .NPORTS(NPORTS)
    ) u_increment (
        .clk(clk),
        .rst_n(rst_n),
        .s3_choice(operands.choice),
        .s3_best_weight(operands.best_weight),
        .s3_own_candidate(operands.own_candidate),
        .s3_runner_up_candidate(operands.runner_up_candidate),
        .s3_take_own(operands.take_own),
        .s3_bidder(operands.bidder),
        .s3_price(operands.price),
        .s3_priority(operands.priority_input),
        .s3_first(operands.first),
        .s3_assigned(operands.assigned),
        .s3_output(operands.output_port),
        .s3_held_weight(operands.held_weight),
        .s3_epsilon(operands.epsilon),
        .s3_renorm_price(operands.renorm_price),
        .s4_won(s4_won),
        .s4_choice(s4_choice),
        .s4_choice_onehot(s4_choice_onehot),
        .s4_bid_price(s4_bid_price),
        .s4_saturated(s4_saturated),
        .s4_kept_price(s4_kept_price),
        .s4_keep(s4_keep),
        .s4_output(s4_output),
        .s4_weight_choice(s4_weight_choice),
        .s4_weight_kept(s4_weight_kept),
        .s4_weight_select(s4_weight_select)
    );

    always_comb begin
      result_fold = fold(
        RESULT_MAX_W'({
          s4_won,
          s4_choice,
          s4_choice_onehot,
          s4_bid_price,
          s4_saturated,
          s4_kept_price,
          s4_keep,
          s4_output,
          s4_weight_choice,
          s4_weight_kept,
          s4_weight_select
        })
      );
    end
  end else begin : g_assign
    assign_operands_t operands;
    price_t [NPORTS-1:0] assign_price;
    logic [NPORTS-1:0] assign_assigned;
    port_t [NPORTS-1:0] assign_output;
    weight_t [NPORTS-1:0] assign_held_weight;
    logic assign_saturated;
    match_weight_t assign_weight;
    logic assign_converged;
    logic [RESULT_W-1:0] result_q;

    always_comb begin
      operands = input_chain_q;
    end

    chx_auction_assign #(
        .NPORTS(NPORTS)
    ) u_assign (
        .s4_won(operands.won),
        .s4_choice(operands.choice),
        .s4_choice_onehot(operands.choice_onehot),
        .s4_bid_price(operands.bid_price),
        .s4_saturated(operands.saturated),
        .s4_kept_price(operands.kept_price),
        .s4_keep(operands.keep),
        .s4_output(operands.output_port),
        .s4_weight_choice(operands.weight_choice),
        .s4_weight_kept(operands.weight_kept),
        .s4_weight_select(operands.weight_select),
        .s4_scheduled(operands.scheduled),
        .assign_price(assign_price),
        .assign_assigned(assign_assigned),
        .assign_output(assign_output),
        .assign_held_weight(assign_held_weight),
        .assign_saturated(assign_saturated),
        .assign_weight(assign_weight),
        .assign_converged(assign_converged)
    );

    // Write-back registers
    always_ff @(posedge clk) begin
      result_q <= {
        assign_price,
        assign_assigned,
        assign_output,
        assign_held_weight,
        assign_saturated,
        assign_weight,
        assign_converged
      };
    end

    always_comb begin
      result_fold = fold(RESULT_MAX_W'(result_q));
    end
  end

endmodule
