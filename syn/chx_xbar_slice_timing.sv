// Timing wrapper of one crossbar output slice

// The module keeps the house prefix while the file keeps the wrapper's file name
// verilog_lint: waive module-filename
module chx_xbar_slice_timing
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  phase_t                   slot_phase,
    input  word_t       [NPORTS-1:0] rx_xbar_word,
    input  rx_payload_t [NPORTS-1:0] rx_xbar_payload,
    input  route_t                   slot_slice_route,
    input  logic                     slot_slice_forward,
    input  logic        [NPORTS-1:0] fence_xbar_degraded,
    output word_t                    slice_tx_word,
    output logic                     slice_tx_forward,
    output port_t                    slice_tx_source,
    output class_t                   slice_tx_class,
    output marks_t                   slice_tx_marks
);

  route_t [NPORTS-1:0] slot_xbar_route;
  logic   [NPORTS-1:0] slot_xbar_forward;
  // Only output 0 is taken
  /* verilator lint_off UNUSEDSIGNAL */
  word_t  [NPORTS-1:0] xbar_tx_word;
  logic   [NPORTS-1:0] xbar_tx_forward;
  port_t  [NPORTS-1:0] xbar_tx_source;
  class_t [NPORTS-1:0] xbar_tx_class;
  marks_t [NPORTS-1:0] xbar_tx_marks;
  /* verilator lint_on UNUSEDSIGNAL */

  // Route output 0 only; synthesis removes the other slices, whose outputs go nowhere
  always_comb begin
    slot_xbar_route      = '0;
    slot_xbar_forward    = '0;
    slot_xbar_route[0]   = slot_slice_route;
    slot_xbar_forward[0] = slot_slice_forward;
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

  // Take the slice's outputs
  always_comb begin
    slice_tx_word    = xbar_tx_word[0];
    slice_tx_forward = xbar_tx_forward[0];
    slice_tx_source  = xbar_tx_source[0];
    slice_tx_class   = xbar_tx_class[0];
    slice_tx_marks   = xbar_tx_marks[0];
  end

endmodule
