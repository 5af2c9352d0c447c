// Auction stage 2: top-two reduction

module chx_auction_reduce
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS  = 8,
    parameter int unsigned NGROUPS = 2
) (
    input logic clk,
    input top_two_t [NPORTS-1:0][NGROUPS-1:0] s2_group,
    input logic [NPORTS-1:0] s2_bidder,
    input logic [NPORTS-1:0] s2_lone,
    output port_t [NPORTS-1:0] s3_choice,
    output weight_t [NPORTS-1:0] s3_best_weight,
    output value_t [NPORTS-1:0] s3_best_value,
    output value_t [NPORTS-1:0] s3_second_value,
    output logic [NPORTS-1:0] s3_bidder
);

  typedef logic [NGROUPS-1:0] group_mask_t;

  group_mask_t [NPORTS-1:0][NGROUPS-1:0] beats;
  group_mask_t [NPORTS-1:0][NGROUPS-1:0] second_holds;
  group_mask_t [NPORTS-1:0] winner;
  group_mask_t [NPORTS-1:0] runner_up;
  group_mask_t [NPORTS-1:0] take_own;
  group_mask_t [NPORTS-1:0] take_best;
  group_mask_t [NPORTS-1:0] lone_negative;
  value_t [NPORTS-1:0][NGROUPS-1:0] group_value;
  port_t [NPORTS-1:0] choice;
  weight_t [NPORTS-1:0] best_weight;
  value_t [NPORTS-1:0] best_value;
  value_t [NPORTS-1:0] second_value;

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

  // Compare each group's second key with every other group's best key
  for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_second_row
    for (genvar holder = 0; holder < NGROUPS; holder++) begin : g_holder
      for (genvar other = 0; other < NGROUPS; other++) begin : g_other
        if (holder == other) begin : g_self
          assign second_holds[input_index][holder][other] = 1'b0;
        end else begin : g_pair
          assign second_holds[input_index][holder][other] = !key_less(
              s2_group[input_index][holder].second, s2_group[input_index][other].best
          );
        end
      end
    end
  end

  // Winner and runner-up group, one-hot
  for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_rank_row
    chx_auction_rank #(
        .MEMBERS(NGROUPS)
    ) u_rank (
        .beats    (beats[input_index]),
        .winner   (winner[input_index]),
        .runner_up(runner_up[input_index])
    );
  end

  // Source of the second value
  // The winner's own second key is the second value when it holds over the best key of every other
  // group, and the runner-up group's best key is otherwise. Both sources are decided from the
  // compares at once. A lone candidate prices against zero, so its second value is min(v, 0).
  // The increment v - u is not formed here, because stage 3 folds it into its own compares.
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned holder = 0; holder < NGROUPS; holder++) begin
        group_value[input_index][holder] = value_t'(s2_group[input_index][holder].best >>> 1);
        take_own[input_index][holder] = !s2_lone[input_index] && winner[input_index][holder]
            && &(second_holds[input_index][holder] | group_mask_t'(group_mask_t'(1) << holder));
        lone_negative[input_index][holder] = s2_lone[input_index] && winner[input_index][holder]
            && group_value[input_index][holder][VALUE_W-1];
      end

      for (int unsigned other = 0; other < NGROUPS; other++) begin
        logic winner_holds;
        winner_holds = 1'b0;
        for (int unsigned holder = 0; holder < NGROUPS; holder++) begin
          if (holder != other) begin
            winner_holds = winner_holds
                | winner[input_index][holder] & second_holds[input_index][holder][other];
          end
        end
        take_best[input_index][other] = lone_negative[input_index][other]
            || !s2_lone[input_index] && runner_up[input_index][other] && !winner_holds;
      end
    end
  end

  // Select the second value
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      second_value[input_index] = '0;
      for (int unsigned holder = 0; holder < NGROUPS; holder++) begin
        if (take_own[input_index][holder]) begin
          second_value[input_index] = second_value[input_index]
              | value_t'(s2_group[input_index][holder].second >>> 1);
        end
        if (take_best[input_index][holder]) begin
          second_value[input_index] = second_value[input_index] | group_value[input_index][holder];
        end
      end
    end
  end

  // Select the winner's choice, weight and value
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      choice[input_index] = '0;
      best_weight[input_index] = '0;
      best_value[input_index] = '0;
      for (int unsigned group_index = 0; group_index < NGROUPS; group_index++) begin
        if (winner[input_index][group_index]) begin
          choice[input_index] = choice[input_index] | s2_group[input_index][group_index].choice;
          best_weight[input_index] = best_weight[input_index]
              | s2_group[input_index][group_index].weight;
          best_value[input_index] = best_value[input_index] | group_value[input_index][group_index];
        end
      end
    end
  end

  // Stage 3 registers
  always_ff @(posedge clk) begin
    s3_choice <= choice;
    s3_best_weight <= best_weight;
    s3_best_value <= best_value;
    s3_second_value <= second_value;
    s3_bidder <= s2_bidder;
  end

endmodule
