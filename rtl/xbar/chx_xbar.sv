// Crossbar

module chx_xbar
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                     clk,
    // The bound checker samples rst_n in its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  phase_t                   slot_phase,
    input  word_t       [NPORTS-1:0] rx_xbar_word,
    input  rx_payload_t [NPORTS-1:0] rx_xbar_payload,
    input  route_t      [NPORTS-1:0] slot_xbar_route,
    input  logic        [NPORTS-1:0] slot_xbar_forward,
    input  logic        [NPORTS-1:0] fence_xbar_degraded,
    output word_t       [NPORTS-1:0] xbar_tx_word,
    output logic        [NPORTS-1:0] xbar_tx_forward,
    output port_t       [NPORTS-1:0] xbar_tx_source,
    output class_t      [NPORTS-1:0] xbar_tx_class,
    output marks_t      [NPORTS-1:0] xbar_tx_marks
);

  // One mux, select pair and restamp per output
  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_output
    chx_xbar_output #(
        .NPORTS(NPORTS)
    ) u_output (
        .clk                (clk),
        .rst_n              (rst_n),
        .slot_phase         (slot_phase),
        .rx_xbar_word       (rx_xbar_word),
        .rx_xbar_payload    (rx_xbar_payload),
        .fence_xbar_degraded(fence_xbar_degraded),
        .slot_xbar_route    (slot_xbar_route[output_port]),
        .slot_xbar_forward  (slot_xbar_forward[output_port]),
        .xbar_tx_word       (xbar_tx_word[output_port]),
        .xbar_tx_forward    (xbar_tx_forward[output_port]),
        .xbar_tx_source     (xbar_tx_source[output_port]),
        .xbar_tx_class      (xbar_tx_class[output_port]),
        .xbar_tx_marks      (xbar_tx_marks[output_port])
    );
  end

endmodule
