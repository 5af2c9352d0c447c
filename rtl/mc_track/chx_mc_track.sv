// Multicast tracker

module chx_mc_track
  import chx_pkg::*;
  import chx_mc_track_pkg::*;
#(
    parameter int unsigned NPORTS = 8,
    parameter int unsigned LOST_W = $clog2(9 * NPORTS + 1)
) (
    input  logic                                                   clk,
    // The bound checkers sample rst_n in their disable conditions.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  phase_t                                                 slot_phase,
    input  fence_state_e [NPORTS-1:0]                              fence_state,
    input  mc_report_t   [NPORTS-1:0]                              rx_mc_report,
    input  mc_grant_t    [NPORTS-1:0]                              commit_mc_grant,
    input  logic         [NPORTS-1:0][  NPORTS-1:0]                commit_mc_grant_outputs,
    input  logic                                                   commit_mc_grant_strobe,
    input  logic                                                   csr_mc_group_write,
    input  mc_group_t                                              csr_mc_group_index,
    input  logic         [NPORTS-1:0]                              csr_mc_group_outputs,
    output logic         [NPORTS-1:0][NCLASSES-1:0][   NPORTS-1:0] mc_sched_grantable,
    output mc_window_t   [NPORTS-1:0][NCLASSES-1:0][   NPORTS-1:0] mc_sched_window,
    output mc_cell_t     [NPORTS-1:0][NCLASSES-1:0][MC_WINDOW-1:0] mc_sched_cell,
    output mc_seq_t      [NPORTS-1:0][NCLASSES-1:0]                mc_tx_released,
    output logic         [NPORTS-1:0][  LOST_W-1:0]                mc_csr_lost,
    output logic         [NPORTS-1:0]                              mc_csr_conflict,
    output logic         [NPORTS-1:0]                              mc_csr_past_range
);

  // Four inputs share a read port of the group table, one in each phase
  localparam int unsigned INPUTS_PER_READ = CELL_WORDS;
  localparam int unsigned READ_PORTS = NPORTS / INPUTS_PER_READ;

  // Phases of the slot's events: grants and ages in 0, reports sampled in 2 and learned in 3. A report
  // is sampled only while its input is out of DOWN, in the fence state shown at phase 1.
  localparam phase_t GRANT_PHASE = 2'd0;
  localparam phase_t REPORT_SAMPLE_PHASE = 2'd2;

  // Registered fence states, the view of the cycle before
  logic [NPORTS-1:0] scheduled_q;
  logic [NPORTS-1:0] down_q;

  // Capture the grants with their strobe and apply them in the next cycle
  mc_grant_t [NPORTS-1:0] grant_q;
  logic [NPORTS-1:0][NPORTS-1:0] grant_outputs_q;
  mc_report_t [NPORTS-1:0] report_q;
  logic report_sample;

  assign report_sample = slot_phase == REPORT_SAMPLE_PHASE;

  for (genvar port = 0; port < NPORTS; port++) begin : g_capture

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_q[port] <= '0;
        grant_outputs_q[port] <= '0;
      end else if (commit_mc_grant_strobe && commit_mc_grant[port].valid) begin
        grant_q[port] <= commit_mc_grant[port];
        grant_outputs_q[port] <= commit_mc_grant_outputs[port];
      end else begin
        grant_q[port].valid <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_q[port] <= '0;
      end else if (report_sample && rx_mc_report[port].valid && !down_q[port]) begin
        report_q[port] <= rx_mc_report[port];
      end else begin
        report_q[port].valid <= 1'b0;
      end
    end

  end

  // Fence transitions, taken one cycle after the fence shows them
  logic [NPORTS-1:0] fence_scheduled;
  logic [NPORTS-1:0] fence_down;
  logic [NPORTS-1:0] down_entry_q;
  logic [NPORTS-1:0] input_leaving_q;

  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      fence_scheduled[port] = fence_state[port] == FENCE_UP || fence_state[port] == FENCE_DEGRADED;
      fence_down[port] = fence_state[port] == FENCE_DOWN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scheduled_q <= '0;
      down_q <= '1;
      down_entry_q <= '0;
      input_leaving_q <= '0;
    end else begin
      scheduled_q <= fence_scheduled;
      down_q <= fence_down;
      down_entry_q <= fence_down & ~down_q;
      input_leaving_q <= fence_down & ~down_q & scheduled_q;
    end
  end

  // Group table, read for each input in the cycle before its activation. The index is registered with
  // the input's choice, so that the read starts at a flop beside the table.
  mc_group_t [NPORTS-1:0] request_group;
  mc_group_t [READ_PORTS-1:0] read_index_q;
  logic [READ_PORTS-1:0][NPORTS-1:0] read_outputs;
  logic [PHASE_W-1:0] read_member;

  always_comb begin
    read_member = slot_phase + 2'd2;
  end

  for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_index_q[port] <= '0;
      end else begin
        read_index_q[port] <= request_group[port*INPUTS_PER_READ+int'(read_member)];
      end
    end
  end

  chx_mc_track_groups #(
      .NPORTS    (NPORTS),
      .READ_PORTS(READ_PORTS)
  ) u_groups (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_strobe (csr_mc_group_write),
      .write_index  (csr_mc_group_index),
      .write_outputs(csr_mc_group_outputs),
      .read_index   (read_index_q),
      .read_outputs (read_outputs)
  );

  // Inputs, each activating in the phase of its place in its read group
  for (genvar port = 0; port < NPORTS; port++) begin : g_input

    localparam phase_t ACTIVATE_PHASE = phase_t'(port % INPUTS_PER_READ);
    localparam phase_t REQUEST_PHASE = ACTIVATE_PHASE - 2'd2;

    // Decode the input's phases a cycle ahead into flops of its own. Cycle 0 after reset is phase 0.
    phase_t next_phase;
    logic   age_tick_q;
    logic   request_select_q;
    logic   activate_select_q;

    assign next_phase = slot_phase + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_tick_q <= GRANT_PHASE == '0;
        request_select_q <= REQUEST_PHASE == '0;
        activate_select_q <= ACTIVATE_PHASE == '0;
      end else begin
        age_tick_q <= next_phase == GRANT_PHASE;
        request_select_q <= next_phase == REQUEST_PHASE;
        activate_select_q <= next_phase == ACTIVATE_PHASE;
      end
    end

    // Keep a copy of the scheduled outputs and of the outputs leaving in every input, because each
    // bit reaches every residue of the input. A copy loads only when it differs from the fence, which
    // keeps synthesis from merging the copies into one flop that drives the whole die.
    logic [NPORTS-1:0] outputs_scheduled_q;
    logic [NPORTS-1:0] outputs_leaving_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outputs_scheduled_q <= '0;
      end else if (outputs_scheduled_q != fence_scheduled) begin
        outputs_scheduled_q <= fence_scheduled;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outputs_leaving_q <= '0;
      end else begin
        outputs_leaving_q <= outputs_scheduled_q & ~fence_scheduled;
      end
    end

    chx_mc_track_input #(
        .NPORTS(NPORTS),
        .LOST_W(LOST_W)
    ) u_input (
        .clk              (clk),
        .rst_n            (rst_n),
        .age_tick         (age_tick_q),
        .request_select   (request_select_q),
        .activate_select  (activate_select_q),
        .input_scheduled  (outputs_scheduled_q[port]),
        .outputs_scheduled(outputs_scheduled_q),
        .outputs_leaving  (outputs_leaving_q),
        .input_leaving    (input_leaving_q[port]),
        .down_entry       (down_entry_q[port]),
        .report           (report_q[port]),
        .grant            (grant_q[port]),
        .grant_outputs    (grant_outputs_q[port]),
        .group_outputs    (read_outputs[port/INPUTS_PER_READ]),
        .request_group    (request_group[port]),
        .grantable        (mc_sched_grantable[port]),
        .grantable_window (mc_sched_window[port]),
        .cells            (mc_sched_cell[port]),
        .released         (mc_tx_released[port]),
        .lost             (mc_csr_lost[port]),
        .conflict         (mc_csr_conflict[port]),
        .past_range       (mc_csr_past_range[port])
    );

  end

endmodule
