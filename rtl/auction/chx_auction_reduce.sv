// Auction stage 2: top-two reduction

module chx_auction_reduce
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS  = 8,
    parameter int unsigned NGROUPS = 2
) (
    input logic clk,
    input logic rst_n,
    input top_two_t [NPORTS-1:0][NGROUPS-1:0] s2_group,
    input logic [NPORTS-1:0] s2_bidder,
    input logic [NPORTS-1:0] s2_lone,
    output port_t [NPORTS-1:0] s3_choice,
    output weight_t [NPORTS-1:0] s3_best_weight,
    output second_candidate_t [NPORTS-1:0] s3_own_candidate,
    output second_candidate_t [NPORTS-1:0] s3_runner_up_candidate,
    output logic [NPORTS-1:0] s3_take_own,
    output logic [NPORTS-1:0] s3_bidder
);

  localparam int unsigned PREFIX_LEVELS = $clog2(VALUE_W);
  localparam int unsigned CANDIDATES = 2;
  localparam int unsigned OWN_SECOND = 0;
  localparam int unsigned RUNNER_UP = 1;

  typedef logic [NGROUPS-1:0] group_mask_t;
  typedef logic [VALUE_W-1:0] value_bits_t;

  group_mask_t [NPORTS-1:0][NGROUPS-1:0] beats;
  group_mask_t [NPORTS-1:0] winner;
  group_mask_t [NPORTS-1:0] runner_up;
  port_t [NPORTS-1:0] choice;
  weight_t [NPORTS-1:0] best_weight;
  key_t [NPORTS-1:0] best_key;
  key_t [NPORTS-1:0] own_second_key;
  key_t [NPORTS-1:0] runner_up_key;
  value_t [NPORTS-1:0] best_value;
  value_t [NPORTS-1:0][CANDIDATES-1:0] candidate_value;
  logic [NPORTS-1:0] own_holds;
  logic [NPORTS-1:0] take_own;
  increment_t [NPORTS-1:0][CANDIDATES-1:0] candidate_increment;

  // Compare every pair of groups at once
  // One level of comparators replaces a tree of merges, so the path crosses one compare and one
  // one-hot select. The lower group wins equal keys. Each compare is its own generate instance
  // because the synthesis front end caps the loop iterations that one procedure may unroll.
  for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_compare_row
    for (genvar lower = 0; lower < NGROUPS; lower++) begin : g_lower
      assign beats[input_index][lower][lower] = 1'b0;

      for (genvar upper = lower + 1; upper < NGROUPS; upper++) begin : g_upper
        assign beats[input_index][lower][upper] = !key_less(
            s2_group[input_index][lower].best, s2_group[input_index][upper].best
        );
        assign beats[input_index][upper][lower] = !beats[input_index][lower][upper];
      end
    end
  end

  // Winner group, the one that beats every other group, one-hot
  // Runner-up group, the one that loses exactly one compare, one-hot
  // The runner-up is decoded from its own compares rather than from the winner, which keeps the
  // winner's wide fanout off the runner-up select.
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned member = 0; member < NGROUPS; member++) begin
        group_mask_t loses_to;
        loses_to = ~beats[input_index][member] & ~group_mask_t'(group_mask_t'(1) << member);
        winner[input_index][member] = loses_to == '0;
        runner_up[input_index][member] = 1'b0;
        for (int unsigned other = 0; other < NGROUPS; other++) begin
          if (other != member) begin
            runner_up[input_index][member] = runner_up[input_index][member]
                | loses_to == group_mask_t'(group_mask_t'(1) << other);
          end
        end
      end
    end
  end

  // Select the winner's choice, weight and keys, and the runner-up's best key
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      choice[input_index] = '0;
      best_weight[input_index] = '0;
      best_key[input_index] = '0;
      own_second_key[input_index] = '0;
      runner_up_key[input_index] = '0;
      for (int unsigned group_index = 0; group_index < NGROUPS; group_index++) begin
        if (winner[input_index][group_index]) begin
          choice[input_index] = choice[input_index] | s2_group[input_index][group_index].choice;
          best_weight[input_index] = best_weight[input_index]
              | s2_group[input_index][group_index].weight;
          best_key[input_index] = best_key[input_index] | s2_group[input_index][group_index].best;
          own_second_key[input_index] = own_second_key[input_index]
              | s2_group[input_index][group_index].second;
        end
        if (runner_up[input_index][group_index]) begin
          runner_up_key[input_index] = runner_up_key[input_index]
              | s2_group[input_index][group_index].best;
        end
      end
    end
  end

  // Candidates for the second value
  // The winner's own second key is the second value when it holds over the runner-up's best key,
  // which then holds over every other group. A lone candidate prices against zero, so its own
  // candidate is min(v, 0).
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      best_value[input_index] = value_t'(best_key[input_index] >>> 1);
      if (s2_lone[input_index]) begin
        candidate_value[input_index][OWN_SECOND] = best_value[input_index][VALUE_W-1]
            ? best_value[input_index] : '0;
      end else begin
        candidate_value[input_index][OWN_SECOND] = value_t'(own_second_key[input_index] >>> 1);
      end
      candidate_value[input_index][RUNNER_UP] = value_t'(runner_up_key[input_index] >>> 1);
    end
  end

  // Compare the winner's second key with the runner-up's best key
  // It runs beside the two subtractions, and stage 3 takes the candidate it picks. Selecting here
  // would put the select's 38 loads on the end of the compare.
  for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_source_row
    if (NGROUPS > 1) begin : g_runner_up
      assign own_holds[input_index] = !key_less(
          own_second_key[input_index], runner_up_key[input_index]
      );
    end else begin : g_single
      assign own_holds[input_index] = 1'b1;
    end
    assign take_own[input_index] = s2_lone[input_index] || own_holds[input_index];
  end

  // Subtract each candidate from the best value
  // A Kogge-Stone prefix over v + ~u + 1 keeps every carry within log2(VALUE_W) levels. Its levels
  // are kept nets, because synthesis otherwise folds the tree into a carry chain that sees none of
  // the wire delay ahead of it.
  for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_subtract_row
    for (genvar candidate = 0; candidate < CANDIDATES; candidate++) begin : g_candidate
      value_bits_t minuend;
      value_bits_t subtrahend_inverted;
      (* keep *) value_bits_t [PREFIX_LEVELS:0] carry_generate;
      (* keep *) value_bits_t [PREFIX_LEVELS-1:0] carry_propagate;

      assign minuend = best_value[input_index];
      assign subtrahend_inverted = ~candidate_value[input_index][candidate];

      // Fold the carry in of one into bit 0
      assign carry_generate[0] = {
        minuend[VALUE_W-1:1] & subtrahend_inverted[VALUE_W-1:1], minuend[0] | subtrahend_inverted[0]
      };
      assign carry_propagate[0] = minuend | subtrahend_inverted;

      // Combine spans of 1, 2, 4 and so on
      for (genvar level = 0; level < PREFIX_LEVELS; level++) begin : g_level
        localparam int unsigned SPAN = 1 << level;

        assign carry_generate[level+1] = carry_generate[level]
            | carry_propagate[level] & {carry_generate[level][VALUE_W-1-SPAN:0], {SPAN{1'b0}}};
        if (level + 1 < PREFIX_LEVELS) begin : g_propagate
          assign carry_propagate[level+1] = carry_propagate[level]
              & {carry_propagate[level][VALUE_W-1-SPAN:0], {SPAN{1'b1}}};
        end
      end

      assign candidate_increment[input_index][candidate] = minuend ^ subtrahend_inverted
          ^ {carry_generate[PREFIX_LEVELS][VALUE_W-2:0], 1'b1};
    end
  end

  // Stage 3 candidates
  always_ff @(posedge clk) begin
    s3_choice <= choice;
    s3_best_weight <= best_weight;
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      s3_own_candidate[input_index] <= {
        candidate_increment[input_index][OWN_SECOND], candidate_value[input_index][OWN_SECOND]
      };
      s3_runner_up_candidate[input_index] <= {
        candidate_increment[input_index][RUNNER_UP], candidate_value[input_index][RUNNER_UP]
      };
    end
  end

  // Stage 3 select and bidder flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_take_own <= '0;
      s3_bidder   <= '0;
    end else begin
      s3_take_own <= take_own;
      s3_bidder   <= s2_bidder;
    end
  end

endmodule
