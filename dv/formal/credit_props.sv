// Credit proof wrapper

module chx_credit_props
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 2
) (
    input logic                               clk,
    input grant_t  [NPORTS-1:0]               commit_slot_grant,
    input answer_t [NPORTS-1:0]               slot_answer,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_staged_credit_limit,
    input logic                               apply_request,
    input logic    [NPORTS-1:0]               rx_credit_freed_valid,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] rx_credit_freed
);

  // Commit strobes grants in phase 3, slot_ctl strobes answers in phase 1,
  // and commit samples availability in phase 0 of the slot it grants in
  localparam phase_t GRANT_PHASE = 2'd3;
  localparam phase_t ANSWER_PHASE = 2'd1;
  localparam phase_t SAMPLE_PHASE = 2'd0;

  // Reset in the first cycle only
  // The proof starts from the initial value of this flop.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Slot phase and strobes
  phase_t slot_phase;
  logic   commit_grant_strobe;
  logic   slot_answer_strobe;
  logic   cfg_apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase <= '0;
    end else begin
      slot_phase <= slot_phase + phase_t'(1);
    end
  end

  always_comb begin
    commit_grant_strobe = rst_n && slot_phase == GRANT_PHASE;
    slot_answer_strobe  = rst_n && slot_phase == ANSWER_PHASE;
    cfg_apply           = rst_n && slot_phase == GRANT_PHASE && apply_request;
  end

  // Live limit as csr keeps it: any staged value, loaded at the end of any slot
  credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_credit_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_credit_limit <= {NPORTS{{NCLASSES{CREDIT_LIMIT_RESET}}}};
    end else if (cfg_apply) begin
      cfg_credit_limit <= cfg_staged_credit_limit;
    end
  end

  logic    [NPORTS-1:0][NCLASSES-1:0] credit_available;
  credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_delivered;
  credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_freed;
  logic    [NPORTS-1:0]               credit_csr_freed_refused;

  chx_credit #(
      .NPORTS(NPORTS)
  ) u_credit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_credit_limit        (cfg_credit_limit),
      .cfg_staged_credit_limit (cfg_staged_credit_limit),
      .cfg_apply               (cfg_apply),
      .commit_slot_grant       (commit_slot_grant),
      .commit_grant_strobe     (commit_grant_strobe),
      .slot_answer             (slot_answer),
      .slot_answer_strobe      (slot_answer_strobe),
      .rx_credit_freed_valid   (rx_credit_freed_valid),
      .rx_credit_freed         (rx_credit_freed),
      .credit_available        (credit_available),
      .credit_tx_delivered     (credit_tx_delivered),
      .credit_tx_freed         (credit_tx_freed),
      .credit_csr_freed_refused(credit_csr_freed_refused)
  );

  // Freed counts are taken in the cycle after the answer strobe
  logic freed_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_take_q <= 1'b0;
    end else begin
      freed_take_q <= slot_answer_strobe;
    end
  end

  // Events per output and class
  logic [NPORTS-1:0][NCLASSES-1:0] model_grant;
  logic [NPORTS-1:0][NCLASSES-1:0] model_deliver;
  logic [NPORTS-1:0][NCLASSES-1:0] model_return;
  logic [NPORTS-1:0][  NPORTS-1:0] grant_to_output;
  logic [NPORTS-1:0][  NPORTS-1:0] answer_to_output;

  always_comb begin
    model_grant = '0;
    model_deliver = '0;
    model_return = '0;
    grant_to_output = '0;
    answer_to_output = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        grant_to_output[output_port][input_port] = commit_grant_strobe
            && commit_slot_grant[input_port].valid
            && commit_slot_grant[input_port].port == port_t'(output_port);
        answer_to_output[output_port][input_port] = slot_answer_strobe
            && slot_answer[input_port].granted
            && slot_answer[input_port].port == port_t'(output_port);
      end
      if (commit_grant_strobe && commit_slot_grant[input_port].valid) begin
        model_grant[commit_slot_grant[input_port].port][commit_slot_grant[input_port].cls] = 1'b1;
      end
      if (slot_answer_strobe && slot_answer[input_port].granted) begin
        if (slot_answer[input_port].fate == FATE_FORWARDED) begin
          model_deliver[slot_answer[input_port].port][slot_answer[input_port].cls] = 1'b1;
        end else begin
          model_return[slot_answer[input_port].port][slot_answer[input_port].cls] = 1'b1;
        end
      end
    end
  end

  // Reference counts: grants less returns, deliveries, accepted freed counts, and grants in flight
  credit_t [NPORTS-1:0][NCLASSES-1:0] model_granted_q;
  credit_t [NPORTS-1:0][NCLASSES-1:0] model_delivered_q;
  credit_t [NPORTS-1:0][NCLASSES-1:0] model_freed_q;
  credit_t [NPORTS-1:0][NCLASSES-1:0] model_inflight_q;
  credit_t [NPORTS-1:0][NCLASSES-1:0] model_outstanding;
  logic    [NPORTS-1:0][NCLASSES-1:0] freed_ahead;
  logic    [NPORTS-1:0][NCLASSES-1:0] freed_offered;
  logic    [NPORTS-1:0][NCLASSES-1:0] available_sampled_q;

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
        credit_t lead;
        lead = rx_credit_freed[output_port][cls] - model_granted_q[output_port][cls];
        freed_ahead[output_port][cls] = lead != '0 && !lead[CREDIT_W-1];
        freed_offered[output_port][cls] = freed_take_q && rx_credit_freed_valid[output_port];
        model_outstanding[output_port][cls] =
            model_granted_q[output_port][cls] - model_freed_q[output_port][cls];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_granted_q <= '0;
      model_delivered_q <= '0;
      model_freed_q <= '0;
      model_inflight_q <= '0;
    end else begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          model_granted_q[output_port][cls] <= model_granted_q[output_port][cls]
              + credit_t'(model_grant[output_port][cls])
              - credit_t'(model_return[output_port][cls]);
          model_delivered_q[output_port][cls] <= model_delivered_q[output_port][cls]
              + credit_t'(model_deliver[output_port][cls]);
          model_inflight_q[output_port][cls] <= model_inflight_q[output_port][cls]
              + credit_t'(model_grant[output_port][cls])
              - credit_t'(model_deliver[output_port][cls] || model_return[output_port][cls]);
          if (freed_offered[output_port][cls] && !freed_ahead[output_port][cls]) begin
            model_freed_q[output_port][cls] <= rx_credit_freed[output_port][cls];
          end
        end
      end
    end
  end

  // Availability as commit samples it
  always_ff @(posedge clk) begin
    if (slot_phase == SAMPLE_PHASE) begin
      available_sampled_q <= credit_available;
    end
  end

  // Environment: commit, slot_ctl and the egress cards as the contract states them
  always_comb begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NPORTS; port++) begin
        assume ((grant_to_output[port] & (grant_to_output[port] - 1'b1)) == '0);
        assume ((answer_to_output[port] & (answer_to_output[port] - 1'b1)) == '0);
        assume (!commit_slot_grant[port].valid || int'(commit_slot_grant[port].port) < NPORTS);
        assume (!slot_answer[port].granted || int'(slot_answer[port].port) < NPORTS);
      end
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          // Commit grants only where the output had credit
          assume (!model_grant[output_port][cls] || available_sampled_q[output_port][cls]);
          // Only grants in flight are answered
          assume (!(model_deliver[output_port][cls] || model_return[output_port][cls])
                  || model_inflight_q[output_port][cls] != '0);
          // A card frees only delivered cells and never goes back, unless it runs ahead of granted
          assume (!freed_offered[output_port][cls] || freed_ahead[output_port][cls]
                  || rx_credit_freed[output_port][cls] - model_freed_q[output_port][cls]
                  <= model_delivered_q[output_port][cls] - model_freed_q[output_port][cls]);
        end
      end
    end
  end

  // Outstanding within the limit at every grant
  always_comb begin
    if (rst_n) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          if (model_grant[output_port][cls]) begin
            assert (model_outstanding[output_port][cls] < cfg_credit_limit[output_port][cls]);
          end
        end
      end
    end
  end

  // Freed moves only to an accepted count; a refused count leaves it
  always_comb begin
    if (rst_n) begin
      assert (credit_tx_freed == model_freed_q);
    end
  end

  // Helpers for the induction: the unit's counts track the reference counts
  always_comb begin
    if (rst_n) begin
      assert (u_credit.granted_q == model_granted_q);
      assert (u_credit.outstanding_q == model_outstanding);
      assert (credit_tx_delivered == model_delivered_q);
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          assert (u_credit.available_q[output_port][cls]
                  == (model_outstanding[output_port][cls] < cfg_credit_limit[output_port][cls]));
          assert (slot_phase == SAMPLE_PHASE || !available_sampled_q[output_port][cls]
                  || model_outstanding[output_port][cls] < cfg_credit_limit[output_port][cls]);
          assert (model_inflight_q[output_port][cls] == model_granted_q[output_port][cls]
                  - model_delivered_q[output_port][cls]);
          assert (model_delivered_q[output_port][cls] - model_freed_q[output_port][cls]
                  <= model_outstanding[output_port][cls]);
        end
      end
    end
  end

endmodule
