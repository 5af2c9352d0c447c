// Commit cover points

module chx_commit_cover
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input phase_t                                          slot_phase,
    input logic   [NPORTS-1:0]                             fence_scheduled,
    input logic   [NPORTS-1:0]                             commit_csr_dropped_edge,
    input logic                                            commit_fill_issue,
    input logic   [NPORTS-1:0]                             commit_edge_granted,
    input logic   [NPORTS-1:0][  NPORTS-1:0]               commit_first_accept,
    input logic   [NPORTS-1:0][  NPORTS-1:0]               commit_second_accept,
    input logic   [NPORTS-1:0]                             commit_taken_second,
    input logic   [NPORTS-1:0][  NPORTS-1:0]               commit_pair_ok_a,
    input logic   [NPORTS-1:0][  NPORTS-1:0]               commit_pair_ok_b,
    input logic   [NPORTS-1:0][  NPORTS-1:0]               commit_prior_pair,
    input logic   [NPORTS-1:0][NCLASSES-1:0]               commit_prior_output,
    input logic   [NPORTS-1:0][NCLASSES-1:0]               commit_credit_one,
    input logic   [NPORTS-1:0][NCLASSES-1:0]               commit_credit_two,
    input logic   [NPORTS-1:0][  NPORTS-1:0][NCLASSES-1:0] commit_ready,
    input logic   [NPORTS-1:0][  NPORTS-1:0][NCLASSES-1:0] commit_ready_taken
);

  localparam phase_t FORM_PHASE = 2'd1;
  localparam phase_t FIRST_GRANT_PHASE = 2'd2;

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

  // Two forms: the matching before's second accept picks a form that differs
  // from the other, and its edge or first iteration makes a flag read the
  // second credit flag or the estimate less one more cell, where that differs
  logic second_form_differs;
  logic credit_two_decides;
  logic estimate_taken_decides;

  always_comb begin
    second_form_differs    = 1'b0;
    credit_two_decides     = 1'b0;
    estimate_taken_decides = 1'b0;
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        second_form_differs = second_form_differs
            | (slot_phase == FIRST_GRANT_PHASE && commit_taken_second[output_port]
               && commit_pair_ok_a[input_port][output_port]
               && !commit_pair_ok_b[input_port][output_port]);
        estimate_taken_decides = estimate_taken_decides
            | (slot_phase == FORM_PHASE && commit_prior_pair[input_port][output_port]
               && |(commit_ready[input_port][output_port]
                    & ~commit_ready_taken[input_port][output_port]));
      end
      credit_two_decides = credit_two_decides
          | (slot_phase == FORM_PHASE
             && |(commit_prior_output[output_port] & commit_credit_one[output_port]
                  & ~commit_credit_two[output_port]));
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
  cover_commit_second_form_taken :
  cover property (@(posedge clk) disable iff (!rst_n) second_form_differs);
  cover_commit_credit_two_decides :
  cover property (@(posedge clk) disable iff (!rst_n) credit_two_decides);
  cover_commit_estimate_taken_decides :
  cover property (@(posedge clk) disable iff (!rst_n) estimate_taken_decides);

endmodule

bind chx_commit chx_commit_cover #(
    .NPORTS(NPORTS)
) u_commit_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .slot_phase             (slot_phase),
    .fence_scheduled        (fence_scheduled),
    .commit_csr_dropped_edge(commit_csr_dropped_edge),
    .commit_fill_issue      (issue),
    .commit_edge_granted    (edge_granted),
    .commit_first_accept    (first_accept_q),
    .commit_second_accept   (second_accept_q),
    .commit_taken_second    (taken_second_q),
    .commit_pair_ok_a       (request_aa_q),
    .commit_pair_ok_b       (request_ba_q),
    .commit_prior_pair      (prior_pair_q),
    .commit_prior_output    (prior_output_q),
    .commit_credit_one      (credit_one_q),
    .commit_credit_two      (credit_two_q),
    .commit_ready           (form_ready_q),
    .commit_ready_taken     (form_ready_taken_q)
);
