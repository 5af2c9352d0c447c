// VOQ request tracker

module chx_req_track
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  phase_t                     slot_phase,
    // The age stamp keeps only the low AGE_W bits of the slot count.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                      slot_count,
    /* verilator lint_on UNUSEDSIGNAL */
    // The tracker reads the VOQ limit and the age threshold only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       cfg_staged,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       cfg_apply,
    input  report_t       [NPORTS-1:0] rx_track_report_a,
    input  report_t       [NPORTS-1:0] rx_track_report_b,
    input  answer_t       [NPORTS-1:0] slot_answer,
    input  logic                       slot_answer_strobe,
    input  grant_t        [NPORTS-1:0] commit_slot_grant,
    input  logic                       commit_grant_strobe,
    input  logic          [NPORTS-1:0] fence_resync_start,
    output est_update_t   [NPORTS-1:0] track_weight_update,
    output logic          [NPORTS-1:0] track_fence_round_done,
    output track_events_t [NPORTS-1:0] track_csr_events
);

  localparam int unsigned PORT_SEL_W = $clog2(NPORTS);
  localparam int unsigned VOQS = NPORTS * NCLASSES;
  localparam int unsigned VOQ_ADDR_W = PORT_SEL_W + CLASS_W;

  // Configuration copies, one per group of ports
  localparam int unsigned GROUP_PORTS = 4;
  localparam int unsigned GROUPS = (NPORTS + GROUP_PORTS - 1) / GROUP_PORTS;

  // Select phases, one cycle before the contract cycles of the four events of a slot (answer in
  // phase 2, report A in 3, report B in 0 and the grant in 1)
  localparam phase_t ANSWER_SELECT = 2'd1;
  localparam phase_t REPORT_A_SELECT = 2'd2;
  localparam phase_t REPORT_B_SELECT = 2'd3;
  localparam phase_t GRANT_SELECT = 2'd0;

  typedef logic [VOQ_ADDR_W-1:0] voq_addr_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;

  typedef enum logic [1:0] {
    EVENT_ANSWER = 2'd0,
    EVENT_REPORT = 2'd1,
    EVENT_GRANT  = 2'd2
  } event_kind_e;

  // VOQ record: Q, C, G - C, F and T
  typedef struct packed {
    occ_t      occupancy;
    occ_t      grant_count;
    occ_t      outstanding;
    inflight_t in_flight;
    age_t      age_stamp;
  } track_record_t;

  localparam int unsigned RECORD_W = $bits(track_record_t);

  typedef struct packed {
    logic        valid;
    event_kind_e kind;
    voq_addr_t   addr;
    port_t       port;
    class_t      cls;
    logic        write_off;
    occ_t        occupancy;
    occ_t        grant_count;
    logic        fresh;
    age_t        now;
    occ_t        voq_limit;
    age_t        age_threshold;
  } track_event_t;

  // Event selected one cycle ahead of its issue
  typedef struct packed {
    logic        valid;
    event_kind_e kind;
    port_t       port;
    class_t      cls;
    logic        write_off;
    occ_t        occupancy;
    occ_t        grant_count;
  } track_pending_t;

  // Grant values stay held, so only the strobe is delayed to the grant's select phase
  logic grant_strobe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_strobe_q <= 1'b0;
    end else begin
      grant_strobe_q <= commit_grant_strobe;
    end
  end

  // Keep one copy of the age threshold and the VOQ limit per group of ports, loaded from the staged
  // set on the apply strobe, at the edge at which the live configuration loads. The enable also reads
  // the group's own copy, which keeps synthesis from merging the copies.
  age_t [GROUPS-1:0] age_threshold_group_q;
  occ_t [GROUPS-1:0] voq_limit_group_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_threshold_group_q[group] <= CFG_RESET.age_threshold;
      end else if (cfg_apply && age_threshold_group_q[group] != cfg_staged.age_threshold) begin
        age_threshold_group_q[group] <= cfg_staged.age_threshold;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        voq_limit_group_q[group] <= CFG_RESET.voq_limit;
      end else if (cfg_apply && voq_limit_group_q[group] != cfg_staged.voq_limit) begin
        voq_limit_group_q[group] <= cfg_staged.voq_limit;
      end
    end

  end

  // Per-port views, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NPORTS-1:0]               answer_in_compute;
  logic      [NPORTS-1:0]               report_in_compute;
  occ_t      [NPORTS-1:0]               report_occupancy_compute;
  occ_t      [NPORTS-1:0]               voq_limit_compute;
  inflight_t [NPORTS-1:0]               in_flight_current;
  occ_t      [NPORTS-1:0]               occupancy_written;
  logic      [NPORTS-1:0]               event_port_in_range;
  logic      [NPORTS-1:0]               event_in_compute;
  voq_addr_t [NPORTS-1:0]               event_addr_compute;
  logic      [NPORTS-1:0][RECORD_W-1:0] record_in_compute;
  logic      [NPORTS-1:0]               record_write_valid;
  voq_addr_t [NPORTS-1:0]               record_write_addr;
  logic      [NPORTS-1:0][RECORD_W-1:0] record_write_data;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar port = 0; port < NPORTS; port++) begin : g_port

    report_t report_selected;
    logic report_in_range;
    logic report_phase;
    track_pending_t pending_next;
    logic bad_port_next;
    track_pending_t pending_q;
    logic bad_port_q;
    logic report_good;
    logic report_bad_port;
    track_event_t event_issue;
    port_t event_port;
    class_t event_cls;

    logic [VOQS-1:0] record_valid_q;
    logic [VOQS-1:0] record_valid_next;
    logic [VOQS-1:0] reported_q;
    logic [VOQS-1:0] reported_next;

    track_event_t event_s1;
    logic report_bad_port_s1;
    logic bypass_newer_issue;
    logic bypass_older_issue;
    logic select_newer_s1;
    logic select_older_s1;
    logic select_read_s1;
    track_record_t record_read_s1;
    track_record_t record_current;
    logic report_s1;
    logic report_clamp_s1;
    occ_t report_occupancy_s1;
    track_record_t record_counted;
    track_record_t record_next;
    occ_t outstanding_reported;
    logic reconcile;
    logic fresh_next;
    logic estimate_nonzero_current;
    logic estimate_nonzero_next;
    logic age_threshold_zero;
    occ_t estimate_next;
    logic age_reached;
    logic stamp_age;
    logic boost_next;

    logic write_valid_s2;
    voq_addr_t write_addr_s2;
    track_record_t record_s2;
    track_record_t record_s3;
    est_update_t update_s2;
    track_events_t events_s2;

    // Select each event in the cycle before its issue, so that the phase decode, which reaches every
    // port, drives only this register and not the record lookups. Every source is held by then.
    always_comb begin
      report_phase = slot_phase == REPORT_A_SELECT || slot_phase == REPORT_B_SELECT;
      report_selected = (slot_phase == REPORT_A_SELECT) ? rx_track_report_a[port] :
          rx_track_report_b[port];
      report_in_range = ($bits(port_t) + 1)'(report_selected.port) < ($bits(port_t) + 1)'(NPORTS);
      bad_port_next = report_phase && report_selected.valid && !report_in_range;

      pending_next = '0;
      pending_next.write_off = slot_answer[port].fate != FATE_FORWARDED &&
          slot_answer[port].fate != FATE_FENCED_SERVED;
      pending_next.occupancy = report_selected.occupancy;
      pending_next.grant_count = report_selected.grant_count;
      case (slot_phase)
        ANSWER_SELECT: begin
          pending_next.valid = slot_answer_strobe && slot_answer[port].granted;
          pending_next.kind  = EVENT_ANSWER;
          pending_next.port  = slot_answer[port].port;
          pending_next.cls   = slot_answer[port].cls;
        end
        GRANT_SELECT: begin
          pending_next.valid = grant_strobe_q && commit_slot_grant[port].valid;
          pending_next.kind  = EVENT_GRANT;
          pending_next.port  = commit_slot_grant[port].port;
          pending_next.cls   = commit_slot_grant[port].cls;
        end
        default: begin
          pending_next.valid = report_selected.valid && report_in_range;
          pending_next.kind  = EVENT_REPORT;
          pending_next.port  = report_selected.port;
          pending_next.cls   = report_selected.cls;
        end
      endcase
    end

    // Load on this port's own event only. The kind is the same on every port, and without the
    // enable synthesis merges it into one flop that drives all ports.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= '0;
      end else if (pending_next.valid) begin
        pending_q <= pending_next;
      end else begin
        pending_q.valid <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bad_port_q <= 1'b0;
      end else begin
        bad_port_q <= bad_port_next;
      end
    end

    always_comb begin
      report_good = pending_q.valid && pending_q.kind == EVENT_REPORT;
      report_bad_port = bad_port_q;
    end

    // Event issue
    always_comb begin
      event_port = pending_q.port;
      event_cls = pending_q.cls;
      event_issue = '0;
      event_issue.valid = pending_q.valid;
      event_issue.kind = pending_q.kind;
      event_issue.now = slot_count[AGE_W-1:0];
      event_issue.occupancy = pending_q.occupancy;
      event_issue.grant_count = pending_q.grant_count;
      event_issue.write_off = pending_q.write_off;
      event_issue.port = event_port;
      event_issue.cls = event_cls;
      event_issue.addr = {event_port[PORT_SEL_W-1:0], event_cls};
      event_issue.fresh = reported_q[event_issue.addr] && !fence_resync_start[port];
      event_issue.voq_limit = voq_limit_group_q[port/GROUP_PORTS];
      event_issue.age_threshold = age_threshold_group_q[port/GROUP_PORTS];
    end

    // The register file has no reset, so a record reads as zero until its first event.
    always_comb begin
      record_valid_next = record_valid_q;
      record_valid_next[event_issue.addr] = 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_valid_q <= '0;
      end else if (event_issue.valid) begin
        record_valid_q <= record_valid_next;
      end
    end

    // A resync pulse clears the round before the event of its own cycle.
    always_comb begin
      reported_next = reported_q;
      if (fence_resync_start[port]) begin
        reported_next = '0;
      end
      if (report_good) begin
        reported_next[event_issue.addr] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reported_q <= '0;
      end else if (fence_resync_start[port] || report_good) begin
        reported_q <= reported_next;
      end
    end

    assign track_fence_round_done[port] = &reported_q;

    // Issue to compute
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_bad_port_s1 <= 1'b0;
      end else begin
        report_bad_port_s1 <= report_bad_port;
      end
    end

    // Load an event only on this port's own strobe. The kind, slot count and configuration are the
    // same on every port of a group, and without the enable synthesis merges them into one flop
    // that drives all ports. The event takes the limit and threshold of its issue cycle, so that an
    // event issued in the cycle of an apply strobe still uses the old values and the long wire from
    // the group copy ends at this register.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_s1 <= '0;
      end else if (event_issue.valid) begin
        event_s1 <= event_issue;
      end else begin
        event_s1.valid <= 1'b0;
      end
    end

    // Decide the record source at issue, one-hot, so that the compute stage selects with one gate.
    // No select is set for a record that has never been written, which reads as zero.
    always_comb begin
      bypass_newer_issue = event_s1.valid && event_s1.addr == event_issue.addr;
      bypass_older_issue = write_valid_s2 && write_addr_s2 == event_issue.addr;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        select_newer_s1 <= 1'b0;
        select_older_s1 <= 1'b0;
        select_read_s1  <= 1'b0;
      end else begin
        select_newer_s1 <= bypass_newer_issue;
        select_older_s1 <= bypass_older_issue && !bypass_newer_issue;
        select_read_s1 <= record_valid_q[event_issue.addr] && !bypass_newer_issue &&
            !bypass_older_issue;
      end
    end

    // VOQ record file
    chx_rf_1r1w #(
        .DEPTH(VOQS),
        .WIDTH(RECORD_W)
    ) u_record_file (
        .clk         (clk),
        .write_enable(write_valid_s2),
        .write_addr  (write_addr_s2),
        .write_data  (record_s2),
        .read_enable (event_issue.valid),
        .read_addr   (event_issue.addr),
        .read_data   (record_read_s1)
    );

    // Bypass the two writes the read missed
    always_comb begin
      record_current = ({RECORD_W{select_newer_s1}} & record_s2) |
          ({RECORD_W{select_older_s1}} & record_s3) | ({RECORD_W{select_read_s1}} & record_read_s1);
    end

    // Clamp the report
    always_comb begin
      report_s1 = event_s1.valid && event_s1.kind == EVENT_REPORT;
      report_clamp_s1 = report_s1 && event_s1.occupancy > event_s1.voq_limit;
      report_occupancy_s1 = report_clamp_s1 ? event_s1.voq_limit : event_s1.occupancy;
    end

    // Count update. The record keeps G - C rather than G, so the estimate needs no subtraction of the
    // grant count. A report always leaves G - C equal to F, whether or not it reconciles.
    always_comb begin
      record_counted = record_current;
      outstanding_reported = record_current.grant_count + record_current.outstanding -
          event_s1.grant_count;
      reconcile = 1'b0;
      case (event_s1.kind)
        EVENT_ANSWER: begin
          record_counted.in_flight = record_current.in_flight - 1'b1;
          if (event_s1.write_off) begin
            record_counted.outstanding = record_current.outstanding - 1'b1;
          end
        end
        EVENT_GRANT: begin
          record_counted.in_flight   = record_current.in_flight + 1'b1;
          record_counted.outstanding = record_current.outstanding + 1'b1;
        end
        default: begin
          record_counted.occupancy = report_occupancy_s1;
          record_counted.grant_count = event_s1.grant_count;
          record_counted.outstanding = OCC_W'(record_current.in_flight);
          reconcile = outstanding_reported != OCC_W'(record_current.in_flight);
        end
      endcase
    end

    // Estimates before and after the event
    always_comb begin
      fresh_next = event_s1.fresh || (event_s1.kind == EVENT_REPORT);
      estimate_nonzero_current = event_s1.fresh &&
          record_current.occupancy > record_current.outstanding;
      estimate_nonzero_next = fresh_next && record_counted.occupancy > record_counted.outstanding;
      estimate_next = '0;
      if (estimate_nonzero_next) begin
        estimate_next = record_counted.occupancy - record_counted.outstanding;
      end
    end

    // Age stamp and boost
    always_comb begin
      age_threshold_zero = event_s1.age_threshold == '0;
      age_reached = (event_s1.now - record_current.age_stamp) >= event_s1.age_threshold;
      stamp_age = event_s1.kind == EVENT_GRANT ||
          (!estimate_nonzero_current && estimate_nonzero_next);
      boost_next = estimate_nonzero_next && (stamp_age ? age_threshold_zero : age_reached);
    end

    always_comb begin
      record_next = record_counted;
      if (stamp_age) begin
        record_next.age_stamp = event_s1.now;
      end
    end

    // Compute to write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_valid_s2 <= 1'b0;
      end else begin
        write_valid_s2 <= event_s1.valid;
      end
    end

    always_ff @(posedge clk) begin
      write_addr_s2 <= event_s1.addr;
      record_s2 <= record_next;
      record_s3 <= record_s2;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        update_s2 <= '0;
        events_s2 <= '0;
      end else begin
        update_s2.valid <= event_s1.valid;
        update_s2.port <= event_s1.port;
        update_s2.cls <= event_s1.cls;
        update_s2.estimate <= estimate_next;
        update_s2.boost <= boost_next;
        events_s2.reconcile <= event_s1.valid && reconcile;
        events_s2.occupancy_clamp <= report_clamp_s1;
        events_s2.bad_report_port <= report_bad_port_s1;
      end
    end

    assign track_weight_update[port] = update_s2;
    assign track_csr_events[port] = events_s2;

    assign answer_in_compute[port] = event_s1.valid && event_s1.kind == EVENT_ANSWER;
    assign event_in_compute[port] = event_s1.valid;
    assign event_addr_compute[port] = event_s1.addr;
    assign record_in_compute[port] = record_current;
    assign record_write_valid[port] = write_valid_s2;
    assign record_write_addr[port] = write_addr_s2;
    assign record_write_data[port] = record_s2;
    assign in_flight_current[port] = record_current.in_flight;
    assign occupancy_written[port] = record_s2.occupancy;
    assign report_in_compute[port] = report_s1;
    assign report_occupancy_compute[port] = report_occupancy_s1;
    assign voq_limit_compute[port] = event_s1.voq_limit;
    assign event_port_in_range[port] = !event_issue.valid || ($bits(
        port_t
    ) + 1)'(event_port) < ($bits(
        port_t
    ) + 1)'(NPORTS);

  end

endmodule
