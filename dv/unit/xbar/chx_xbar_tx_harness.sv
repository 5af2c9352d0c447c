// Crossbar and transmit links under test

module chx_xbar_tx_harness
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  phase_t                                             slot_phase,
    input  slot_t                                              slot_count,
    input  latency_t                                           loop_latency,
    input  word_t       [NPORTS-1:0]                           rx_xbar_word,
    input  rx_payload_t [NPORTS-1:0]                           rx_xbar_payload,
    input  route_t      [NPORTS-1:0]                           slot_xbar_route,
    input  logic        [NPORTS-1:0]                           slot_xbar_forward,
    input  logic        [NPORTS-1:0]                           fence_xbar_degraded,
    input  grant_t      [NPORTS-1:0]                           commit_tx_grant,
    input  logic                                               commit_grant_strobe,
    input  credit_t     [NPORTS-1:0][            NCLASSES-1:0] credit_tx_delivered,
    input  credit_t     [NPORTS-1:0][            NCLASSES-1:0] credit_tx_freed,
    input  logic        [NPORTS-1:0][$bits(fence_state_e)-1:0] fence_tx_state,
    output logic        [NPORTS-1:0]                           pcs_tx_valid,
    output logic        [NPORTS-1:0]                           pcs_tx_sop,
    output word_t       [NPORTS-1:0]                           pcs_tx_data
);

  cfg_t cfg;
  word_t [NPORTS-1:0] xbar_tx_word;
  logic [NPORTS-1:0] xbar_tx_forward;
  port_t [NPORTS-1:0] xbar_tx_source;
  class_t [NPORTS-1:0] xbar_tx_class;
  marks_t [NPORTS-1:0] xbar_tx_marks;

  // Configuration with the loop latency only
  always_comb begin
    cfg = '0;
    cfg.loop_latency = loop_latency;
  end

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

  for (genvar port = 0; port < NPORTS; port++) begin : g_tx
    chx_link_tx u_link_tx (
        .clk                (clk),
        .rst_n              (rst_n),
        .slot_phase         (slot_phase),
        .slot_count         (slot_count),
        .cfg                (cfg),
        .xbar_tx_word       (xbar_tx_word[port]),
        .xbar_tx_forward    (xbar_tx_forward[port]),
        .xbar_tx_source     (xbar_tx_source[port]),
        .xbar_tx_class      (xbar_tx_class[port]),
        .xbar_tx_marks      (xbar_tx_marks[port]),
        .commit_tx_grant    (commit_tx_grant[port]),
        .commit_grant_strobe(commit_grant_strobe),
        .credit_tx_delivered(credit_tx_delivered[port]),
        .credit_tx_freed    (credit_tx_freed[port]),
        .fence_tx_state     (fence_state_e'(fence_tx_state[port])),
        .pcs_tx_valid       (pcs_tx_valid[port]),
        .pcs_tx_sop         (pcs_tx_sop[port]),
        .pcs_tx_data        (pcs_tx_data[port])
    );
  end

endmodule
