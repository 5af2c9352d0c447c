// Slot controller assertions

module chx_slot_ctl_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS     = 8,
    parameter int unsigned HIST_BANKS = 1
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input phase_t                                          slot_phase,
    input slot_t                                           slot_count,
    input latency_t                                        loop_latency,
    input logic                                            cfg_latency_apply,
    input grant_t       [     NPORTS-1:0]                  commit_slot_grant,
    input logic                                            commit_grant_strobe,
    input logic                                            slot_answer_strobe,
    input answer_t      [     NPORTS-1:0]                  slot_answer,
    input slot_events_t [     NPORTS-1:0]                  slot_csr_events,
    input logic                                            hist_write_enable,
    input logic         [HIST_ADDR_W-1:0]                  hist_write_addr,
    input logic                                            hist_read_enable,
    input logic         [HIST_ADDR_W-1:0]                  hist_read_addr,
    input logic         [ HIST_BANKS-1:0][HIST_ADDR_W-1:0] hist_bank_read_addr,
    input logic         [ HIST_DEPTH-1:0]                  hist_row_valid_q,
    input logic         [     NPORTS-1:0][     NPORTS-1:0] route_source_hit,
    input logic         [     NPORTS-1:0]                  inflight_in_inc,
    input logic         [     NPORTS-1:0]                  inflight_in_dec,
    input logic         [     NPORTS-1:0]                  inflight_out_inc,
    input logic         [     NPORTS-1:0]                  inflight_out_dec,
    input logic         [     NPORTS-1:0][ INFLIGHT_W-1:0] inflight_in_q,
    input logic         [     NPORTS-1:0][ INFLIGHT_W-1:0] inflight_out_q
);

  localparam phase_t PHASE_FIRST = '0;
  localparam phase_t PHASE_ANSWER = phase_t'(1);
  localparam phase_t PHASE_LAST = phase_t'(CELL_WORDS - 1);
  localparam phase_t PHASE_HIST_FETCH = phase_t'(CELL_WORDS - 3);
  localparam int unsigned HIST_READ_AHEAD = 2;
  localparam int unsigned GRANT_TX_AHEAD = 1;

  // Scoreboard of the answer slot written into each history row
  slot_t                  tag_slot_q          [HIST_DEPTH];
  logic  [HIST_DEPTH-1:0] tag_valid_q;
  slot_t                  strobe_answer_slot;
  slot_t                  write_answer_slot_q;
  slot_t                  read_answer_slot;

  always_comb begin
    strobe_answer_slot = slot_count + slot_t'(GRANT_TX_AHEAD) + slot_t'(loop_latency);
    read_answer_slot   = slot_count + slot_t'(HIST_READ_AHEAD);
  end

  // Hold the answer slot of the strobe for the row write a cycle later
  always_ff @(posedge clk) begin
    if (commit_grant_strobe) begin
      write_answer_slot_q <= strobe_answer_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else if (cfg_latency_apply) begin
      tag_valid_q <= '0;
    end else if (hist_write_enable) begin
      tag_valid_q[hist_write_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hist_write_enable) begin
      tag_slot_q[hist_write_addr] <= write_answer_slot_q;
    end
  end

  // History rows
  assert property (@(posedge clk) disable iff (!rst_n) commit_grant_strobe |=> hist_write_enable)
  else $error("slot_ctl: grant strobe not followed by a history write");

  assert property (@(posedge clk) disable iff (!rst_n) hist_write_enable |-> $past(
      commit_grant_strobe
  ))
  else $error("slot_ctl: history write without a grant strobe");

  assert property (@(posedge clk) disable iff (!rst_n)
      hist_write_enable |-> hist_write_addr == write_answer_slot_q[HIST_ADDR_W-1:0])
  else
    $error(
        "slot_ctl: history write address %0d for answer slot %0d",
        hist_write_addr,
        write_answer_slot_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      hist_read_enable |-> hist_read_addr == read_answer_slot[HIST_ADDR_W-1:0])
  else
    $error(
        "slot_ctl: history read address %0d for answer slot %0d", hist_read_addr, read_answer_slot
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      hist_read_enable && hist_row_valid_q[hist_read_addr] |->
      tag_valid_q[hist_read_addr] && tag_slot_q[hist_read_addr] == read_answer_slot)
  else
    $error(
        "slot_ctl: history row %0d read for answer slot %0d holds slot %0d",
        hist_read_addr,
        read_answer_slot,
        tag_slot_q[hist_read_addr]
    );

  // Every bank fetches and selects the row of the shared read address
  for (genvar bank = 0; bank < HIST_BANKS; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_phase == PHASE_HIST_FETCH || hist_read_enable |->
        hist_bank_read_addr[bank] == hist_read_addr)
    else
      $error(
          "slot_ctl bank %0d: read address %0d in phase %0d, history read address %0d",
          bank,
          hist_bank_read_addr[bank],
          slot_phase,
          hist_read_addr
      );
  end

  // The live latency moves only at a slot boundary, as the history addresses
  // are registered ahead of their use
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      loop_latency
  ) || cfg_latency_apply |-> slot_phase == PHASE_FIRST)
  else $error("slot_ctl: latency change or apply in phase %0d", slot_phase);

  // Strobe phases
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_grant_strobe |-> slot_phase == PHASE_LAST)
  else $error("slot_ctl: grant strobe in phase %0d", slot_phase);

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_answer_strobe == (slot_phase == PHASE_ANSWER))
  else $error("slot_ctl: answer strobe %0d in phase %0d", slot_answer_strobe, slot_phase);

  for (genvar port = 0; port < NPORTS; port++) begin : g_port
    slot_events_t events;
    logic [4:0] granted_fates;
    logic granted_answer;
    logic granted_one_fate;
    logic stray_fate_ok;

    // Split the counter events into the fates of a granted slot
    always_comb begin
      events = slot_csr_events[port];
      granted_fates = {
        events.forwarded, events.empty_slot, events.mismatch, events.header_error, events.fenced
      };
      granted_answer = slot_answer_strobe && slot_answer[port].granted;
      granted_one_fate = $onehot(granted_fates) && !events.unexpected;
      stray_fate_ok = granted_fates[4:1] == '0 && $onehot0({events.unexpected, events.fenced});
    end

    // A granted slot takes exactly one fate, whatever its cell, a late cut included
    assert property (@(posedge clk) disable iff (!rst_n)
        granted_answer |->
        slot_answer[port].fate != FATE_NONE && slot_answer[port].fate != FATE_UNEXPECTED)
    else $error("slot_ctl input %0d: granted slot with fate %0d", port, slot_answer[port].fate);

    assert property (@(posedge clk) disable iff (!rst_n) granted_answer |-> granted_one_fate)
    else $error("slot_ctl input %0d: granted slot counts events %b", port, events);

    // A slot without a grant counts unexpected or fenced at most, and only at the answer strobe
    assert property (@(posedge clk) disable iff (!rst_n) !granted_answer |-> stray_fate_ok)
    else $error("slot_ctl input %0d: events %b without a granted answer", port, events);

    assert property (@(posedge clk) disable iff (!rst_n) !slot_answer_strobe |-> events == '0)
    else $error("slot_ctl input %0d: events %b outside the answer strobe", port, events);

    // Grants name ports of the build
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_grant_strobe && commit_slot_grant[port].valid |->
        int'(commit_slot_grant[port].port) < NPORTS)
    else $error("slot_ctl input %0d: grant to port %0d", port, commit_slot_grant[port].port);

    // At most one route per output
    assert property (@(posedge clk) disable iff (!rst_n) slot_phase == PHASE_LAST |-> $onehot0(
        route_source_hit[port]
    ))
    else $error("slot_ctl output %0d: several inputs routed, %b", port, route_source_hit[port]);

    // In-flight counters never wrap
    assert property (@(posedge clk) disable iff (!rst_n)
        inflight_in_dec[port] && !inflight_in_inc[port] && !cfg_latency_apply |->
        inflight_in_q[port] != '0)
    else $error("slot_ctl port %0d: in-flight count as input underflows", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        inflight_out_dec[port] && !inflight_out_inc[port] && !cfg_latency_apply |->
        inflight_out_q[port] != '0)
    else $error("slot_ctl port %0d: in-flight count as output underflows", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        inflight_in_inc[port] && !inflight_in_dec[port] |-> inflight_in_q[port] != '1)
    else $error("slot_ctl port %0d: in-flight count as input overflows", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        inflight_out_inc[port] && !inflight_out_dec[port] |-> inflight_out_q[port] != '1)
    else $error("slot_ctl port %0d: in-flight count as output overflows", port);

  end

endmodule

bind chx_slot_ctl chx_slot_ctl_checker #(
    .NPORTS    (NPORTS),
    .HIST_BANKS(HIST_BANKS)
) u_slot_ctl_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .slot_phase         (slot_phase),
    .slot_count         (slot_count),
    .loop_latency       (cfg.loop_latency),
    .cfg_latency_apply  (cfg_latency_apply),
    .commit_slot_grant  (commit_slot_grant),
    .commit_grant_strobe(commit_grant_strobe),
    .slot_answer_strobe (slot_answer_strobe),
    .slot_answer        (slot_answer),
    .slot_csr_events    (slot_csr_events),
    .hist_write_enable  (hist_write_enable),
    .hist_write_addr    (hist_write_addr),
    .hist_read_enable   (hist_read_enable),
    .hist_read_addr     (hist_read_addr),
    .hist_bank_read_addr(hist_bank_read_addr),
    .hist_row_valid_q   (hist_row_valid_q),
    .route_source_hit   (route_source_hit),
    .inflight_in_inc    (inflight_in_inc),
    .inflight_in_dec    (inflight_in_dec),
    .inflight_out_inc   (inflight_out_inc),
    .inflight_out_dec   (inflight_out_dec),
    .inflight_in_q      (inflight_in_q),
    .inflight_out_q     (inflight_out_q)
);
