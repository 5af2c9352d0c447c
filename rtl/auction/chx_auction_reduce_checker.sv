// Auction stage 2 assertions

module chx_auction_reduce_checker
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS  = 8,
    parameter int unsigned NGROUPS = 2
) (
    input logic                                            clk,
    input top_two_t [NPORTS-1:0][NGROUPS-1:0]              s2_group,
    input logic     [NPORTS-1:0]                           s2_lone,
    input logic     [NPORTS-1:0][NGROUPS-1:0][NGROUPS-1:0] beats,
    input logic     [NPORTS-1:0][NGROUPS-1:0][NGROUPS-1:0] second_holds,
    input logic     [NPORTS-1:0][NGROUPS-1:0]              winner,
    input logic     [NPORTS-1:0][NGROUPS-1:0]              runner_up,
    input logic     [NPORTS-1:0][NGROUPS-1:0]              take_own,
    input logic     [NPORTS-1:0][NGROUPS-1:0]              take_best
);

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

      for (genvar other = 0; other < NGROUPS; other++) begin : g_other
        if (other != lower) begin : g_pair
          assert property (@(posedge clk) second_holds[input_index][lower][other] == ($signed(
              s2_group[input_index][lower].second
          ) >= $signed(
              s2_group[input_index][other].best
          )))
          else
            $error(
                "auction stage 2 row %0d: second key of group %0d against group %0d held %0b",
                input_index,
                lower,
                other,
                second_holds[input_index][lower][other]
            );
        end
      end
    end

    // Give one winner and one runner-up group, and one source of the second value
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

    assert property (@(posedge clk) !s2_lone[input_index] |-> $onehot(
        {take_own[input_index], take_best[input_index]}
    ))
    else
      $error(
          "auction stage 2 row %0d: second value sources own %b best %b",
          input_index,
          take_own[input_index],
          take_best[input_index]
      );

    assert property (@(posedge clk) s2_lone[input_index]
        |-> take_own[input_index] == '0 && (take_best[input_index] & ~winner[input_index]) == '0)
    else
      $error(
          "auction stage 2 lone row %0d: second value sources own %b best %b",
          input_index,
          take_own[input_index],
          take_best[input_index]
      );
  end

endmodule

bind chx_auction_reduce chx_auction_reduce_checker #(
    .NPORTS (NPORTS),
    .NGROUPS(NGROUPS)
) u_reduce_checker (
    .clk         (clk),
    .s2_group    (s2_group),
    .s2_lone     (s2_lone),
    .beats       (beats),
    .second_holds(second_holds),
    .winner      (winner),
    .runner_up   (runner_up),
    .take_own    (take_own),
    .take_best   (take_best)
);
