// Fence progress checker

module chx_fence_formal_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input rx_link_t     [NPORTS-1:0] rx_fence_link,
    input fence_state_e [NPORTS-1:0] fence_state,
    input logic         [NPORTS-1:0] fence_scheduled
);

  localparam int unsigned SLOT_CYCLES = 2 ** PHASE_W;
  localparam int unsigned LOW_RUN_W = $clog2(SLOT_CYCLES + 1);

  typedef logic [LOW_RUN_W-1:0] low_run_t;

  for (genvar port = 0; port < NPORTS; port++) begin : g_port

    // Consecutive cycles with link_up low, saturating at one slot
    low_run_t link_low_run_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_low_run_q <= '0;
      end else if (rx_fence_link[port].link_up) begin
        link_low_run_q <= '0;
      end else if (link_low_run_q != low_run_t'(SLOT_CYCLES)) begin
        link_low_run_q <= link_low_run_q + 1'b1;
      end
    end

    // Out of the scheduled set one slot after link_up falls
    assert property (@(posedge clk) disable iff (!rst_n)
        link_low_run_q == low_run_t'(SLOT_CYCLES)
        |-> fence_state[port] == FENCE_DOWN && !fence_scheduled[port])
    else
      $error(
          "fence port %0d: link down for a slot, state %s, scheduled %0b",
          port,
          fence_state[port].name(),
          fence_scheduled[port]
      );

  end

endmodule

bind chx_fence chx_fence_formal_checker #(
    .NPORTS(NPORTS)
) u_fence_formal_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_fence_link  (rx_fence_link),
    .fence_state    (fence_state),
    .fence_scheduled(fence_scheduled)
);
