// Slot controller proof wrapper

module chx_slot_ctl_props
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 2
) (
    input logic                  clk,
    input cfg_t                  cfg,
    input rx_cell_t [NPORTS-1:0] rx_slot_cell,
    input grant_t   [NPORTS-1:0] commit_slot_grant,
    input logic     [NPORTS-1:0] fence_scheduled
);

  localparam phase_t PHASE_ANSWER = 2'd1;
  localparam phase_t PHASE_STROBE = 2'd3;
  localparam int unsigned READ_AHEAD = 2;

  typedef logic [HIST_ADDR_W-1:0] row_t;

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
      .L_LIMIT(L_MAX)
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

  // Reference table, one row of grants per answer slot modulo the history depth
  // The strobe of slot t writes the row of answer slot t + L + 1, and the answer strobe of slot
  // s checks and clears the row of slot s. No other strobe writes that row in between, because
  // L + 1 is below HIST_DEPTH, so the row checked in slot s holds exactly the grant strobed in
  // slot s - L - 1, or no grant in the first L + 1 slots after reset.
  grant_t [HIST_DEPTH-1:0][NPORTS-1:0] expected_q;
  row_t                                slot_row;
  row_t                                strobe_row;

  always_comb begin
    slot_row   = slot_count[HIST_ADDR_W-1:0];
    strobe_row = slot_row + row_t'(1) + row_t'(loop_latency_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
    end else begin
      if (slot_answer_strobe) begin
        expected_q[slot_row] <= '0;
      end
      if (commit_grant_strobe) begin
        expected_q[strobe_row] <= commit_slot_grant;
      end
    end
  end

  // Ordering, nothing lost, duplicated or invented: the answer strobe of slot s
  // carries the grant strobed in slot s - L - 1, valid or not
  grant_t [NPORTS-1:0] due_grant;

  always_comb begin
    due_grant = expected_q[slot_row];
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

  // Auxiliary invariants
  // They tie every history row to its reference row without arithmetic on the row index, so
  // that the induction closes in a few cycles whatever the loop latency.

  // Compare a grant held by the unit with a reference grant
  function automatic logic grant_matches(input grant_t held, input grant_t expected);
    return held.valid == expected.valid
        && (!expected.valid || (held.port == expected.port && held.cls == expected.cls));
  endfunction

  function automatic logic grants_match(input grant_t [NPORTS-1:0] held,
                                        input grant_t [NPORTS-1:0] expected);
    logic match;
    match = 1'b1;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      match = match && grant_matches(held[port], expected[port]);
    end
    return match;
  endfunction

  function automatic logic grants_none(input grant_t [NPORTS-1:0] grants);
    logic none;
    none = 1'b1;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      none = none && !grants[port].valid;
    end
    return none;
  endfunction

  // Rows already read by the unit and not yet answered: slot s + 1, slot s until its answer
  // strobe, and slot s + 2 after its read in phase 2
  row_t next_row;
  row_t read_row;

  always_comb begin
    next_row = slot_row + row_t'(1);
    read_row = slot_row + row_t'(READ_AHEAD);
  end

  // Row written in the cycle after its strobe, the first of the next slot
  row_t write_row;
  logic write_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
    end else begin
      write_pending <= commit_grant_strobe;
    end
  end

  always_comb begin
    write_row = slot_row + row_t'(loop_latency_q);
  end

  // Check the answer strobe, the history addresses and the registered write
  always_comb begin
    if (rst_n) begin
      assert (slot_answer_strobe == (slot_phase == PHASE_ANSWER));
      assert (u_env.u_slot_ctl.hist_read_addr == read_row);
      if (slot_phase == PHASE_STROBE) begin
        assert (u_env.u_slot_ctl.hist_write_addr == strobe_row);
      end
      assert (u_env.u_slot_ctl.hist_write_enable == write_pending);
      assert (!write_pending || slot_phase == '0);
      if (write_pending) begin
        assert (u_env.u_slot_ctl.hist_write_addr == write_row);
        assert (grants_match(u_env.u_slot_ctl.hist_write_row, expected_q[write_row]));
      end
    end
  end

  // Gather the row groups of the first bank, which holds both ports at NPORTS = 2
  localparam int unsigned HIST_GROUP_ROWS = 16;
  localparam int unsigned HIST_GROUPS = HIST_DEPTH / HIST_GROUP_ROWS;

  grant_t [HIST_DEPTH-1:0][NPORTS-1:0] hist_mem;

  for (genvar group = 0; group < HIST_GROUPS; group++) begin : g_group
    for (genvar row = 0; row < HIST_GROUP_ROWS; row++) begin : g_row
      always_comb begin
        hist_mem[group*HIST_GROUP_ROWS+row] =
            u_env.u_slot_ctl.g_hist_bank[0].g_group[group].u_history.mem[row];
      end
    end
  end

  // Check the history rows: a row the unit has already read is marked empty, any other row
  // marked valid holds its reference row, and any other row has no reference grant
  always_comb begin
    if (rst_n) begin
      for (int unsigned row = 0; row < HIST_DEPTH; row++) begin
        logic read_already;
        read_already = row_t'(row) == next_row
            || (row_t'(row) == slot_row && slot_phase <= PHASE_ANSWER)
            || (row_t'(row) == read_row && slot_phase == PHASE_STROBE);
        // The registered write fills the row of slot s + L at the end of phase 0
        if (!(write_pending && row_t'(row) == write_row)) begin
          if (read_already) begin
            assert (!u_env.u_slot_ctl.hist_row_valid_q[row]);
          end else if (u_env.u_slot_ctl.hist_row_valid_q[row]) begin
            assert (grants_match(hist_mem[row], expected_q[row]));
          end else begin
            assert (grants_none(expected_q[row]));
          end
        end
      end
    end
  end

  // Check the read pipeline: the row read for slot s + 2, then the grants of slots s + 1 and s
  always_comb begin
    if (rst_n) begin
      if (slot_phase == PHASE_STROBE) begin
        assert (grants_match(u_env.u_slot_ctl.hist_read_grant, expected_q[read_row]));
      end
      assert (grants_match(u_env.u_slot_ctl.grant_next_q, expected_q[next_row]));
      if (slot_phase == '0) begin
        assert (grants_match(u_env.u_slot_ctl.grant_answer_q, expected_q[slot_row]));
      end
    end
  end

endmodule
