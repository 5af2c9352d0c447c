// Auction cover points

module chx_auction_cover #(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic auction_commit_valid,
    input logic auction_commit_converged,
    input logic [NPORTS-1:0] auction_commit_assigned,
    input logic auction_csr_price_saturated
);

  // Price saturation
  cover_auction_price_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) auction_csr_price_saturated);

  // Matching outcomes
  // A matching with no scheduled input converges trivially, so a converged one needs an assignment.
  cover_auction_converged :
  cover property (@(posedge clk) disable iff (!rst_n)
      auction_commit_valid && auction_commit_converged && |auction_commit_assigned);
  cover_auction_unconverged :
  cover property (@(posedge clk) disable iff (!rst_n)
      auction_commit_valid && !auction_commit_converged);

endmodule

bind chx_auction chx_auction_cover #(
    .NPORTS(NPORTS)
) u_auction_cover (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .auction_commit_valid       (auction_commit_info.valid),
    .auction_commit_converged   (auction_commit_info.converged),
    .auction_commit_assigned    (auction_commit_assigned),
    .auction_csr_price_saturated(auction_csr_price_saturated)
);
