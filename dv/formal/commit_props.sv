// Commit proof wrapper

module chx_commit_props
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 2
) (
    input logic                                                 clk,
    input match_info_t                                          auction_commit_info,
    input logic        [NPORTS-1:0]                             auction_commit_assigned,
    input port_t       [NPORTS-1:0]                             auction_commit_output,
    input occ_t        [NPORTS-1:0][  NPORTS-1:0][NCLASSES-1:0] weight_estimate,
    input logic        [NPORTS-1:0][  NPORTS-1:0][NCLASSES-1:0] weight_boost,
    input logic        [NPORTS-1:0][NCLASSES-1:0]               credit_available,
    input logic        [NPORTS-1:0][NCLASSES-1:0]               credit_available_two,
    input logic        [NPORTS-1:0]                             fence_scheduled,
    input port_t                                                tracked_input,
    input port_t                                                tracked_output,
    input class_t                                               tracked_class,
    input logic                                                 tracked_reflect
);

  localparam phase_t STROBE_PHASE = 2'd3;
  localparam int unsigned REFLECT_AGE_W = $clog2(GRANT_EST_MAX + 1);

  typedef logic [REFLECT_AGE_W-1:0] reflect_age_t;

  // Reset in the first cycle only
  // The proof starts from the initial value of this flop.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Slot phase and count as slot_ctl counts them
  phase_t slot_phase;
  slot_t  slot_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase <= '0;
    end else begin
      slot_phase <= slot_phase + phase_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count <= '0;
    end else if (slot_phase == STROBE_PHASE) begin
      slot_count <= slot_count + slot_t'(1);
    end
  end

  grant_t      [NPORTS-1:0] commit_grant;
  logic                     commit_grant_strobe;
  logic        [NPORTS-1:0] commit_csr_dropped_edge;
  logic                     commit_csr_matching;
  logic                     commit_csr_converged;
  logic                     trace_valid;
  slot_t                    trace_slot;
  match_info_t              trace_info;
  logic        [NPORTS-1:0] trace_match_valid;
  port_t       [NPORTS-1:0] trace_match_output;

  chx_commit #(
      .NPORTS(NPORTS)
  ) u_commit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slot_phase             (slot_phase),
      .slot_count             (slot_count),
      .auction_commit_info    (auction_commit_info),
      .auction_commit_assigned(auction_commit_assigned),
      .auction_commit_output  (auction_commit_output),
      .weight_estimate        (weight_estimate),
      .weight_boost           (weight_boost),
      .credit_available       (credit_available),
      .credit_available_two   (credit_available_two),
      .fence_scheduled        (fence_scheduled),
      .commit_grant           (commit_grant),
      .commit_grant_strobe    (commit_grant_strobe),
      .commit_csr_dropped_edge(commit_csr_dropped_edge),
      .commit_csr_matching    (commit_csr_matching),
      .commit_csr_converged   (commit_csr_converged),
      .trace_valid            (trace_valid),
      .trace_slot             (trace_slot),
      .trace_info             (trace_info),
      .trace_match_valid      (trace_match_valid),
      .trace_match_output     (trace_match_output)
  );

  // Matching edges and grants per output, [output][input]
  logic [NPORTS-1:0][NPORTS-1:0] match_to_output;
  logic [NPORTS-1:0][NPORTS-1:0] grant_to_output;

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        match_to_output[output_port][input_port] = auction_commit_assigned[input_port]
            && auction_commit_output[input_port] == port_t'(output_port);
        grant_to_output[output_port][input_port] = commit_grant[input_port].valid
            && commit_grant[input_port].port == port_t'(output_port);
      end
    end
  end

  // Fence mask of the cycle the grant set was built in
  logic [NPORTS-1:0] fence_scheduled_q;

  always_ff @(posedge clk) begin
    fence_scheduled_q <= fence_scheduled;
  end

  // Tracked VOQ, chosen once
  port_t  tracked_input_q;
  port_t  tracked_output_q;
  class_t tracked_class_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_input_q  <= tracked_input;
      tracked_output_q <= tracked_output;
      tracked_class_q  <= tracked_class;
    end
  end

  // Grant of the tracked VOQ and its age up to the reflection bound
  logic         tracked_granted;
  logic         tracked_seen_q;
  reflect_age_t tracked_age_q;
  logic         tracked_estimate_q;

  always_comb begin
    tracked_granted = commit_grant_strobe && commit_grant[tracked_input_q].valid
        && commit_grant[tracked_input_q].port == tracked_output_q
        && commit_grant[tracked_input_q].cls == tracked_class_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_seen_q <= 1'b0;
      tracked_age_q  <= '0;
    end else if (tracked_granted) begin
      tracked_seen_q <= 1'b1;
      tracked_age_q  <= reflect_age_t'(1);
    end else if (tracked_seen_q && tracked_age_q != reflect_age_t'(GRANT_EST_MAX)) begin
      tracked_age_q <= tracked_age_q + 1'b1;
    end
  end

  // One cell in the tracked VOQ: the estimate is 1 until the grant reaches it,
  // at the latest GRANT_EST_MAX cycles after the strobe, and 0 from then on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_estimate_q <= 1'b1;
    end else if (tracked_seen_q && (tracked_reflect ||
                                    tracked_age_q == reflect_age_t'(GRANT_EST_MAX - 1))) begin
      tracked_estimate_q <= 1'b0;
    end
  end

  // Environment: the auction and weight as the contract states them
  always_comb begin
    if (rst_n) begin
      assume (tracked_input == tracked_input_q);
      assume (tracked_output == tracked_output_q);
      assume (tracked_class == tracked_class_q);
      assume (int'(tracked_input) < NPORTS);
      assume (int'(tracked_output) < NPORTS);
      assume (!auction_commit_info.valid || slot_phase == STROBE_PHASE);
      assume ((credit_available_two & ~credit_available) == '0);
      for (int unsigned port = 0; port < NPORTS; port++) begin
        assume (!auction_commit_assigned[port] || int'(auction_commit_output[port]) < NPORTS);
        assume ((match_to_output[port] & (match_to_output[port] - 1'b1)) == '0);
      end
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
            if (port_t'(input_port) == tracked_input_q && port_t'(output_port) == tracked_output_q
                && class_t'(cls) == tracked_class_q) begin
              assume (weight_estimate[input_port][output_port][cls] == occ_t'(tracked_estimate_q));
            end
          end
        end
      end
    end
  end

  // Partial permutation: at most one grant per output, to a port of the build
  always_comb begin
    if (rst_n && commit_grant_strobe) begin
      for (int unsigned port = 0; port < NPORTS; port++) begin
        assert ((grant_to_output[port] & (grant_to_output[port] - 1'b1)) == '0);
        assert (!commit_grant[port].valid || int'(commit_grant[port].port) < NPORTS);
      end
    end
  end

  // No grant to or from an unscheduled port
  always_comb begin
    if (rst_n && commit_grant_strobe) begin
      for (int unsigned port = 0; port < NPORTS; port++) begin
        if (commit_grant[port].valid) begin
          assert (fence_scheduled_q[port] && fence_scheduled_q[commit_grant[port].port]);
        end
      end
    end
  end

  // One cell is granted once: no second grant before the estimate includes the first
  always_comb begin
    if (rst_n && tracked_granted) begin
      assert (!tracked_seen_q);
    end
  end

  // Same rule on every VOQ with free estimates, as the bound checker states it: the strobe cycle
  // captures the matching strobed two strobes later, and the grants of this strobe, the one
  // before and the one between may all be missing from the estimate it reads. The cells left
  // are signed counts; at most three own grants are taken off, so an estimate above four is
  // held as four.
  localparam int unsigned LEFT_W = 4;
  localparam int unsigned LEFT_CAP = 4;

  typedef logic signed [LEFT_W-1:0] left_t;

  logic  [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] granted_hit;
  logic  [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] granted_before_q;
  left_t [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] estimate_capped;
  left_t [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] left_next_q;
  left_t [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] left_due_q;

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          granted_hit[input_port][output_port][cls] = commit_grant_strobe
              && commit_grant[input_port].valid
              && commit_grant[input_port].port == port_t'(output_port)
              && commit_grant[input_port].cls == class_t'(cls);
          estimate_capped[input_port][output_port][cls] =
              weight_estimate[input_port][output_port][cls] > occ_t'(LEFT_CAP) ?
              left_t'(LEFT_CAP) : left_t'(weight_estimate[input_port][output_port][cls]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_before_q <= '0;
      left_next_q      <= {NPORTS{{NPORTS{{NCLASSES{left_t'(LEFT_CAP)}}}}}};
      left_due_q       <= {NPORTS{{NPORTS{{NCLASSES{left_t'(LEFT_CAP)}}}}}};
    end else if (commit_grant_strobe) begin
      granted_before_q <= granted_hit;
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
            left_next_q[input_port][output_port][cls] <=
                estimate_capped[input_port][output_port][cls]
                - left_t'(granted_hit[input_port][output_port][cls])
                - left_t'(granted_before_q[input_port][output_port][cls]);
            left_due_q[input_port][output_port][cls] <= left_next_q[input_port][output_port][cls]
                - left_t'(granted_hit[input_port][output_port][cls]);
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
            assert (!granted_hit[input_port][output_port][cls]
                    || left_due_q[input_port][output_port][cls] > left_t'(0));
          end
        end
      end
    end
  end

  // Helpers for the induction: the tracked VOQ's model is consistent
  always_comb begin
    if (rst_n) begin
      assert (tracked_seen_q || (tracked_estimate_q && tracked_age_q == '0));
      assert (!tracked_seen_q || tracked_age_q != '0);
      assert (tracked_age_q <= reflect_age_t'(GRANT_EST_MAX));
      assert (tracked_age_q != reflect_age_t'(GRANT_EST_MAX) || !tracked_estimate_q);
    end
  end

  // Strobes in phase 3 only
  always_comb begin
    if (rst_n) begin
      assert (!commit_grant_strobe || slot_phase == STROBE_PHASE);
    end
  end

endmodule
