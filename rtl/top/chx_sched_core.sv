// Scheduler core

module chx_sched_core
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input cfg_t cfg,
    input cfg_t cfg_staged,
    input logic cfg_apply,
    input logic cfg_latency_apply,
    input logic [NPORTS-1:0] cfg_admin_enable,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_credit_limit,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_staged_credit_limit,

    // Slot grid
    output phase_t slot_phase,
    output slot_t  slot_count,

    // From the receive links
    input rx_cell_t [NPORTS-1:0] rx_slot_cell,
    input report_t [NPORTS-1:0] rx_track_report_a,
    input report_t [NPORTS-1:0] rx_track_report_b,
    input logic [NPORTS-1:0] rx_credit_freed_valid,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] rx_credit_freed,
    input rx_link_t [NPORTS-1:0] rx_fence_link,

    // To the crossbar and transmit links
    output route_t [NPORTS-1:0] slot_xbar_route,
    output logic [NPORTS-1:0] slot_xbar_forward,
    output fence_state_e [NPORTS-1:0] fence_state,
    output logic [NPORTS-1:0] fence_xbar_degraded,
    output grant_t [NPORTS-1:0] commit_grant,
    output logic commit_grant_strobe,
    output credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_delivered,
    output credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_freed,

    // Status and counter events
    output logic slot_none_in_flight,
    output slot_events_t [NPORTS-1:0] slot_csr_events,
    output track_events_t [NPORTS-1:0] track_csr_events,
    output logic [NPORTS-1:0] credit_csr_freed_refused,
    output logic [NPORTS-1:0] commit_csr_dropped_edge,
    output logic commit_csr_matching,
    output logic commit_csr_converged,
    output logic auction_csr_price_saturated,
    output logic [NPORTS-1:0] fence_csr_state_change,
    output logic [NPORTS-1:0] fence_csr_degraded,

    // Matching trace
    output logic trace_valid,
    output slot_t trace_slot,
    output match_info_t trace_info,
    output logic [NPORTS-1:0] trace_match_valid,
    output port_t [NPORTS-1:0] trace_match_output
);

  logic [NPORTS-1:0] fence_scheduled;
  logic [NPORTS-1:0] fence_resync_start;
  logic [NPORTS-1:0] slot_fence_idle_in;
  logic [NPORTS-1:0] slot_fence_idle_out;
  answer_t [NPORTS-1:0] slot_answer;
  logic slot_answer_strobe;
  est_update_t [NPORTS-1:0] track_weight_update;
  logic [NPORTS-1:0] track_fence_round_done;
  logic [NPORTS-1:0][NCLASSES-1:0] credit_available;
  logic [NPORTS-1:0][NCLASSES-1:0] credit_available_two;
  weight_t [NPORTS-1:0][NPORTS-1:0] weight_matrix;
  pair_cells_t [NPORTS-1:0][NPORTS-1:0] weight_pair_cells;
  weight_t weight_epsilon;
  occ_t [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] weight_estimate;
  logic [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] weight_boost;
  match_info_t auction_commit_info;
  logic [NPORTS-1:0] auction_commit_assigned;
  port_t [NPORTS-1:0] auction_commit_output;

  // Degraded ports, for the restamp marks
  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      fence_xbar_degraded[port] = fence_state[port] == FENCE_DEGRADED;
    end
  end

  // Slot control
  chx_slot_ctl #(
      .NPORTS(NPORTS)
  ) u_slot_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .cfg_latency_apply  (cfg_latency_apply),
      .slot_phase         (slot_phase),
      .slot_count         (slot_count),
      .rx_slot_cell       (rx_slot_cell),
      .commit_slot_grant  (commit_grant),
      .commit_grant_strobe(commit_grant_strobe),
      .fence_scheduled    (fence_scheduled),
      .slot_xbar_route    (slot_xbar_route),
      .slot_xbar_forward  (slot_xbar_forward),
      .slot_answer        (slot_answer),
      .slot_answer_strobe (slot_answer_strobe),
      .slot_csr_events    (slot_csr_events),
      .slot_fence_idle_in (slot_fence_idle_in),
      .slot_fence_idle_out(slot_fence_idle_out),
      .slot_none_in_flight(slot_none_in_flight)
  );

  // Port fencing
  chx_fence #(
      .NPORTS(NPORTS)
  ) u_fence (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slot_phase            (slot_phase),
      .cfg                   (cfg),
      .cfg_admin_enable      (cfg_admin_enable),
      .rx_fence_link         (rx_fence_link),
      .track_fence_round_done(track_fence_round_done),
      .slot_fence_idle_in    (slot_fence_idle_in),
      .slot_fence_idle_out   (slot_fence_idle_out),
      .fence_state           (fence_state),
      .fence_scheduled       (fence_scheduled),
      .fence_resync_start    (fence_resync_start),
      .fence_csr_state_change(fence_csr_state_change),
      .fence_csr_degraded    (fence_csr_degraded)
  );

  // VOQ tracking
  chx_req_track #(
      .NPORTS(NPORTS)
  ) u_req_track (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slot_phase            (slot_phase),
      .slot_count            (slot_count),
      .cfg_staged            (cfg_staged),
      .cfg_apply             (cfg_apply),
      .rx_track_report_a     (rx_track_report_a),
      .rx_track_report_b     (rx_track_report_b),
      .slot_answer           (slot_answer),
      .slot_answer_strobe    (slot_answer_strobe),
      .commit_slot_grant     (commit_grant),
      .commit_grant_strobe   (commit_grant_strobe),
      .fence_resync_start    (fence_resync_start),
      .track_weight_update   (track_weight_update),
      .track_fence_round_done(track_fence_round_done),
      .track_csr_events      (track_csr_events)
  );

  // Weights and epsilon
  chx_weight #(
      .NPORTS(NPORTS)
  ) u_weight (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .cfg_staged         (cfg_staged),
      .cfg_apply          (cfg_apply),
      .track_weight_update(track_weight_update),
      .credit_available   (credit_available),
      .fence_scheduled    (fence_scheduled),
      .weight_matrix      (weight_matrix),
      .weight_pair_cells  (weight_pair_cells),
      .weight_epsilon     (weight_epsilon),
      .weight_estimate    (weight_estimate),
      .weight_boost       (weight_boost)
  );

  // Interleaved auction
  chx_auction #(
      .NPORTS(NPORTS)
  ) u_auction (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slot_phase                 (slot_phase),
      .slot_count                 (slot_count),
      .weight_matrix              (weight_matrix),
      .weight_pair_cells          (weight_pair_cells),
      .weight_epsilon             (weight_epsilon),
      .fence_scheduled            (fence_scheduled),
      .auction_commit_info        (auction_commit_info),
      .auction_commit_assigned    (auction_commit_assigned),
      .auction_commit_output      (auction_commit_output),
      .auction_csr_price_saturated(auction_csr_price_saturated)
  );

  // Commit and fill
  chx_commit #(
      .NPORTS(NPORTS)
  ) u_commit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slot_phase             (slot_phase),
      .slot_count             (slot_count),
      .auction_commit_info    (auction_commit_info),
      .auction_commit_assigned(auction_commit_assigned),
      .auction_commit_output  (auction_commit_output),
      .weight_estimate        (weight_estimate),
      .weight_boost           (weight_boost),
      .credit_available       (credit_available),
      .credit_available_two   (credit_available_two),
      .fence_scheduled        (fence_scheduled),
      .commit_grant           (commit_grant),
      .commit_grant_strobe    (commit_grant_strobe),
      .commit_csr_dropped_edge(commit_csr_dropped_edge),
      .commit_csr_matching    (commit_csr_matching),
      .commit_csr_converged   (commit_csr_converged),
      .trace_valid            (trace_valid),
      .trace_slot             (trace_slot),
      .trace_info             (trace_info),
      .trace_match_valid      (trace_match_valid),
      .trace_match_output     (trace_match_output)
  );

  // Output credit
  chx_credit #(
      .NPORTS(NPORTS)
  ) u_credit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_credit_limit        (cfg_credit_limit),
      .cfg_staged_credit_limit (cfg_staged_credit_limit),
      .cfg_apply               (cfg_apply),
      .commit_slot_grant       (commit_grant),
      .commit_grant_strobe     (commit_grant_strobe),
      .slot_answer             (slot_answer),
      .slot_answer_strobe      (slot_answer_strobe),
      .rx_credit_freed_valid   (rx_credit_freed_valid),
      .rx_credit_freed         (rx_credit_freed),
      .credit_available        (credit_available),
      .credit_available_two    (credit_available_two),
      .credit_tx_delivered     (credit_tx_delivered),
      .credit_tx_freed         (credit_tx_freed),
      .credit_csr_freed_refused(credit_csr_freed_refused)
  );

endmodule
