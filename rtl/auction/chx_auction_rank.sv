// Auction winner and runner-up ranking

module chx_auction_rank #(
    parameter int unsigned MEMBERS = 4
) (
    // beats[a][b] is set when member a ranks above member b, and the diagonal is ignored
    input  logic [MEMBERS-1:0][MEMBERS-1:0] beats,
    output logic [MEMBERS-1:0]              winner,
    output logic [MEMBERS-1:0]              runner_up
);

  typedef logic [MEMBERS-1:0] member_mask_t;

  // Select the member that beats every other member, one-hot
  always_comb begin
    for (int unsigned member = 0; member < MEMBERS; member++) begin
      winner[member] = &(beats[member] | member_mask_t'(member_mask_t'(1) << member));
    end
  end

  // Select the member that beats every member but the winner, one-hot
  always_comb begin
    for (int unsigned member = 0; member < MEMBERS; member++) begin
      runner_up[member] = !winner[member]
          && &(beats[member] | winner | member_mask_t'(member_mask_t'(1) << member));
    end
  end

endmodule
