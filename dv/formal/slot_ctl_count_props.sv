// Slot controller in-flight counter proof wrapper

module chx_slot_ctl_count_props
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 2,
    // Loop latencies covered by the proof, from L_MIN
    parameter int unsigned L_PROOF_MAX = 8
) (
    input logic                  clk,
    input cfg_t                  cfg,
    input rx_cell_t [NPORTS-1:0] rx_slot_cell,
    input grant_t   [NPORTS-1:0] commit_slot_grant,
    input logic     [NPORTS-1:0] fence_scheduled
);

  localparam phase_t PHASE_ANSWER = 2'd1;
  localparam int unsigned SLOT_CYCLES = 2 ** PHASE_W;
  // A grant strobed in cycle c is answered in cycle c + 4L + 2 and leaves the counters then
  localparam int unsigned DRAIN_CYCLES_MAX = SLOT_CYCLES * L_PROOF_MAX + 3;
  localparam int unsigned QUIET_W = $clog2(DRAIN_CYCLES_MAX + 1);

  typedef logic [QUIET_W-1:0] quiet_t;

  logic                  rst_n;
  phase_t                slot_phase;
  slot_t                 slot_count;
  logic                  commit_grant_strobe;
  answer_t  [NPORTS-1:0] slot_answer;
  logic                  slot_answer_strobe;
  logic                  slot_none_in_flight;
  latency_t              loop_latency_q;

  chx_slot_ctl_env #(
      .NPORTS (NPORTS),
      .L_LIMIT(L_PROOF_MAX)
  ) u_env (
      .clk                (clk),
      .cfg                (cfg),
      .rx_slot_cell       (rx_slot_cell),
      .commit_slot_grant  (commit_slot_grant),
      .fence_scheduled    (fence_scheduled),
      .rst_n              (rst_n),
      .slot_phase         (slot_phase),
      .slot_count         (slot_count),
      .commit_grant_strobe(commit_grant_strobe),
      .slot_answer        (slot_answer),
      .slot_answer_strobe (slot_answer_strobe),
      .slot_none_in_flight(slot_none_in_flight),
      .loop_latency_q     (loop_latency_q)
  );

  // Any grant in the strobed set
  logic grant_any;

  always_comb begin
    grant_any = 1'b0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      grant_any = grant_any || commit_slot_grant[input_port].valid;
    end
  end

  // Reference history: the grant sets of the last L_PROOF_MAX + 1 strobes, newest first
  grant_t [L_PROOF_MAX:0][NPORTS-1:0] strobe_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_history_q <= '0;
    end else if (commit_grant_strobe) begin
      strobe_history_q[0] <= commit_slot_grant;
      for (int unsigned entry = 1; entry <= L_PROOF_MAX; entry++) begin
        strobe_history_q[entry] <= strobe_history_q[entry-1];
      end
    end
  end

  // Ordering, nothing lost, duplicated or invented: the answer strobe of slot s
  // carries the grant strobed in slot s - L - 1, valid or not
  grant_t [NPORTS-1:0] due_grant;

  always_comb begin
    due_grant = strobe_history_q[loop_latency_q];
  end

  always_comb begin
    if (rst_n && slot_answer_strobe) begin
      for (int unsigned port = 0; port < NPORTS; port++) begin
        assert (slot_answer[port].granted == due_grant[port].valid);
        if (due_grant[port].valid) begin
          assert (slot_answer[port].port == due_grant[port].port);
          assert (slot_answer[port].cls == due_grant[port].cls);
        end
      end
    end
  end

  // Grants in flight: strobed before this cycle and not yet answered. The answer
  // strobe of phase 1 still counts the grant it answers.
  logic [NPORTS-1:0][L_PROOF_MAX:0] in_flight_as_input;
  logic [NPORTS-1:0][L_PROOF_MAX:0] in_flight_as_output;

  always_comb begin
    in_flight_as_input  = '0;
    in_flight_as_output = '0;
    for (int unsigned entry = 0; entry <= L_PROOF_MAX; entry++) begin
      if (entry < loop_latency_q || (entry == loop_latency_q && slot_phase <= PHASE_ANSWER)) begin
        for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
          in_flight_as_input[input_port][entry] = strobe_history_q[entry][input_port].valid;
          for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
            if (strobe_history_q[entry][input_port].valid
                && strobe_history_q[entry][input_port].port == port_t'(output_port)) begin
              in_flight_as_output[output_port][entry] = 1'b1;
            end
          end
        end
      end
    end
  end

  // The unit's in-flight counters count exactly the grants in flight
  logic [NPORTS-1:0][INFLIGHT_W-1:0] in_flight_input_count;
  logic [NPORTS-1:0][INFLIGHT_W-1:0] in_flight_output_count;

  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      in_flight_input_count[port]  = '0;
      in_flight_output_count[port] = '0;
      for (int unsigned entry = 0; entry <= L_PROOF_MAX; entry++) begin
        in_flight_input_count[port] = in_flight_input_count[port]
            + INFLIGHT_W'(in_flight_as_input[port][entry]);
        in_flight_output_count[port] = in_flight_output_count[port]
            + INFLIGHT_W'(in_flight_as_output[port][entry]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NPORTS; port++) begin
        assert (u_env.u_slot_ctl.inflight_in_q[port] == in_flight_input_count[port]);
        assert (u_env.u_slot_ctl.inflight_out_q[port] == in_flight_output_count[port]);
      end
    end
  end

  // In-flight counters never underflow
  always_comb begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NPORTS; port++) begin
        assert (!(u_env.u_slot_ctl.inflight_in_dec[port]
                  && !u_env.u_slot_ctl.inflight_in_inc[port]
                  && u_env.u_slot_ctl.inflight_in_q[port] == '0));
        assert (!(u_env.u_slot_ctl.inflight_out_dec[port]
                  && !u_env.u_slot_ctl.inflight_out_inc[port]
                  && u_env.u_slot_ctl.inflight_out_q[port] == '0));
      end
    end
  end

  // In-flight counters return to zero once grants stop
  quiet_t quiet_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_cycles_q <= quiet_t'(DRAIN_CYCLES_MAX);
    end else if (commit_grant_strobe && grant_any) begin
      quiet_cycles_q <= '0;
    end else if (quiet_cycles_q != quiet_t'(DRAIN_CYCLES_MAX)) begin
      quiet_cycles_q <= quiet_cycles_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && quiet_cycles_q >= quiet_t'(SLOT_CYCLES * loop_latency_q + 3)) begin
      assert (slot_none_in_flight);
    end
  end

endmodule
