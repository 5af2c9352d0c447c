// Credit cover points

module chx_credit_cover #(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORTS-1:0] credit_csr_freed_refused
);

  // Freed count ahead of granted
  cover_credit_freed_refused :
  cover property (@(posedge clk) disable iff (!rst_n) |credit_csr_freed_refused);

endmodule

bind chx_credit chx_credit_cover #(
    .NPORTS(NPORTS)
) u_credit_cover (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .credit_csr_freed_refused(credit_csr_freed_refused)
);
