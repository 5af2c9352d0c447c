// Auction stage 3 assertions

module chx_auction_increment_checker
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                                clk,
    input increment_t [NPORTS-1:0]             increment,
    input logic       [NPORTS-1:0]             s3_bidder,
    input logic       [NPORTS-1:0]             s3_priority,
    // Only the pairs above the diagonal are ranked by a compare
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [NPORTS-1:0][NPORTS-1:0] pair_lower_wins
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Increment with the priority bit below it
  localparam int unsigned RANK_W = VALUE_W + 1;

  typedef logic [RANK_W-1:0] rank_t;

  rank_t rank_key[NPORTS];

  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      rank_key[input_index] = {increment[input_index], s3_priority[input_index]};
    end
  end

  // Rank two bidders by their increments
  for (genvar lower = 0; lower < NPORTS; lower++) begin : g_lower
    for (genvar upper = lower + 1; upper < NPORTS; upper++) begin : g_upper
      assert property (@(posedge clk) s3_bidder[lower] && s3_bidder[upper]
          |-> pair_lower_wins[lower][upper] == (rank_key[lower] >= rank_key[upper]))
      else
        $error(
            "auction stage 3: inputs %0d and %0d ranked %0b on keys %0d and %0d",
            lower,
            upper,
            pair_lower_wins[lower][upper],
            rank_key[lower],
            rank_key[upper]
        );
    end
  end

endmodule

bind chx_auction_increment chx_auction_increment_checker #(
    .NPORTS(NPORTS)
) u_increment_checker (
    .clk            (clk),
    .increment      (increment),
    .s3_bidder      (s3_bidder),
    .s3_priority    (s3_priority),
    .pair_lower_wins(pair_lower_wins)
);
