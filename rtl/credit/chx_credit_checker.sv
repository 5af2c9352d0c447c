// Output credit checker

module chx_credit_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_credit_limit,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_staged_credit_limit,
    input logic                               cfg_apply,
    input grant_t  [NPORTS-1:0]               commit_slot_grant,
    input logic                               commit_grant_strobe,
    input answer_t [NPORTS-1:0]               slot_answer,
    input logic                               slot_answer_strobe,
    input logic                               freed_take_q,
    input logic    [NPORTS-1:0][NCLASSES-1:0] grant_hit,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] outstanding_q,
    input logic    [NPORTS-1:0][NCLASSES-1:0] credit_available,
    input logic    [NPORTS-1:0][NCLASSES-1:0] credit_available_two
);

  // Commit reads availability in phase 0 and strobes its grants in phase 3 of
  // the next slot, and the grants of the matching before are counted between
  localparam int unsigned CHOICE_TO_GRANT = 7;
  localparam int unsigned STROBE_CYCLES = 4;

  // Grants and answers per output
  logic [NPORTS-1:0][NPORTS-1:0] grant_to_output;
  logic [NPORTS-1:0][NPORTS-1:0] answer_to_output;

  always_comb begin
    grant_to_output  = '0;
    answer_to_output = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        grant_to_output[output_port][input_port] = commit_slot_grant[input_port].valid
            && commit_slot_grant[input_port].port == port_t'(output_port);
        answer_to_output[output_port][input_port] = slot_answer[input_port].granted
            && slot_answer[input_port].port == port_t'(output_port);
      end
    end
  end

  // Availability as commit read it, with one cell and with two, and the grants
  // of the strobe before
  logic [CHOICE_TO_GRANT-1:0][NPORTS-1:0][NCLASSES-1:0] available_seen_q;
  logic [CHOICE_TO_GRANT-1:0][NPORTS-1:0][NCLASSES-1:0] available_two_seen_q;
  logic [  STROBE_CYCLES-1:0][NPORTS-1:0][NCLASSES-1:0] grant_hit_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_seen_q     <= '0;
      available_two_seen_q <= '0;
      grant_hit_seen_q     <= '0;
    end else begin
      available_seen_q     <= {available_seen_q[CHOICE_TO_GRANT-2:0], credit_available};
      available_two_seen_q <= {available_two_seen_q[CHOICE_TO_GRANT-2:0], credit_available_two};
      grant_hit_seen_q     <= {grant_hit_seen_q[STROBE_CYCLES-2:0], grant_hit};
    end
  end

  // Event cycles never meet
  assert property (@(posedge clk) disable iff (!rst_n)
      !(freed_take_q && (commit_grant_strobe || slot_answer_strobe))
      && !(commit_grant_strobe && slot_answer_strobe))
  else
    $error(
        "credit: grant strobe %0b, answer strobe %0b and freed take %0b in one cycle",
        commit_grant_strobe,
        slot_answer_strobe,
        freed_take_q
    );

  // The live limit loads the staged limit on the apply strobe and holds otherwise
  assert property (@(posedge clk) disable iff (!rst_n) cfg_apply |=> cfg_credit_limit == $past(
      cfg_staged_credit_limit
  ))
  else $error("credit: live limit did not load the staged limit on cfg_apply");

  assert property (@(posedge clk) disable iff (!rst_n) !cfg_apply |=> $stable(cfg_credit_limit))
  else $error("credit: live limit changed without cfg_apply");

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_output

    // One grant and one answer per output and slot
    assert property (@(posedge clk) disable iff (!rst_n) commit_grant_strobe |-> $onehot0(
        grant_to_output[output_port]
    ))
    else
      $error(
          "credit output %0d: granted to inputs %b in one slot",
          output_port,
          grant_to_output[output_port]
      );

    assert property (@(posedge clk) disable iff (!rst_n) slot_answer_strobe |-> $onehot0(
        answer_to_output[output_port]
    ))
    else
      $error(
          "credit output %0d: answers from inputs %b in one slot",
          output_port,
          answer_to_output[output_port]
      );

    for (genvar cls = 0; cls < NCLASSES; cls++) begin : g_class
      // Availability is outstanding below the live limit in every cycle
      assert property (@(posedge clk) disable iff (!rst_n)
          credit_available[output_port][cls]
          == (outstanding_q[output_port][cls] < cfg_credit_limit[output_port][cls]))
      else
        $error(
            "credit output %0d class %0d: available %0b at %0d outstanding, limit %0d",
            output_port,
            cls,
            credit_available[output_port][cls],
            outstanding_q[output_port][cls],
            cfg_credit_limit[output_port][cls]
        );

      // The second flag is the first with one more cell outstanding
      assert property (@(posedge clk) disable iff (!rst_n)
          credit_available_two[output_port][cls]
          == ({1'b0, outstanding_q[output_port][cls]} + 1'b1
              < {1'b0, cfg_credit_limit[output_port][cls]}))
      else
        $error(
            "credit output %0d class %0d: available with two %0b at %0d outstanding, limit %0d",
            output_port,
            cls,
            credit_available_two[output_port][cls],
            outstanding_q[output_port][cls],
            cfg_credit_limit[output_port][cls]
        );

      // Every grant had the credit commit saw when it chose it: one cell, or two
      // when the strobe before granted the same output and class
      // The outstanding count itself may pass the limit at such a grant, because
      // a freed count that moves freed back, or a lower limit, is taken after
      // commit's choice.
      assert property (@(posedge clk) disable iff (!rst_n)
          grant_hit[output_port][cls] |->
          (grant_hit_seen_q[STROBE_CYCLES-1][output_port][cls]
           ? available_two_seen_q[CHOICE_TO_GRANT-1][output_port][cls]
           : available_seen_q[CHOICE_TO_GRANT-1][output_port][cls]))
      else
        $error(
            "credit output %0d class %0d: granted without the credit read seven cycles before",
            output_port,
            cls
        );
    end

  end

endmodule

bind chx_credit chx_credit_checker #(
    .NPORTS(NPORTS)
) u_credit_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_credit_limit       (cfg_credit_limit),
    .cfg_staged_credit_limit(cfg_staged_credit_limit),
    .cfg_apply              (cfg_apply),
    .commit_slot_grant      (commit_slot_grant),
    .commit_grant_strobe    (commit_grant_strobe),
    .slot_answer            (slot_answer),
    .slot_answer_strobe     (slot_answer_strobe),
    .freed_take_q           (freed_take_q),
    .grant_hit              (grant_hit),
    .outstanding_q          (outstanding_q),
    .credit_available       (credit_available),
    .credit_available_two   (credit_available_two)
);
