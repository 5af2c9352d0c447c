// Commit cover points

module chx_commit_cover #(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORTS-1:0] fence_scheduled,
    input logic [NPORTS-1:0] commit_csr_dropped_edge,
    input logic commit_fill_issue,
    input logic [NPORTS-1:0] commit_edge_granted,
    input logic [NPORTS-1:0][NPORTS-1:0] commit_first_accept,
    input logic [NPORTS-1:0][NPORTS-1:0] commit_second_accept
);

  // Fill grants by iteration
  // An edge grant and the fence mask take precedence over a fill accept, as in the grant set.
  logic fill_first_grant;
  logic fill_second_grant;

  always_comb begin
    fill_first_grant  = 1'b0;
    fill_second_grant = 1'b0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      fill_first_grant = fill_first_grant
          | (commit_fill_issue && !commit_edge_granted[input_port] && fence_scheduled[input_port]
             && |(commit_first_accept[input_port] & fence_scheduled));
      fill_second_grant = fill_second_grant
          | (commit_fill_issue && !commit_edge_granted[input_port] && fence_scheduled[input_port]
             && |(commit_second_accept[input_port] & fence_scheduled));
    end
  end

  // Edge drops and fill
  cover_commit_dropped_edge :
  cover property (@(posedge clk) disable iff (!rst_n) |commit_csr_dropped_edge);
  cover_commit_fill_first_iteration :
  cover property (@(posedge clk) disable iff (!rst_n) fill_first_grant);
  cover_commit_fill_second_iteration :
  cover property (@(posedge clk) disable iff (!rst_n) fill_second_grant);
  cover_commit_fill_both_iterations :
  cover property (@(posedge clk) disable iff (!rst_n) fill_first_grant && fill_second_grant);

endmodule

bind chx_commit chx_commit_cover #(
    .NPORTS(NPORTS)
) u_commit_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fence_scheduled        (fence_scheduled),
    .commit_csr_dropped_edge(commit_csr_dropped_edge),
    .commit_fill_issue      (issue),
    .commit_edge_granted    (edge_granted),
    .commit_first_accept    (first_accept_q),
    .commit_second_accept   (second_accept)
);
