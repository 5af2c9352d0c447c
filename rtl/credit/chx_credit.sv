// Output credit

module chx_credit
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                               clk,
    // The bound checker samples rst_n in its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_credit_limit,
    input  credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_staged_credit_limit,
    input  logic                               cfg_apply,
    input  grant_t  [NPORTS-1:0]               commit_slot_grant,
    input  logic                               commit_grant_strobe,
    input  answer_t [NPORTS-1:0]               slot_answer,
    input  logic                               slot_answer_strobe,
    input  logic    [NPORTS-1:0]               rx_credit_freed_valid,
    input  credit_t [NPORTS-1:0][NCLASSES-1:0] rx_credit_freed,
    output logic    [NPORTS-1:0][NCLASSES-1:0] credit_available,
    output logic    [NPORTS-1:0][NCLASSES-1:0] credit_available_two,
    output credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_delivered,
    output credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_freed,
    output logic    [NPORTS-1:0]               credit_csr_freed_refused
);

  // Freed counts are held for the whole slot, so they are taken once, in the
  // cycle after the answer strobe. Answers, freed counts and grants then never
  // meet in one cycle.
  logic freed_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_take_q <= 1'b0;
    end else begin
      freed_take_q <= slot_answer_strobe;
    end
  end

  // Events per output and class
  logic [NPORTS-1:0][NCLASSES-1:0] grant_hit;
  logic [NPORTS-1:0][NCLASSES-1:0] return_hit;
  logic [NPORTS-1:0][NCLASSES-1:0] deliver_hit;

  always_comb begin
    grant_hit = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      if (commit_grant_strobe && commit_slot_grant[input_port].valid) begin
        grant_hit[commit_slot_grant[input_port].port][commit_slot_grant[input_port].cls] = 1'b1;
      end
    end
  end

  always_comb begin
    return_hit  = '0;
    deliver_hit = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      if (slot_answer_strobe && slot_answer[input_port].granted) begin
        if (slot_answer[input_port].fate == FATE_FORWARDED) begin
          deliver_hit[slot_answer[input_port].port][slot_answer[input_port].cls] = 1'b1;
        end else begin
          return_hit[slot_answer[input_port].port][slot_answer[input_port].cls] = 1'b1;
        end
      end
    end
  end

  // Per output and class counters
  credit_t [NPORTS-1:0][NCLASSES-1:0] granted_q;
  credit_t [NPORTS-1:0][NCLASSES-1:0] freed_q;
  credit_t [NPORTS-1:0][NCLASSES-1:0] delivered_q;
  credit_t [NPORTS-1:0][NCLASSES-1:0] outstanding_q;
  logic    [NPORTS-1:0][NCLASSES-1:0] available_q;
  logic    [NPORTS-1:0][NCLASSES-1:0] available_next;
  logic    [NPORTS-1:0][NCLASSES-1:0] available_two_q;
  logic    [NPORTS-1:0][NCLASSES-1:0] available_two_next;
  logic    [NPORTS-1:0][NCLASSES-1:0] freed_ahead;
  logic    [NPORTS-1:0][NCLASSES-1:0] freed_accept;
  credit_t [NPORTS-1:0][NCLASSES-1:0] outstanding_next;
  logic    [NPORTS-1:0][NCLASSES-1:0] outstanding_load;
  logic    [NPORTS-1:0][NCLASSES-1:0] available_load;
  logic    [NPORTS-1:0]               freed_refused_q;

  // Freed count check
  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
        freed_ahead[output_port][cls] =
            $signed(rx_credit_freed[output_port][cls] - granted_q[output_port][cls]) > 0;
        freed_accept[output_port][cls] = freed_take_q && rx_credit_freed_valid[output_port]
            && !freed_ahead[output_port][cls];
      end
    end
  end

  // Granted count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          if (grant_hit[output_port][cls]) begin
            granted_q[output_port][cls] <= granted_q[output_port][cls] + 1'b1;
          end else if (return_hit[output_port][cls]) begin
            granted_q[output_port][cls] <= granted_q[output_port][cls] - 1'b1;
          end
        end
      end
    end
  end

  // Freed count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          if (freed_accept[output_port][cls]) begin
            freed_q[output_port][cls] <= rx_credit_freed[output_port][cls];
          end
        end
      end
    end
  end

  // Delivered count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q <= '0;
    end else begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          if (deliver_hit[output_port][cls]) begin
            delivered_q[output_port][cls] <= delivered_q[output_port][cls] + 1'b1;
          end
        end
      end
    end
  end

  // Outstanding count
  // granted - freed is kept in its own register so that availability is one
  // increment and one compare away from the flops.
  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
        outstanding_load[output_port][cls] = freed_accept[output_port][cls]
            || grant_hit[output_port][cls] || return_hit[output_port][cls];
        if (freed_accept[output_port][cls]) begin
          outstanding_next[output_port][cls] =
              granted_q[output_port][cls] - rx_credit_freed[output_port][cls];
        end else if (grant_hit[output_port][cls]) begin
          outstanding_next[output_port][cls] = outstanding_q[output_port][cls] + 1'b1;
        end else begin
          outstanding_next[output_port][cls] = outstanding_q[output_port][cls] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          if (outstanding_load[output_port][cls]) begin
            outstanding_q[output_port][cls] <= outstanding_next[output_port][cls];
          end
        end
      end
    end
  end

  // Availability
  // The outstanding count is taken mod 65536 and never negative, so limit minus
  // outstanding is positive exactly when outstanding is below the limit, also
  // when a lowered limit leaves outstanding above it. The compare for every
  // possible event is made in parallel so the event decode only selects.
  // On cfg_apply the flag is loaded against the staged limit, which is live
  // from the next edge, so commit's first read of a new limit already sees it.
  // The second flag, available with at least two, is the same compare with
  // one more outstanding cell, one bit wider so that it never wraps. Commit
  // reads it where the matching before may still take one cell.
  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
        credit_t limit;
        credit_t freed_outstanding;
        credit_t outstanding_after;
        limit = cfg_apply ? cfg_staged_credit_limit[output_port][cls]
            : cfg_credit_limit[output_port][cls];
        freed_outstanding = granted_q[output_port][cls] - rx_credit_freed[output_port][cls];
        available_load[output_port][cls] = outstanding_load[output_port][cls] || cfg_apply;
        if (freed_accept[output_port][cls]) begin
          outstanding_after = freed_outstanding;
        end else if (grant_hit[output_port][cls]) begin
          outstanding_after = outstanding_q[output_port][cls] + 1'b1;
        end else if (return_hit[output_port][cls]) begin
          outstanding_after = outstanding_q[output_port][cls] - 1'b1;
        end else begin
          outstanding_after = outstanding_q[output_port][cls];
        end
        if (freed_accept[output_port][cls]) begin
          available_next[output_port][cls] = freed_outstanding < limit;
        end else if (grant_hit[output_port][cls]) begin
          available_next[output_port][cls] = outstanding_q[output_port][cls] + 1'b1 < limit;
        end else if (return_hit[output_port][cls]) begin
          available_next[output_port][cls] = outstanding_q[output_port][cls] - 1'b1 < limit;
        end else begin
          available_next[output_port][cls] = outstanding_q[output_port][cls] < limit;
        end
        available_two_next[output_port][cls] =
            {1'b0, outstanding_after} + (CREDIT_W + 1)'(1) < {1'b0, limit};
      end
    end
  end

  // The live limit leaves reset at CREDIT_LIMIT_RESET with nothing outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_q     <= {NPORTS{{NCLASSES{CREDIT_LIMIT_RESET != '0}}}};
      available_two_q <= {NPORTS{{NCLASSES{CREDIT_LIMIT_RESET > credit_t'(1)}}}};
    end else begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          if (available_load[output_port][cls]) begin
            available_q[output_port][cls]     <= available_next[output_port][cls];
            available_two_q[output_port][cls] <= available_two_next[output_port][cls];
          end
        end
      end
    end
  end

  // Refused freed counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_refused_q <= '0;
    end else begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        freed_refused_q[output_port] <= freed_take_q && rx_credit_freed_valid[output_port]
            && |freed_ahead[output_port];
      end
    end
  end

  assign credit_available = available_q;
  assign credit_available_two = available_two_q;
  assign credit_tx_delivered = delivered_q;
  assign credit_tx_freed = freed_q;
  assign credit_csr_freed_refused = freed_refused_q;

endmodule
