// Output credit checker

module chx_credit_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] cfg_credit_limit,
    input grant_t  [NPORTS-1:0]               commit_slot_grant,
    input logic                               commit_grant_strobe,
    input answer_t [NPORTS-1:0]               slot_answer,
    input logic                               slot_answer_strobe,
    input logic                               freed_take_q,
    input logic    [NPORTS-1:0][NCLASSES-1:0] grant_hit,
    input credit_t [NPORTS-1:0][NCLASSES-1:0] outstanding_q
);

  localparam int unsigned SLOT_CYCLES = 2 ** PHASE_W;
  localparam int unsigned STEADY_W = $clog2(SLOT_CYCLES + 1);

  typedef logic [STEADY_W-1:0] steady_t;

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

  // Cycles since each limit last changed
  credit_t [NPORTS-1:0][NCLASSES-1:0] limit_q;
  steady_t [NPORTS-1:0][NCLASSES-1:0] limit_steady_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q        <= '0;
      limit_steady_q <= '0;
    end else begin
      limit_q <= cfg_credit_limit;
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          if (cfg_credit_limit[output_port][cls] != limit_q[output_port][cls]) begin
            limit_steady_q[output_port][cls] <= '0;
          end else if (limit_steady_q[output_port][cls] != steady_t'(SLOT_CYCLES)) begin
            limit_steady_q[output_port][cls] <= limit_steady_q[output_port][cls] + 1'b1;
          end
        end
      end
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

    // Outstanding grants stay within the limit plus one slot of grants
    for (genvar cls = 0; cls < NCLASSES; cls++) begin : g_class
      assert property (@(posedge clk) disable iff (!rst_n)
          grant_hit[output_port][cls] && limit_steady_q[output_port][cls] == steady_t'(SLOT_CYCLES)
          |-> outstanding_q[output_port][cls] <= cfg_credit_limit[output_port][cls])
      else
        $error(
            "credit output %0d class %0d: grant with %0d outstanding, limit %0d",
            output_port,
            cls,
            outstanding_q[output_port][cls],
            cfg_credit_limit[output_port][cls]
        );
    end

  end

endmodule

bind chx_credit chx_credit_checker #(
    .NPORTS(NPORTS)
) u_credit_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_credit_limit   (cfg_credit_limit),
    .commit_slot_grant  (commit_slot_grant),
    .commit_grant_strobe(commit_grant_strobe),
    .slot_answer        (slot_answer),
    .slot_answer_strobe (slot_answer_strobe),
    .freed_take_q       (freed_take_q),
    .grant_hit          (grant_hit),
    .outstanding_q      (outstanding_q)
);
