// Credit limit and refusal checker

module chx_credit_formal_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_credit_limit,
    input logic    [NPORTS-1:0]               rx_credit_freed_valid,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] rx_credit_freed,
    input logic                               freed_take_q,
    input logic    [NPORTS-1:0][NCLASSES-1:0] grant_hit,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] granted_q,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] outstanding_q,
    input logic    [NPORTS-1:0][NCLASSES-1:0] credit_available,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] credit_tx_freed
);

  // Commit reads availability in phase 0 and strobes its grants in phase 3
  localparam int unsigned SAMPLE_TO_GRANT = 3;

  // Availability as commit read it
  logic [SAMPLE_TO_GRANT-1:0][NPORTS-1:0][NCLASSES-1:0] available_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_delay_q <= '0;
    end else begin
      available_delay_q <= {available_delay_q[SAMPLE_TO_GRANT-2:0], credit_available};
    end
  end

  // Outstanding rises since commit's choice
  // A freed count behind the last one is taken, and a return can wrap the count
  // below zero after a freed count equal to granted. Either raises outstanding
  // after commit has chosen its grants, so the bound below skips those grants.
  credit_t [NPORTS-1:0][NCLASSES-1:0] outstanding_last_q;
  logic [NPORTS-1:0][NCLASSES-1:0] grant_last_q;
  logic [NPORTS-1:0][NCLASSES-1:0] outstanding_raised;
  logic [SAMPLE_TO_GRANT-2:0][NPORTS-1:0][NCLASSES-1:0] raised_history_q;
  logic [NPORTS-1:0][NCLASSES-1:0] raised_since_sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_last_q <= '0;
      grant_last_q       <= '0;
      raised_history_q   <= '0;
    end else begin
      outstanding_last_q <= outstanding_q;
      grant_last_q       <= grant_hit;
      raised_history_q   <= {raised_history_q[SAMPLE_TO_GRANT-3:0], outstanding_raised};
    end
  end

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
        outstanding_raised[output_port][cls] = !grant_last_q[output_port][cls]
            && outstanding_q[output_port][cls] > outstanding_last_q[output_port][cls];
        raised_since_sample[output_port][cls] = outstanding_raised[output_port][cls];
        for (int unsigned age = 0; age < SAMPLE_TO_GRANT - 1; age++) begin
          raised_since_sample[output_port][cls] = raised_since_sample[output_port][cls]
              || raised_history_q[age][output_port][cls];
        end
      end
    end
  end

  // Freed counts that would run ahead of granted
  logic [NPORTS-1:0][NCLASSES-1:0] freed_refused;

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
        credit_t lead;
        lead = rx_credit_freed[output_port][cls] - granted_q[output_port][cls];
        freed_refused[output_port][cls] = freed_take_q && rx_credit_freed_valid[output_port]
            && lead != '0 && !lead[CREDIT_W-1];
      end
    end
  end

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_output
    for (genvar cls = 0; cls < NCLASSES; cls++) begin : g_class

      // Outstanding below the limit at a grant that found credit
      // The apply strobe falls in the grant cycle, so the limit commit read is
      // still live at the grant, also in the first slot of a new limit.
      assert property (@(posedge clk) disable iff (!rst_n)
          grant_hit[output_port][cls] && available_delay_q[SAMPLE_TO_GRANT-1][output_port][cls]
          && !raised_since_sample[output_port][cls]
          |-> outstanding_q[output_port][cls] < cfg_credit_limit[output_port][cls])
      else
        $error(
            "credit output %0d class %0d: grant at %0d outstanding, limit %0d",
            output_port,
            cls,
            outstanding_q[output_port][cls],
            cfg_credit_limit[output_port][cls]
        );

      // A refused freed count leaves freed as it was
      assert property (@(posedge clk) disable iff (!rst_n)
          freed_refused[output_port][cls]
          |=> credit_tx_freed[output_port][cls] == $past(
          credit_tx_freed[output_port][cls]
      ))
      else
        $error(
            "credit output %0d class %0d: refused freed count moved freed to %0d",
            output_port,
            cls,
            credit_tx_freed[output_port][cls]
        );

    end
  end

endmodule

bind chx_credit chx_credit_formal_checker #(
    .NPORTS(NPORTS)
) u_credit_formal_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_credit_limit     (cfg_credit_limit),
    .rx_credit_freed_valid(rx_credit_freed_valid),
    .rx_credit_freed      (rx_credit_freed),
    .freed_take_q         (freed_take_q),
    .grant_hit            (grant_hit),
    .granted_q            (granted_q),
    .outstanding_q        (outstanding_q),
    .credit_available     (credit_available),
    .credit_tx_freed      (credit_tx_freed)
);
