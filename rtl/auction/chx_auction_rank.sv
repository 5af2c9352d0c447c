// Auction top-two ranking

module chx_auction_rank #(
    parameter int unsigned MEMBERS = 4
) (
    // beats[a][b] is set when member a ranks above member b, and the diagonal is ignored
    input  logic [MEMBERS-1:0][MEMBERS-1:0] beats,
    output logic [MEMBERS-1:0]              winner,
    output logic [MEMBERS-1:0][MEMBERS-1:0] top_two
);

  typedef logic [MEMBERS-1:0] member_mask_t;

  // Select the member that beats every other member, one-hot
  always_comb begin
    for (int unsigned member = 0; member < MEMBERS; member++) begin
      winner[member] = &(beats[member] | member_mask_t'(member_mask_t'(1) << member));
    end
  end

  // Select each pair of winner and runner-up, one-hot over [winner][runner-up]
  // The runner-up beats every member but the winner, so both are decided from the compares at once
  // and no select waits for the winner.
  always_comb begin
    for (int unsigned first = 0; first < MEMBERS; first++) begin
      for (int unsigned second = 0; second < MEMBERS; second++) begin
        top_two[first][second] = first != second && winner[first]
            && &(beats[second] | member_mask_t'(member_mask_t'(1) << first)
            | member_mask_t'(member_mask_t'(1) << second));
      end
    end
  end

endmodule
