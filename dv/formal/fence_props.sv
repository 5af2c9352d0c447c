// Fence proof wrapper

module chx_fence_props
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 2
) (
    input logic                  clk,
    input cfg_t                  cfg,
    input logic     [NPORTS-1:0] cfg_admin_enable,
    input rx_link_t [NPORTS-1:0] rx_fence_link,
    input logic     [NPORTS-1:0] track_fence_round_done,
    input logic     [NPORTS-1:0] slot_fence_idle_in,
    input logic     [NPORTS-1:0] slot_fence_idle_out
);

  localparam int unsigned SLOT_CYCLES = 2 ** PHASE_W;
  localparam int unsigned LOW_RUN_W = $clog2(SLOT_CYCLES + 1);

  typedef logic [LOW_RUN_W-1:0] low_run_t;

  // Reset in the first cycle only
  // The proof starts from the initial value of this flop.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Slot phase as slot_ctl counts it
  phase_t slot_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase <= '0;
    end else begin
      slot_phase <= slot_phase + phase_t'(1);
    end
  end

  fence_state_e [NPORTS-1:0] fence_state;
  logic         [NPORTS-1:0] fence_scheduled;
  logic         [NPORTS-1:0] fence_resync_start;
  logic         [NPORTS-1:0] fence_csr_state_change;
  logic         [NPORTS-1:0] fence_csr_degraded;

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

  for (genvar port = 0; port < NPORTS; port++) begin : g_port

    fence_state_e state_q;
    low_run_t     link_low_run_q;
    logic         legal_step;

    // State one cycle back
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= FENCE_DOWN;
      end else begin
        state_q <= fence_state[port];
      end
    end

    // Consecutive cycles with link_up low, saturating at one slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_low_run_q <= '0;
      end else if (rx_fence_link[port].link_up) begin
        link_low_run_q <= '0;
      end else if (link_low_run_q != low_run_t'(SLOT_CYCLES)) begin
        link_low_run_q <= link_low_run_q + 1'b1;
      end
    end

    // Transitions of the specification's fence table
    always_comb begin
      unique case (state_q)
        FENCE_DOWN: legal_step = fence_state[port] inside {FENCE_DOWN, FENCE_RESYNC};
        FENCE_RESYNC: legal_step = fence_state[port] inside {FENCE_RESYNC, FENCE_UP, FENCE_DOWN};
        FENCE_UP: legal_step = fence_state[port] inside {FENCE_UP, FENCE_DEGRADED, FENCE_DOWN};
        FENCE_DEGRADED:
        legal_step = fence_state[port] inside {FENCE_DEGRADED, FENCE_UP, FENCE_DOWN};
      endcase
    end

    // Only legal transitions
    always_comb begin
      if (rst_n) begin
        assert (legal_step);
      end
    end

    // Scheduled exactly in UP and DEGRADED
    always_comb begin
      if (rst_n) begin
        assert (fence_scheduled[port] == (fence_state[port] inside {FENCE_UP, FENCE_DEGRADED}));
      end
    end

    // Out of the scheduled set one slot after link_up falls
    always_comb begin
      if (rst_n && link_low_run_q == low_run_t'(SLOT_CYCLES)) begin
        assert (fence_state[port] == FENCE_DOWN && !fence_scheduled[port]);
      end
    end

  end

endmodule
