// Slot controller answer checker

module chx_slot_ctl_formal_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input phase_t                slot_phase,
    input latency_t              loop_latency,
    input logic                  cfg_latency_apply,
    input grant_t   [NPORTS-1:0] commit_slot_grant,
    input logic                  commit_grant_strobe,
    input answer_t  [NPORTS-1:0] slot_answer,
    input logic                  slot_answer_strobe,
    input logic                  slot_none_in_flight
);

  localparam phase_t PHASE_LAST = phase_t'(CELL_WORDS - 1);
  localparam int unsigned SLOT_CYCLES = 2 ** PHASE_W;
  // A grant strobed in cycle c is answered in cycle c + 4L + 2 and leaves the counters then
  localparam int unsigned DRAIN_CYCLES_MAX = SLOT_CYCLES * L_MAX + 3;
  localparam int unsigned QUIET_W = $clog2(DRAIN_CYCLES_MAX + 1);

  typedef logic [QUIET_W-1:0] quiet_t;

  // Reference history: the grant sets of the last L_MAX + 1 slots, newest first
  grant_t [   L_MAX:0][NPORTS-1:0] slot_grants_q;
  grant_t [NPORTS-1:0]             due_grant;
  logic                            grant_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_grants_q <= '0;
    end else if (cfg_latency_apply) begin
      slot_grants_q <= '0;
    end else if (slot_phase == PHASE_LAST) begin
      slot_grants_q[0] <= commit_grant_strobe ? commit_slot_grant : '0;
      for (int unsigned entry = 1; entry <= L_MAX; entry++) begin
        slot_grants_q[entry] <= slot_grants_q[entry-1];
      end
    end
  end

  always_comb begin
    due_grant = int'(loop_latency) <= L_MAX ? slot_grants_q[loop_latency] : '0;
    grant_any = 1'b0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      grant_any = grant_any || commit_slot_grant[input_port].valid;
    end
  end

  // Cycles since the last grant, saturating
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

  // Nothing in flight 4L + 3 cycles after the last grant
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(quiet_cycles_q) >= SLOT_CYCLES * int'(loop_latency) + 3 |-> slot_none_in_flight)
  else $error("slot_ctl: grants in flight %0d cycles after the last grant", quiet_cycles_q);

  // Every grant answered once, in the slot L + 1 slots after its strobe
  for (genvar port = 0; port < NPORTS; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_answer_strobe |-> slot_answer[port].granted == due_grant[port].valid
        && (!due_grant[port].valid || (slot_answer[port].port == due_grant[port].port
        && slot_answer[port].cls == due_grant[port].cls)))
    else
      $error(
          "slot_ctl input %0d: answer %0b port %0d class %0d, due grant %0b port %0d class %0d",
          port,
          slot_answer[port].granted,
          slot_answer[port].port,
          slot_answer[port].cls,
          due_grant[port].valid,
          due_grant[port].port,
          due_grant[port].cls
      );
  end

endmodule

bind chx_slot_ctl chx_slot_ctl_formal_checker #(
    .NPORTS(NPORTS)
) u_slot_ctl_formal_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .slot_phase         (slot_phase),
    .loop_latency       (cfg.loop_latency),
    .cfg_latency_apply  (cfg_latency_apply),
    .commit_slot_grant  (commit_slot_grant),
    .commit_grant_strobe(commit_grant_strobe),
    .slot_answer        (slot_answer),
    .slot_answer_strobe (slot_answer_strobe),
    .slot_none_in_flight(slot_none_in_flight)
);
