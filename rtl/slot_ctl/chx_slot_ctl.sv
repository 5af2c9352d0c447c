// Slot controller

module chx_slot_ctl
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                      clk,
    // The bound checker samples rst_n in its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // The slot controller reads the loop latency only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      cfg_latency_apply,
    output phase_t                    slot_phase,
    output slot_t                     slot_count,
    input  rx_cell_t     [NPORTS-1:0] rx_slot_cell,
    input  grant_t       [NPORTS-1:0] commit_slot_grant,
    input  logic                      commit_grant_strobe,
    input  logic         [NPORTS-1:0] fence_scheduled,
    output route_t       [NPORTS-1:0] slot_xbar_route,
    output logic         [NPORTS-1:0] slot_xbar_forward,
    output answer_t      [NPORTS-1:0] slot_answer,
    output logic                      slot_answer_strobe,
    output slot_events_t [NPORTS-1:0] slot_csr_events,
    output logic         [NPORTS-1:0] slot_fence_idle_in,
    output logic         [NPORTS-1:0] slot_fence_idle_out,
    output logic                      slot_none_in_flight
);

  // The history is split into banks of input ports, and each bank into row
  // groups of one register file each
  localparam int unsigned HIST_BANK_PORTS = 16;
  localparam int unsigned HIST_BANKS = (NPORTS + HIST_BANK_PORTS - 1) / HIST_BANK_PORTS;
  localparam int unsigned HIST_GROUP_ROWS = 16;
  localparam int unsigned HIST_GROUPS = HIST_DEPTH / HIST_GROUP_ROWS;
  localparam int unsigned HIST_ROW_W = $clog2(HIST_GROUP_ROWS);

  // Cycles of the slot: the history row of answer slot s is fetched from every
  // group in the second phase of slot s-2, selected in its third phase and
  // turned into routes in its last phase
  localparam phase_t PHASE_FIRST = '0;
  localparam phase_t PHASE_LAST = phase_t'(CELL_WORDS - 1);
  localparam phase_t PHASE_HIST_FETCH = phase_t'(CELL_WORDS - 3);
  localparam phase_t PHASE_HIST_READ = phase_t'(CELL_WORDS - 2);
  localparam int unsigned HIST_READ_AHEAD = 2;
  localparam int unsigned GRANT_TX_AHEAD = 1;

  typedef logic [INFLIGHT_W-1:0] inflight_t;
  typedef logic [HIST_ADDR_W-1:0] hist_addr_t;
  typedef logic [HIST_ROW_W-1:0] hist_row_t;
  typedef logic [HIST_ADDR_W-HIST_ROW_W-1:0] hist_group_t;

  // Slot counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase <= PHASE_FIRST;
    end else begin
      slot_phase <= slot_phase + phase_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count <= '0;
    end else if (slot_phase == PHASE_LAST) begin
      slot_count <= slot_count + slot_t'(1);
    end
  end

  // History write: the strobe in the last phase of slot t-1 grants tx slot t,
  // answered in slot t + L. The address is registered a cycle ahead so that
  // the register file sees no adder in front of it.
  hist_addr_t hist_write_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_write_addr <= '0;
    end else if (slot_phase == PHASE_HIST_READ) begin
      hist_write_addr <= slot_count[HIST_ADDR_W-1:0] + hist_addr_t'(GRANT_TX_AHEAD) +
          hist_addr_t'(cfg.loop_latency);
    end
  end

  // The row is written in the first phase of slot t, a cycle after the strobe, so
  // that no register file pin is driven straight from an input port (hold at the
  // fast corner). At L = 2 the row is read two cycles after its write.
  logic                hist_write_enable;
  grant_t [NPORTS-1:0] hist_write_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_write_enable <= 1'b0;
    end else begin
      hist_write_enable <= commit_grant_strobe;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_grant_strobe) begin
      hist_write_row <= commit_slot_grant;
    end
  end

  // History read, two slots ahead of the answer slot, its address registered
  // in the last phase of the slot before
  hist_addr_t              hist_read_addr;
  logic                    hist_fetch_enable;
  logic                    hist_read_enable;
  grant_t     [NPORTS-1:0] hist_read_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_read_addr <= hist_addr_t'(HIST_READ_AHEAD);
    end else if (slot_phase == PHASE_LAST) begin
      hist_read_addr <= slot_count[HIST_ADDR_W-1:0] + hist_addr_t'(HIST_READ_AHEAD + 1);
    end
  end

  always_comb begin
    hist_fetch_enable = slot_phase == PHASE_HIST_FETCH;
    hist_read_enable  = slot_phase == PHASE_HIST_READ;
  end

  // Split the write address into group and row
  hist_group_t hist_write_group;
  hist_row_t   hist_write_group_row;

  always_comb begin
    hist_write_group = hist_write_addr[HIST_ADDR_W-1:HIST_ROW_W];
    hist_write_group_row = hist_write_addr[HIST_ROW_W-1:0];
  end

  // Give each bank its own read address register so that a row select drives
  // one bank only. Banks after the first load their copy a cycle later, in the
  // first phase, which keeps synthesis from merging the copies.
  hist_addr_t [HIST_BANKS-1:0] hist_bank_read_addr;

  for (genvar bank = 0; bank < HIST_BANKS; bank++) begin : g_hist_bank
    localparam int unsigned FIRST_PORT = bank * HIST_BANK_PORTS;
    localparam int unsigned BANK_PORTS =
        NPORTS - FIRST_PORT < HIST_BANK_PORTS ? NPORTS - FIRST_PORT : HIST_BANK_PORTS;

    hist_addr_t                                   bank_read_addr;
    grant_t     [ BANK_PORTS-1:0]                 bank_write_row;
    grant_t     [HIST_GROUPS-1:0][BANK_PORTS-1:0] group_read_row;
    grant_t     [ BANK_PORTS-1:0]                 bank_read_row_q;

    if (bank == 0) begin : g_first
      always_comb begin
        bank_read_addr = hist_read_addr;
      end
    end else begin : g_copy
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_read_addr <= hist_addr_t'(HIST_READ_AHEAD);
        end else if (slot_phase == PHASE_FIRST) begin
          bank_read_addr <= slot_count[HIST_ADDR_W-1:0] + hist_addr_t'(HIST_READ_AHEAD);
        end
      end
    end

    always_comb begin
      hist_bank_read_addr[bank] = bank_read_addr;
    end

    always_comb begin
      bank_write_row = hist_write_row[FIRST_PORT+:BANK_PORTS];
      hist_read_row[FIRST_PORT+:BANK_PORTS] = bank_read_row_q;
    end

    // Fetch the row from every group a cycle ahead of the row valid bits. A
    // row is written in the first phase only, so the fetch at L = 2 already
    // sees the row written in the same slot.
    for (genvar group = 0; group < HIST_GROUPS; group++) begin : g_group
      logic group_write_enable;

      always_comb begin
        group_write_enable = hist_write_enable && hist_write_group == hist_group_t'(group);
      end

      chx_rf_1r1w #(
          .DEPTH(HIST_GROUP_ROWS),
          .WIDTH(BANK_PORTS * $bits(grant_t))
      ) u_history (
          .clk         (clk),
          .write_enable(group_write_enable),
          .write_addr  (hist_write_group_row),
          .write_data  (bank_write_row),
          .read_enable (hist_fetch_enable),
          .read_addr   (bank_read_addr[HIST_ROW_W-1:0]),
          .read_data   (group_read_row[group])
      );
    end

    // Select the group
    always_ff @(posedge clk) begin
      if (hist_read_enable) begin
        bank_read_row_q <= group_read_row[bank_read_addr[HIST_ADDR_W-1:HIST_ROW_W]];
      end
    end
  end

  // Row valid bits: set by a write, cleared by the read that consumes the
  // row so that a slot without a strobe never sees a row 128 slots old
  logic [HIST_DEPTH-1:0] hist_row_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_row_valid_q <= '0;
    end else if (cfg_latency_apply) begin
      hist_row_valid_q <= '0;
    end else begin
      if (hist_read_enable) begin
        hist_row_valid_q[hist_read_addr] <= 1'b0;
      end
      if (hist_write_enable) begin
        hist_row_valid_q[hist_write_addr] <= 1'b1;
      end
    end
  end

  logic hist_read_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_read_valid_q <= 1'b0;
    end else if (cfg_latency_apply) begin
      hist_read_valid_q <= 1'b0;
    end else if (hist_read_enable) begin
      hist_read_valid_q <= hist_row_valid_q[hist_read_addr];
    end
  end

  // Grants of the row just read
  grant_t [NPORTS-1:0] hist_read_grant;

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      hist_read_grant[input_port] = hist_read_row[input_port];
      hist_read_grant[input_port].valid = hist_read_row[input_port].valid && hist_read_valid_q;
    end
  end

  // Route inversion, input grants to output selects
  logic   [NPORTS-1:0][NPORTS-1:0] route_source_hit;
  route_t [NPORTS-1:0]             route_next;

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        route_source_hit[output_port][input_port] =
            hist_read_grant[input_port].valid &&
            hist_read_grant[input_port].port == port_t'(output_port);
      end
    end
  end

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      route_next[output_port] = '0;
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        if (route_source_hit[output_port][input_port]) begin
          route_next[output_port].valid = 1'b1;
          route_next[output_port].source |= port_t'(input_port);
          route_next[output_port].cls |= hist_read_grant[input_port].cls;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_xbar_route <= '0;
    end else if (cfg_latency_apply) begin
      slot_xbar_route <= '0;
    end else if (slot_phase == PHASE_LAST) begin
      slot_xbar_route <= route_next;
    end
  end

  // Grant pipeline: next slot, then the answer slot
  grant_t [NPORTS-1:0] grant_next_q;
  grant_t [NPORTS-1:0] grant_answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_next_q <= '0;
    end else if (cfg_latency_apply) begin
      grant_next_q <= '0;
    end else if (slot_phase == PHASE_LAST) begin
      grant_next_q <= hist_read_grant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_answer_q <= '0;
    end else if (cfg_latency_apply) begin
      grant_answer_q <= '0;
    end else if (slot_phase == PHASE_LAST) begin
      grant_answer_q <= grant_next_q;
    end
  end

  // Output of each answer-slot grant, one-hot
  logic [NPORTS-1:0][NPORTS-1:0] answer_output_hit;

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        answer_output_hit[input_port][output_port] =
            grant_answer_q[input_port].port == port_t'(output_port);
      end
    end
  end

  // Classification against the cell of the answer slot; an apply in the
  // answer cycle drops the grant so that no answer follows a cleared count
  logic    [NPORTS-1:0] answer_granted;
  logic    [NPORTS-1:0] answer_scheduled;
  logic    [NPORTS-1:0] answer_cell_matches;
  logic    [NPORTS-1:0] answer_cell_served;
  answer_t [NPORTS-1:0] answer_next;

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      answer_granted[input_port] = grant_answer_q[input_port].valid && !cfg_latency_apply;
      answer_scheduled[input_port] =
          fence_scheduled[input_port] && |(fence_scheduled & answer_output_hit[input_port]);
      answer_cell_matches[input_port] =
          rx_slot_cell[input_port].cell_type == CELL_DATA &&
          rx_slot_cell[input_port].dest == grant_answer_q[input_port].port &&
          rx_slot_cell[input_port].cls == grant_answer_q[input_port].cls &&
          rx_slot_cell[input_port].stamp == slot_count[STAMP_W-1:0];
      answer_cell_served[input_port] =
          rx_slot_cell[input_port].present && rx_slot_cell[input_port].header_ok &&
          answer_cell_matches[input_port];
    end
  end

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      answer_next[input_port] = '0;
      if (answer_granted[input_port]) begin
        answer_next[input_port].granted = 1'b1;
        answer_next[input_port].port = grant_answer_q[input_port].port;
        answer_next[input_port].cls = grant_answer_q[input_port].cls;
        if (!answer_scheduled[input_port]) begin
          answer_next[input_port].fate =
              answer_cell_served[input_port] ? FATE_FENCED_SERVED : FATE_FENCED;
        end else if (!rx_slot_cell[input_port].present) begin
          answer_next[input_port].fate = FATE_EMPTY;
        end else if (!rx_slot_cell[input_port].header_ok) begin
          answer_next[input_port].fate = FATE_HEADER_ERROR;
        end else if (rx_slot_cell[input_port].cell_type == CELL_IDLE) begin
          answer_next[input_port].fate = FATE_EMPTY;
        end else if (answer_cell_matches[input_port]) begin
          answer_next[input_port].fate = FATE_FORWARDED;
        end else begin
          answer_next[input_port].fate = FATE_MISMATCH;
        end
      end else if (rx_slot_cell[input_port].present && rx_slot_cell[input_port].header_ok &&
                   rx_slot_cell[input_port].cell_type == CELL_DATA) begin
        answer_next[input_port].fate = fence_scheduled[input_port] ? FATE_UNEXPECTED : FATE_FENCED;
      end else begin
        answer_next[input_port].fate = FATE_NONE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_answer <= '0;
    end else if (slot_phase == PHASE_FIRST) begin
      slot_answer <= answer_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_answer_strobe <= 1'b0;
    end else begin
      slot_answer_strobe <= slot_phase == PHASE_FIRST;
    end
  end

  // Forward decision per output
  logic [NPORTS-1:0] forward_next;

  always_comb begin
    forward_next = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      if (answer_next[input_port].fate == FATE_FORWARDED) begin
        forward_next |= answer_output_hit[input_port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_xbar_forward <= '0;
    end else if (slot_phase == PHASE_FIRST) begin
      slot_xbar_forward <= forward_next;
    end
  end

  // Counter events
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      slot_csr_events[input_port].forwarded =
          slot_answer_strobe && slot_answer[input_port].fate == FATE_FORWARDED;
      slot_csr_events[input_port].empty_slot =
          slot_answer_strobe && slot_answer[input_port].fate == FATE_EMPTY;
      slot_csr_events[input_port].mismatch =
          slot_answer_strobe && slot_answer[input_port].fate == FATE_MISMATCH;
      slot_csr_events[input_port].header_error =
          slot_answer_strobe && slot_answer[input_port].fate == FATE_HEADER_ERROR;
      slot_csr_events[input_port].unexpected =
          slot_answer_strobe && slot_answer[input_port].fate == FATE_UNEXPECTED;
      slot_csr_events[input_port].fenced =
          slot_answer_strobe && (slot_answer[input_port].fate == FATE_FENCED ||
                                 slot_answer[input_port].fate == FATE_FENCED_SERVED);
    end
  end

  // In-flight increments and decrements per port
  logic [NPORTS-1:0] inflight_in_inc;
  logic [NPORTS-1:0] inflight_in_dec;
  logic [NPORTS-1:0] inflight_out_inc;
  logic [NPORTS-1:0] inflight_out_dec;

  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      inflight_in_inc[port] = commit_grant_strobe && commit_slot_grant[port].valid;
      inflight_in_dec[port] = slot_answer_strobe && slot_answer[port].granted;
    end
  end

  always_comb begin
    inflight_out_inc = '0;
    inflight_out_dec = '0;
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        if (inflight_in_inc[input_port] &&
            commit_slot_grant[input_port].port == port_t'(output_port)) begin
          inflight_out_inc[output_port] = 1'b1;
        end
        if (inflight_in_dec[input_port] &&
            slot_answer[input_port].port == port_t'(output_port)) begin
          inflight_out_dec[output_port] = 1'b1;
        end
      end
    end
  end

  // In-flight counters; a latency apply empties the history and them with it
  inflight_t [NPORTS-1:0] inflight_in_q;
  inflight_t [NPORTS-1:0] inflight_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_in_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NPORTS; port++) begin
        if (cfg_latency_apply) begin
          inflight_in_q[port] <= '0;
        end else if (inflight_in_inc[port] != inflight_in_dec[port]) begin
          inflight_in_q[port] <= inflight_in_inc[port] ? inflight_in_q[port] + inflight_t'(1) :
              inflight_in_q[port] - inflight_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_out_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NPORTS; port++) begin
        if (cfg_latency_apply) begin
          inflight_out_q[port] <= '0;
        end else if (inflight_out_inc[port] != inflight_out_dec[port]) begin
          inflight_out_q[port] <= inflight_out_inc[port] ? inflight_out_q[port] + inflight_t'(1) :
              inflight_out_q[port] - inflight_t'(1);
        end
      end
    end
  end

  // Idle flags to fence and csr
  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      slot_fence_idle_in[port]  = inflight_in_q[port] == '0;
      slot_fence_idle_out[port] = inflight_out_q[port] == '0;
    end
    slot_none_in_flight = &slot_fence_idle_in && &slot_fence_idle_out;
  end

endmodule
