// Auction stage 2 assertions

module chx_auction_reduce_checker
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS  = 8,
    parameter int unsigned NGROUPS = 2
) (
    input logic                                              clk,
    input top_two_t   [NPORTS-1:0][NGROUPS-1:0]              s2_group,
    input logic       [NPORTS-1:0]                           s2_lone,
    input logic       [NPORTS-1:0][NGROUPS-1:0][NGROUPS-1:0] beats,
    input logic       [NPORTS-1:0][NGROUPS-1:0]              winner,
    input logic       [NPORTS-1:0][NGROUPS-1:0]              runner_up,
    input value_t     [NPORTS-1:0]                           best_value,
    input value_t     [NPORTS-1:0][        1:0]              candidate_value,
    input increment_t [NPORTS-1:0][        1:0]              candidate_increment,
    input logic       [NPORTS-1:0]                           take_own
);

  // Candidate order of chx_auction_reduce
  localparam int unsigned OWN_SECOND = 0;
  localparam int unsigned RUNNER_UP = 1;

  value_t [NPORTS-1:0] second_value;

  key_t   [NPORTS-1:0] expected_second_key;

  // Find the largest key of the winner's second and the other groups' best keys
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      second_value[input_index] = candidate_value[input_index][take_own[input_index]
          ? OWN_SECOND : RUNNER_UP];
      expected_second_key[input_index] = {1'b1, {(KEY_W - 1) {1'b0}}};
      for (int unsigned group_index = 0; group_index < NGROUPS; group_index++) begin
        if (winner[input_index][group_index]) begin
          if ($signed(
                  s2_group[input_index][group_index].second
              ) > $signed(
                  expected_second_key[input_index]
              )) begin
            expected_second_key[input_index] = s2_group[input_index][group_index].second;
          end
        end else if ($signed(
                s2_group[input_index][group_index].best
            ) > $signed(
                expected_second_key[input_index]
            )) begin
          expected_second_key[input_index] = s2_group[input_index][group_index].best;
        end
      end
    end
  end

  for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_row

    // Compare the group keys with a plain signed compare
    for (genvar lower = 0; lower < NGROUPS; lower++) begin : g_lower
      for (genvar upper = lower + 1; upper < NGROUPS; upper++) begin : g_upper
        assert property (@(posedge clk) beats[input_index][lower][upper] == ($signed(
            s2_group[input_index][lower].best
        ) >= $signed(
            s2_group[input_index][upper].best
        )))
        else
          $error(
              "auction stage 2 row %0d: groups %0d and %0d ranked %0b on keys %0d and %0d",
              input_index,
              lower,
              upper,
              beats[input_index][lower][upper],
              s2_group[input_index][lower].best,
              s2_group[input_index][upper].best
          );
      end
    end

    // Give one winner and one runner-up group
    assert property (@(posedge clk) $onehot(winner[input_index]))
    else $error("auction stage 2 row %0d: winner groups %b", input_index, winner[input_index]);

    if (NGROUPS > 1) begin : g_runner_up
      assert property (@(posedge clk) $onehot(
          runner_up[input_index]
      ) && (runner_up[input_index] & winner[input_index]) == '0)
      else
        $error(
            "auction stage 2 row %0d: runner-up groups %b, winner %b",
            input_index,
            runner_up[input_index],
            winner[input_index]
        );
    end

    // Take the largest key below the winner's best as the second value, min(v, 0) when lone
    assert property (@(posedge clk) second_value[input_index] == (s2_lone[input_index]
        ? (best_value[input_index] < 0 ? best_value[input_index] : '0)
        : value_t'(expected_second_key[input_index] >>> 1)))
    else
      $error(
          "auction stage 2 row %0d: second value %0d, lone %0b, expected key %0d",
          input_index,
          second_value[input_index],
          s2_lone[input_index],
          $signed(
              expected_second_key[input_index]
          )
      );

    // Match each candidate's increment with its value, modulo its width
    for (genvar candidate = 0; candidate < 2; candidate++) begin : g_candidate
      assert property (@(posedge clk) candidate_increment[input_index][candidate]
          == increment_t'(best_value[input_index] - candidate_value[input_index][candidate]))
      else
        $error(
            "auction stage 2 row %0d: increment %0d for values %0d and %0d",
            input_index,
            candidate_increment[input_index][candidate],
            best_value[input_index],
            candidate_value[input_index][candidate]
        );
    end
  end

endmodule

bind chx_auction_reduce chx_auction_reduce_checker #(
    .NPORTS (NPORTS),
    .NGROUPS(NGROUPS)
) u_reduce_checker (
    .clk                (clk),
    .s2_group           (s2_group),
    .s2_lone            (s2_lone),
    .beats              (beats),
    .winner             (winner),
    .runner_up          (runner_up),
    .best_value         (best_value),
    .candidate_value    (candidate_value),
    .candidate_increment(candidate_increment),
    .take_own           (take_own)
);
