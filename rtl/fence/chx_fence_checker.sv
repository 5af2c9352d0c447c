// Port fence checker

module chx_fence_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input phase_t                    slot_phase,
    input fence_state_e [NPORTS-1:0] fence_state,
    input logic         [NPORTS-1:0] fence_scheduled,
    input logic         [NPORTS-1:0] fence_resync_start,
    input logic         [NPORTS-1:0] fence_csr_state_change,
    input logic         [NPORTS-1:0] fence_csr_degraded
);

  localparam phase_t SHOW_PHASE = 2'd1;

  for (genvar port = 0; port < NPORTS; port++) begin : g_port

    fence_state_e state_q;
    logic legal_step;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= FENCE_DOWN;
      end else begin
        state_q <= fence_state[port];
      end
    end

    // Allowed transitions
    always_comb begin
      unique case (state_q)
        FENCE_DOWN: legal_step = fence_state[port] inside {FENCE_DOWN, FENCE_RESYNC};
        FENCE_RESYNC: legal_step = fence_state[port] inside {FENCE_RESYNC, FENCE_UP, FENCE_DOWN};
        FENCE_UP: legal_step = fence_state[port] inside {FENCE_UP, FENCE_DEGRADED, FENCE_DOWN};
        FENCE_DEGRADED:
        legal_step = fence_state[port] inside {FENCE_DEGRADED, FENCE_UP, FENCE_DOWN};
      endcase
    end

    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fence_state[port]))
    else $error("fence port %0d: state unknown", port);

    assert property (@(posedge clk) disable iff (!rst_n) legal_step)
    else
      $error(
          "fence port %0d: illegal step from %s to %s",
          port,
          state_q.name(),
          fence_state[port].name()
      );

    // One decision a slot
    assert property (@(posedge clk) disable iff (!rst_n)
        fence_state[port] != state_q |-> slot_phase == SHOW_PHASE)
    else
      $error(
          "fence port %0d: state moved to %s in phase %0d",
          port,
          fence_state[port].name(),
          slot_phase
      );

    // Scheduled set and pulses
    assert property (@(posedge clk) disable iff (!rst_n)
        fence_scheduled[port] == (fence_state[port] inside {FENCE_UP, FENCE_DEGRADED}))
    else
      $error(
          "fence port %0d: scheduled %0b in state %s",
          port,
          fence_scheduled[port],
          fence_state[port].name()
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        fence_csr_state_change[port] == (fence_state[port] != state_q))
    else
      $error(
          "fence port %0d: state change pulse %0b from %s to %s",
          port,
          fence_csr_state_change[port],
          state_q.name(),
          fence_state[port].name()
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        fence_resync_start[port]
        |-> fence_state[port] == FENCE_RESYNC && fence_csr_state_change[port])
    else $error("fence port %0d: resync start in state %s", port, fence_state[port].name());

    assert property (@(posedge clk) disable iff (!rst_n)
        fence_csr_degraded[port]
        |-> fence_state[port] == FENCE_DEGRADED && fence_csr_state_change[port])
    else $error("fence port %0d: degraded pulse in state %s", port, fence_state[port].name());

  end

endmodule

bind chx_fence chx_fence_checker #(
    .NPORTS(NPORTS)
) u_fence_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .slot_phase            (slot_phase),
    .fence_state           (fence_state),
    .fence_scheduled       (fence_scheduled),
    .fence_resync_start    (fence_resync_start),
    .fence_csr_state_change(fence_csr_state_change),
    .fence_csr_degraded    (fence_csr_degraded)
);
