// Port fence

module chx_fence
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                      clk,
    // The bound checker samples rst_n in its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  phase_t                    slot_phase,
    // Only fence_on_degrade concerns the fence.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NPORTS-1:0] cfg_admin_enable,
    input  rx_link_t     [NPORTS-1:0] rx_fence_link,
    input  logic         [NPORTS-1:0] track_fence_round_done,
    input  logic         [NPORTS-1:0] slot_fence_idle_in,
    input  logic         [NPORTS-1:0] slot_fence_idle_out,
    output fence_state_e [NPORTS-1:0] fence_state,
    output logic         [NPORTS-1:0] fence_scheduled,
    output logic         [NPORTS-1:0] fence_resync_start,
    output logic         [NPORTS-1:0] fence_csr_state_change,
    output logic         [NPORTS-1:0] fence_csr_degraded
);

  localparam int unsigned GOOD_RUN_W = $clog2(GOOD_HDR_TO_RESYNC + 1);

  // The link status of a slot is registered at the start of the slot, so
  // every port decides in phase 0 and shows its new state from phase 1.
  localparam phase_t DECIDE_PHASE = 2'd0;

  typedef logic [GOOD_RUN_W-1:0] good_run_t;

  logic decide;

  assign decide = slot_phase == DECIDE_PHASE;

  for (genvar port = 0; port < NPORTS; port++) begin : g_port

    fence_state_e state_q;
    fence_state_e state_next;
    good_run_t good_run_q;
    good_run_t good_run_next;
    logic freed_seen_q;
    logic link_lost;
    logic resync_ready;
    logic resync_start_q;
    logic state_change_q;
    logic degraded_entry_q;

    // Good headers in consecutive slots
    always_comb begin
      if (!rx_fence_link[port].good_header) begin
        good_run_next = '0;
      end else if (good_run_q == good_run_t'(GOOD_HDR_TO_RESYNC)) begin
        good_run_next = good_run_q;
      end else begin
        good_run_next = good_run_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        good_run_q <= '0;
      end else if (decide) begin
        good_run_q <= good_run_next;
      end
    end

    // Freed counts since RESYNC
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        freed_seen_q <= 1'b0;
      end else if (decide) begin
        freed_seen_q <= state_q == FENCE_RESYNC
            && (freed_seen_q || rx_fence_link[port].good_header);
      end
    end

    // Transition conditions
    always_comb begin
      link_lost = !cfg_admin_enable[port] || !rx_fence_link[port].link_up
          || rx_fence_link[port].framing_lost || rx_fence_link[port].header_lost;
      resync_ready = track_fence_round_done[port]
          && (freed_seen_q || rx_fence_link[port].good_header)
          && slot_fence_idle_in[port] && slot_fence_idle_out[port];
    end

    // Next state
    always_comb begin
      state_next = state_q;
      unique case (state_q)
        FENCE_DOWN: begin
          if (!link_lost && good_run_next == good_run_t'(GOOD_HDR_TO_RESYNC)) begin
            state_next = FENCE_RESYNC;
          end
        end
        FENCE_RESYNC: begin
          if (link_lost) begin
            state_next = FENCE_DOWN;
          end else if (resync_ready) begin
            state_next = FENCE_UP;
          end
        end
        FENCE_UP: begin
          if (link_lost) begin
            state_next = FENCE_DOWN;
          end else if (rx_fence_link[port].window_bad) begin
            state_next = FENCE_DEGRADED;
          end
        end
        FENCE_DEGRADED: begin
          if (link_lost || (cfg.fence_on_degrade && rx_fence_link[port].window_bad)) begin
            state_next = FENCE_DOWN;
          end else if (rx_fence_link[port].window_good) begin
            state_next = FENCE_UP;
          end
        end
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= FENCE_DOWN;
      end else if (decide) begin
        state_q <= state_next;
      end
    end

    // Transition pulses
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resync_start_q   <= 1'b0;
        state_change_q   <= 1'b0;
        degraded_entry_q <= 1'b0;
      end else begin
        resync_start_q   <= decide && state_q != FENCE_RESYNC && state_next == FENCE_RESYNC;
        state_change_q   <= decide && state_next != state_q;
        degraded_entry_q <= decide && state_q != FENCE_DEGRADED && state_next == FENCE_DEGRADED;
      end
    end

    assign fence_state[port] = state_q;
    assign fence_scheduled[port] = state_q == FENCE_UP || state_q == FENCE_DEGRADED;
    assign fence_resync_start[port] = resync_start_q;
    assign fence_csr_state_change[port] = state_change_q;
    assign fence_csr_degraded[port] = degraded_entry_q;

  end

endmodule
