// Slot controller proof environment

module chx_slot_ctl_env
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS  = 2,
    // Highest loop latency the environment sets, from L_MIN
    parameter int unsigned L_LIMIT = L_MAX
) (
    input  logic                  clk,
    input  cfg_t                  cfg,
    input  rx_cell_t [NPORTS-1:0] rx_slot_cell,
    input  grant_t   [NPORTS-1:0] commit_slot_grant,
    input  logic     [NPORTS-1:0] fence_scheduled,
    output logic                  rst_n,
    output phase_t                slot_phase,
    output slot_t                 slot_count,
    output logic                  commit_grant_strobe,
    output answer_t  [NPORTS-1:0] slot_answer,
    output logic                  slot_answer_strobe,
    output logic                  slot_none_in_flight,
    output latency_t              loop_latency_q
);

  localparam phase_t PHASE_STROBE = phase_t'(CELL_WORDS - 1);

  // Reset in the first cycle only
  // The proof starts from the initial value of this flop.
  logic reset_released = 1'b0;

  always_ff @(posedge clk) begin
    reset_released <= 1'b1;
  end

  always_comb begin
    rst_n = reset_released;
  end

  route_t       [NPORTS-1:0] slot_xbar_route;
  logic         [NPORTS-1:0] slot_xbar_forward;
  slot_events_t [NPORTS-1:0] slot_csr_events;
  logic         [NPORTS-1:0] slot_fence_idle_in;
  logic         [NPORTS-1:0] slot_fence_idle_out;

  // Strobe commit in the last phase of every slot
  always_comb begin
    commit_grant_strobe = rst_n && slot_phase == PHASE_STROBE;
  end

  chx_slot_ctl #(
      .NPORTS(NPORTS)
  ) u_slot_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .cfg_latency_apply  (1'b0),
      .slot_phase         (slot_phase),
      .slot_count         (slot_count),
      .rx_slot_cell       (rx_slot_cell),
      .commit_slot_grant  (commit_slot_grant),
      .commit_grant_strobe(commit_grant_strobe),
      .fence_scheduled    (fence_scheduled),
      .slot_xbar_route    (slot_xbar_route),
      .slot_xbar_forward  (slot_xbar_forward),
      .slot_answer        (slot_answer),
      .slot_answer_strobe (slot_answer_strobe),
      .slot_csr_events    (slot_csr_events),
      .slot_fence_idle_in (slot_fence_idle_in),
      .slot_fence_idle_out(slot_fence_idle_out),
      .slot_none_in_flight(slot_none_in_flight)
  );

  // Capture the loop latency at reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_latency_q <= cfg.loop_latency;
    end
  end

  // Grants per output, [output][input]
  logic [NPORTS-1:0][NPORTS-1:0] grant_to_output;

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        grant_to_output[output_port][input_port] = commit_slot_grant[input_port].valid
            && commit_slot_grant[input_port].port == port_t'(output_port);
      end
    end
  end

  // Commit's grant sets and a fixed latency
  always_comb begin
    if (rst_n) begin
      assume (cfg.loop_latency == loop_latency_q);
      assume (loop_latency_q >= latency_t'(L_MIN));
      assume (loop_latency_q <= latency_t'(L_LIMIT));
      for (int unsigned port = 0; port < NPORTS; port++) begin
        assume ((grant_to_output[port] & (grant_to_output[port] - 1'b1)) == '0);
        assume (!commit_slot_grant[port].valid || int'(commit_slot_grant[port].port) < NPORTS);
      end
    end
  end

endmodule
