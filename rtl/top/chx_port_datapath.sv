// Port datapath

module chx_port_datapath
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic   clk,
    input logic   rst_n,
    // Transmit links leave reset one edge ahead of rst_n.
    input logic   rst_tx_n,
    input phase_t slot_phase,
    input slot_t  slot_count,
    input cfg_t   cfg,

    input  logic  [NPORTS-1:0] pcs_rx_valid,
    input  logic  [NPORTS-1:0] pcs_rx_sop,
    input  logic  [NPORTS-1:0] pcs_rx_error,
    input  logic  [NPORTS-1:0] pcs_rx_link_up,
    input  word_t [NPORTS-1:0] pcs_rx_data,
    output logic  [NPORTS-1:0] pcs_tx_valid,
    output logic  [NPORTS-1:0] pcs_tx_sop,
    output word_t [NPORTS-1:0] pcs_tx_data,

    output rx_cell_t [NPORTS-1:0] rx_slot_cell,
    output report_t [NPORTS-1:0] rx_track_report_a,
    output report_t [NPORTS-1:0] rx_track_report_b,
    output logic [NPORTS-1:0] rx_credit_freed_valid,
    output credit_t [NPORTS-1:0][NCLASSES-1:0] rx_credit_freed,
    output rx_link_t [NPORTS-1:0] rx_fence_link,
    output rx_events_t [NPORTS-1:0] rx_csr_events,

    input route_t [NPORTS-1:0] slot_xbar_route,
    input logic [NPORTS-1:0] slot_xbar_forward,
    input logic [NPORTS-1:0] fence_xbar_degraded,
    input fence_state_e [NPORTS-1:0] fence_state,
    input grant_t [NPORTS-1:0] commit_grant,
    input logic commit_grant_strobe,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_delivered,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_freed
);

  word_t       [NPORTS-1:0] rx_xbar_word;
  rx_payload_t [NPORTS-1:0] rx_xbar_payload;
  word_t       [NPORTS-1:0] xbar_tx_word;
  logic        [NPORTS-1:0] xbar_tx_forward;
  port_t       [NPORTS-1:0] xbar_tx_source;
  class_t      [NPORTS-1:0] xbar_tx_class;
  marks_t      [NPORTS-1:0] xbar_tx_marks;

  // Receive links
  for (genvar port = 0; port < NPORTS; port++) begin : g_rx
    chx_link_rx u_link_rx (
        .clk                  (clk),
        .rst_n                (rst_n),
        .slot_phase           (slot_phase),
        .cfg                  (cfg),
        .pcs_rx_valid         (pcs_rx_valid[port]),
        .pcs_rx_sop           (pcs_rx_sop[port]),
        .pcs_rx_error         (pcs_rx_error[port]),
        .pcs_rx_link_up       (pcs_rx_link_up[port]),
        .pcs_rx_data          (pcs_rx_data[port]),
        .rx_xbar_word         (rx_xbar_word[port]),
        .rx_xbar_payload      (rx_xbar_payload[port]),
        .rx_slot_cell         (rx_slot_cell[port]),
        .rx_track_report_a    (rx_track_report_a[port]),
        .rx_track_report_b    (rx_track_report_b[port]),
        .rx_credit_freed_valid(rx_credit_freed_valid[port]),
        .rx_credit_freed      (rx_credit_freed[port]),
        .rx_fence_link        (rx_fence_link[port]),
        .rx_csr_events        (rx_csr_events[port])
    );
  end

  // Crossbar
  chx_xbar #(
      .NPORTS(NPORTS)
  ) u_xbar (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_phase         (slot_phase),
      .rx_xbar_word       (rx_xbar_word),
      .rx_xbar_payload    (rx_xbar_payload),
      .slot_xbar_route    (slot_xbar_route),
      .slot_xbar_forward  (slot_xbar_forward),
      .fence_xbar_degraded(fence_xbar_degraded),
      .xbar_tx_word       (xbar_tx_word),
      .xbar_tx_forward    (xbar_tx_forward),
      .xbar_tx_source     (xbar_tx_source),
      .xbar_tx_class      (xbar_tx_class),
      .xbar_tx_marks      (xbar_tx_marks)
  );

  // Transmit links
  for (genvar port = 0; port < NPORTS; port++) begin : g_tx
    chx_link_tx u_link_tx (
        .clk                (clk),
        .rst_n              (rst_tx_n),
        .slot_phase         (slot_phase),
        .slot_count         (slot_count),
        .cfg                (cfg),
        .xbar_tx_word       (xbar_tx_word[port]),
        .xbar_tx_forward    (xbar_tx_forward[port]),
        .xbar_tx_source     (xbar_tx_source[port]),
        .xbar_tx_class      (xbar_tx_class[port]),
        .xbar_tx_marks      (xbar_tx_marks[port]),
        .commit_tx_grant    (commit_grant[port]),
        .commit_grant_strobe(commit_grant_strobe),
        .credit_tx_delivered(credit_tx_delivered[port]),
        .credit_tx_freed    (credit_tx_freed[port]),
        .fence_tx_state     (fence_state[port]),
        .pcs_tx_valid       (pcs_tx_valid[port]),
        .pcs_tx_sop         (pcs_tx_sop[port]),
        .pcs_tx_data        (pcs_tx_data[port])
    );
  end

endmodule
