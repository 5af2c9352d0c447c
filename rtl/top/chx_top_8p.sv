// Churu-XBAR 8-port build

module chx_top_8p
  import chx_pkg::*;
#(
    localparam int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORTS-1:0] pcs_rx_valid,
    input logic [NPORTS-1:0] pcs_rx_sop,
    input logic [NPORTS-1:0] pcs_rx_error,
    input logic [NPORTS-1:0] pcs_rx_link_up,
    input logic [NPORTS-1:0][WORD_W-1:0] pcs_rx_data,
    output logic [NPORTS-1:0] pcs_tx_valid,
    output logic [NPORTS-1:0] pcs_tx_sop,
    output logic [NPORTS-1:0][WORD_W-1:0] pcs_tx_data,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_STRB_W-1:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic irq,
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

  chx_top #(
      .NPORTS(NPORTS)
  ) u_top (
      .clk               (clk),
      .rst_n             (rst_n),
      .pcs_rx_valid      (pcs_rx_valid),
      .pcs_rx_sop        (pcs_rx_sop),
      .pcs_rx_error      (pcs_rx_error),
      .pcs_rx_link_up    (pcs_rx_link_up),
      .pcs_rx_data       (pcs_rx_data),
      .pcs_tx_valid      (pcs_tx_valid),
      .pcs_tx_sop        (pcs_tx_sop),
      .pcs_tx_data       (pcs_tx_data),
      .apb_paddr         (apb_paddr),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .trace_valid       (trace_valid),
      .trace_slot        (trace_slot),
      .trace_context     (trace_context),
      .trace_converged   (trace_converged),
      .trace_epsilon     (trace_epsilon),
      .trace_match_valid (trace_match_valid),
      .trace_match_output(trace_match_output),
      .trace_match_weight(trace_match_weight),
      .trace_grant_valid (trace_grant_valid),
      .trace_grant_output(trace_grant_output),
      .trace_grant_class (trace_grant_class)
  );

endmodule
