// Matching commit checker

module chx_commit_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input phase_t              slot_phase,
    input logic                auction_commit_valid,
    input logic   [NPORTS-1:0] auction_commit_assigned,
    input port_t  [NPORTS-1:0] auction_commit_output,
    input logic   [NPORTS-1:0] fence_scheduled,
    input grant_t [NPORTS-1:0] commit_grant,
    input logic                commit_grant_strobe
);

  localparam phase_t STROBE_PHASE = 2'd3;

  // Fence mask the final grants were built with
  logic [NPORTS-1:0] fence_scheduled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_scheduled_q <= '0;
    end else begin
      fence_scheduled_q <= fence_scheduled;
    end
  end

  // Grants and matching edges per output, [output][input]
  logic [NPORTS-1:0][NPORTS-1:0] grant_to_output;
  logic [NPORTS-1:0][NPORTS-1:0] match_to_output;
  logic [NPORTS-1:0]             grant_port_known;

  always_comb begin
    grant_to_output = '0;
    match_to_output = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        grant_to_output[output_port][input_port] = commit_grant[input_port].valid
            && commit_grant[input_port].port == port_t'(output_port);
        match_to_output[output_port][input_port] = auction_commit_assigned[input_port]
            && auction_commit_output[input_port] == port_t'(output_port);
      end
    end
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      grant_port_known[input_port] = 1'b0;
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        grant_port_known[input_port] = grant_port_known[input_port]
            || (grant_to_output[output_port][input_port] && fence_scheduled_q[output_port]);
      end
    end
  end

  // Strobe phases
  assert property (@(posedge clk) disable iff (!rst_n)
      auction_commit_valid |-> slot_phase == STROBE_PHASE)
  else $error("commit: matching strobe in phase %0d", slot_phase);

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_grant_strobe |-> slot_phase == STROBE_PHASE)
  else $error("commit: grant strobe in phase %0d", slot_phase);

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_output

    // Partial permutation
    assert property (@(posedge clk) disable iff (!rst_n) commit_grant_strobe |-> $onehot0(
        grant_to_output[output_port]
    ))
    else
      $error("commit: output %0d granted to inputs %b", output_port, grant_to_output[output_port]);

    // The auction hands over an assignment
    assert property (@(posedge clk) disable iff (!rst_n) auction_commit_valid |-> $onehot0(
        match_to_output[output_port]
    ))
    else
      $error(
          "commit: matching gives output %0d to inputs %b",
          output_port,
          match_to_output[output_port]
      );

  end

  for (genvar input_port = 0; input_port < NPORTS; input_port++) begin : g_input

    // Scheduled ports only
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_grant_strobe && commit_grant[input_port].valid
        |-> fence_scheduled_q[input_port] && grant_port_known[input_port])
    else
      $error(
          "commit: input %0d granted output %0d with scheduled mask %b",
          input_port,
          commit_grant[input_port].port,
          fence_scheduled_q
      );

  end

endmodule

bind chx_commit chx_commit_checker #(
    .NPORTS(NPORTS)
) u_commit_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .slot_phase             (slot_phase),
    .auction_commit_valid   (auction_commit_info.valid),
    .auction_commit_assigned(auction_commit_assigned),
    .auction_commit_output  (auction_commit_output),
    .fence_scheduled        (fence_scheduled),
    .commit_grant           (commit_grant),
    .commit_grant_strobe    (commit_grant_strobe)
);
