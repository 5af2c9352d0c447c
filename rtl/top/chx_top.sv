// Churu-XBAR top level

module chx_top
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,

    // PCS receive
    input logic [NPORTS-1:0] pcs_rx_valid,
    input logic [NPORTS-1:0] pcs_rx_sop,
    input logic [NPORTS-1:0] pcs_rx_error,
    input logic [NPORTS-1:0] pcs_rx_link_up,
    input logic [NPORTS-1:0][WORD_W-1:0] pcs_rx_data,

    // PCS transmit
    output logic [NPORTS-1:0] pcs_tx_valid,
    output logic [NPORTS-1:0] pcs_tx_sop,
    output logic [NPORTS-1:0][WORD_W-1:0] pcs_tx_data,

    // APB4
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_STRB_W-1:0] apb_pstrb,
    input logic [APB_PROT_W-1:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic irq,

    // Matching trace
    output logic trace_valid,
    output logic [SLOT_W-1:0] trace_slot,
    output logic [CTX_W-1:0] trace_context,
    output logic trace_converged,
    output logic [WEIGHT_W-1:0] trace_epsilon,
    output logic [NPORTS-1:0] trace_match_valid,
    output logic [NPORTS-1:0][PORT_W-1:0] trace_match_output,
    output logic [MATCH_WEIGHT_W-1:0] trace_match_weight,
    output logic [NPORTS-1:0] trace_grant_valid,
    output logic [NPORTS-1:0][PORT_W-1:0] trace_grant_output,
    output logic [NPORTS-1:0][CLASS_W-1:0] trace_grant_class
);

  logic rst_sync_n;
  logic rst_tx_n;
  cfg_t cfg;
  cfg_t cfg_staged;
  logic cfg_apply;
  logic cfg_latency_apply;
  logic [NPORTS-1:0] cfg_admin_enable;
  credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_credit_limit;
  credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_staged_credit_limit;
  phase_t slot_phase;
  slot_t slot_count;
  rx_cell_t [NPORTS-1:0] rx_slot_cell;
  report_t [NPORTS-1:0] rx_track_report_a;
  report_t [NPORTS-1:0] rx_track_report_b;
  logic [NPORTS-1:0] rx_credit_freed_valid;
  credit_t [NPORTS-1:0][NCLASSES-1:0] rx_credit_freed;
  rx_link_t [NPORTS-1:0] rx_fence_link;
  rx_events_t [NPORTS-1:0] rx_csr_events;
  route_t [NPORTS-1:0] slot_xbar_route;
  logic [NPORTS-1:0] slot_xbar_forward;
  fence_state_e [NPORTS-1:0] fence_state;
  logic [NPORTS-1:0] fence_xbar_degraded;
  grant_t [NPORTS-1:0] commit_grant;
  logic commit_grant_strobe;
  credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_delivered;
  credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_freed;
  logic slot_none_in_flight;
  slot_events_t [NPORTS-1:0] slot_csr_events;
  track_events_t [NPORTS-1:0] track_csr_events;
  logic [NPORTS-1:0] credit_csr_freed_refused;
  logic [NPORTS-1:0] commit_csr_dropped_edge;
  logic commit_csr_matching;
  logic commit_csr_converged;
  logic auction_csr_price_saturated;
  logic [NPORTS-1:0] fence_csr_state_change;
  logic [NPORTS-1:0] fence_csr_degraded;
  slot_t trace_slot_core;
  match_info_t trace_info;
  port_t [NPORTS-1:0] trace_match_port;

  // Reset release
  chx_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n),
      .rst_early_n(rst_tx_n)
  );

  // Port datapath
  chx_port_datapath #(
      .NPORTS(NPORTS)
  ) u_datapath (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .rst_tx_n             (rst_tx_n),
      .slot_phase           (slot_phase),
      .slot_count           (slot_count),
      .cfg                  (cfg),
      .pcs_rx_valid         (pcs_rx_valid),
      .pcs_rx_sop           (pcs_rx_sop),
      .pcs_rx_error         (pcs_rx_error),
      .pcs_rx_link_up       (pcs_rx_link_up),
      .pcs_rx_data          (pcs_rx_data),
      .pcs_tx_valid         (pcs_tx_valid),
      .pcs_tx_sop           (pcs_tx_sop),
      .pcs_tx_data          (pcs_tx_data),
      .rx_slot_cell         (rx_slot_cell),
      .rx_track_report_a    (rx_track_report_a),
      .rx_track_report_b    (rx_track_report_b),
      .rx_credit_freed_valid(rx_credit_freed_valid),
      .rx_credit_freed      (rx_credit_freed),
      .rx_fence_link        (rx_fence_link),
      .rx_csr_events        (rx_csr_events),
      .slot_xbar_route      (slot_xbar_route),
      .slot_xbar_forward    (slot_xbar_forward),
      .fence_xbar_degraded  (fence_xbar_degraded),
      .fence_state          (fence_state),
      .commit_grant         (commit_grant),
      .commit_grant_strobe  (commit_grant_strobe),
      .credit_tx_delivered  (credit_tx_delivered),
      .credit_tx_freed      (credit_tx_freed)
  );

  // Scheduler core
  chx_sched_core #(
      .NPORTS(NPORTS)
  ) u_sched (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .cfg                        (cfg),
      .cfg_staged                 (cfg_staged),
      .cfg_apply                  (cfg_apply),
      .cfg_latency_apply          (cfg_latency_apply),
      .cfg_admin_enable           (cfg_admin_enable),
      .cfg_credit_limit           (cfg_credit_limit),
      .cfg_staged_credit_limit    (cfg_staged_credit_limit),
      .slot_phase                 (slot_phase),
      .slot_count                 (slot_count),
      .rx_slot_cell               (rx_slot_cell),
      .rx_track_report_a          (rx_track_report_a),
      .rx_track_report_b          (rx_track_report_b),
      .rx_credit_freed_valid      (rx_credit_freed_valid),
      .rx_credit_freed            (rx_credit_freed),
      .rx_fence_link              (rx_fence_link),
      .slot_xbar_route            (slot_xbar_route),
      .slot_xbar_forward          (slot_xbar_forward),
      .fence_state                (fence_state),
      .fence_xbar_degraded        (fence_xbar_degraded),
      .commit_grant               (commit_grant),
      .commit_grant_strobe        (commit_grant_strobe),
      .credit_tx_delivered        (credit_tx_delivered),
      .credit_tx_freed            (credit_tx_freed),
      .slot_none_in_flight        (slot_none_in_flight),
      .slot_csr_events            (slot_csr_events),
      .track_csr_events           (track_csr_events),
      .credit_csr_freed_refused   (credit_csr_freed_refused),
      .commit_csr_dropped_edge    (commit_csr_dropped_edge),
      .commit_csr_matching        (commit_csr_matching),
      .commit_csr_converged       (commit_csr_converged),
      .auction_csr_price_saturated(auction_csr_price_saturated),
      .fence_csr_state_change     (fence_csr_state_change),
      .fence_csr_degraded         (fence_csr_degraded),
      .trace_valid                (trace_valid),
      .trace_slot                 (trace_slot_core),
      .trace_info                 (trace_info),
      .trace_match_valid          (trace_match_valid),
      .trace_match_output         (trace_match_port)
  );

  // Registers
  chx_csr #(
      .NPORTS(NPORTS)
  ) u_csr (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .apb_paddr                  (apb_paddr),
      .apb_psel                   (apb_psel),
      .apb_penable                (apb_penable),
      .apb_pwrite                 (apb_pwrite),
      .apb_pwdata                 (apb_pwdata),
      .apb_pstrb                  (apb_pstrb),
      .apb_pprot                  (apb_pprot),
      .apb_prdata                 (apb_prdata),
      .apb_pready                 (apb_pready),
      .apb_pslverr                (apb_pslverr),
      .slot_phase                 (slot_phase),
      .cfg                        (cfg),
      .cfg_staged                 (cfg_staged),
      .cfg_apply                  (cfg_apply),
      .cfg_admin_enable           (cfg_admin_enable),
      .cfg_credit_limit           (cfg_credit_limit),
      .cfg_staged_credit_limit    (cfg_staged_credit_limit),
      .cfg_latency_apply          (cfg_latency_apply),
      .slot_none_in_flight        (slot_none_in_flight),
      .fence_state                (fence_state),
      .rx_csr_events              (rx_csr_events),
      .slot_csr_events            (slot_csr_events),
      .track_csr_events           (track_csr_events),
      .credit_csr_freed_refused   (credit_csr_freed_refused),
      .commit_csr_dropped_edge    (commit_csr_dropped_edge),
      .commit_csr_matching        (commit_csr_matching),
      .commit_csr_converged       (commit_csr_converged),
      .auction_csr_price_saturated(auction_csr_price_saturated),
      .fence_csr_state_change     (fence_csr_state_change),
      .fence_csr_degraded         (fence_csr_degraded),
      .irq                        (irq)
  );

  // Trace fields
  always_comb begin
    trace_slot         = trace_slot_core;
    trace_context      = trace_info.context_id;
    trace_converged    = trace_info.converged;
    trace_epsilon      = trace_info.epsilon;
    trace_match_weight = trace_info.weight;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      trace_match_output[port] = trace_match_port[port];
      trace_grant_valid[port]  = commit_grant[port].valid;
      trace_grant_output[port] = commit_grant[port].port;
      trace_grant_class[port]  = commit_grant[port].cls;
    end
  end

endmodule
