// VOQ request tracker

module chx_req_track
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                       clk,
    // The bound checker samples rst_n in its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  phase_t                     slot_phase,
    // The age stamp keeps only the low AGE_W bits of the slot count.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                      slot_count,
    /* verilator lint_on UNUSEDSIGNAL */
    // The tracker reads the VOQ limit and the age threshold only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Contract cycles of the four events of a slot
  localparam phase_t ANSWER_PHASE = 2'd2;
  localparam phase_t REPORT_A_PHASE = 2'd3;
  localparam phase_t REPORT_B_PHASE = 2'd0;
  localparam phase_t GRANT_PHASE = 2'd1;

  typedef logic [VOQ_ADDR_W-1:0] voq_addr_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;

  typedef enum logic [1:0] {
    EVENT_ANSWER = 2'd0,
    EVENT_REPORT = 2'd1,
    EVENT_GRANT  = 2'd2
  } event_kind_e;

  // VOQ record: Q, C, G, F and T
  typedef struct packed {
    occ_t      occupancy;
    occ_t      grant_count;
    occ_t      charged;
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
    logic        record_valid;
    logic        fresh;
    age_t        now;
  } track_event_t;

  // Event timing shared by every port
  logic answer_strobe_q;
  logic grant_strobe_q;
  logic grant_strobe_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_strobe_q <= 1'b0;
    end else begin
      answer_strobe_q <= slot_answer_strobe;
    end
  end

  // Grant values stay held, so only the strobe is delayed to the grant phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_strobe_q  <= 1'b0;
      grant_strobe_q2 <= 1'b0;
    end else begin
      grant_strobe_q  <= commit_grant_strobe;
      grant_strobe_q2 <= grant_strobe_q;
    end
  end

  // Per-port views for the bound checker
  logic      [NPORTS-1:0] answer_in_compute;
  logic      [NPORTS-1:0] report_in_issue;
  occ_t      [NPORTS-1:0] report_occupancy_issue;
  inflight_t [NPORTS-1:0] in_flight_current;
  occ_t      [NPORTS-1:0] occupancy_written;
  logic      [NPORTS-1:0] event_port_in_range;

  for (genvar port = 0; port < NPORTS; port++) begin : g_port

    report_t report_b_q;
    report_t report_selected;
    logic report_in_range;
    logic report_good;
    logic report_bad_port;
    logic report_clamp;
    occ_t report_occupancy;
    logic answer_event;
    logic grant_event;
    track_event_t event_issue;
    port_t event_port;
    class_t event_cls;

    logic [VOQS-1:0] record_valid_q;
    logic [VOQS-1:0] record_valid_next;
    logic [VOQS-1:0] reported_q;
    logic [VOQS-1:0] reported_next;

    track_event_t event_s1;
    logic report_clamp_s1;
    logic report_bad_port_s1;
    logic bypass_newer_s1;
    logic bypass_older_s1;
    track_record_t record_read_s1;
    track_record_t record_current;
    track_record_t record_counted;
    track_record_t record_next;
    occ_t charged_outstanding_current;
    occ_t charged_outstanding_next;
    occ_t estimate_current;
    occ_t estimate_next;
    occ_t reconciled_charge;
    logic reconcile;
    logic fresh_next;
    logic age_reached;
    logic stamp_age;
    logic boost_next;

    logic write_valid_s2;
    voq_addr_t write_addr_s2;
    track_record_t record_s2;
    track_record_t record_s3;
    est_update_t update_s2;
    track_events_t events_s2;

    // Report B is held only for its own slot but applied in the first cycle of the next.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_b_q <= '0;
      end else if (slot_phase == REPORT_A_PHASE) begin
        report_b_q <= rx_track_report_b[port];
      end
    end

    // Report screening
    always_comb begin
      report_selected = (slot_phase == REPORT_A_PHASE) ? rx_track_report_a[port] : report_b_q;
      report_in_range = ($bits(port_t) + 1)'(report_selected.port) < ($bits(port_t) + 1)'(NPORTS);
      report_good = 1'b0;
      report_bad_port = 1'b0;
      if (slot_phase == REPORT_A_PHASE || slot_phase == REPORT_B_PHASE) begin
        report_good = report_selected.valid && report_in_range;
        report_bad_port = report_selected.valid && !report_in_range;
      end
    end

    always_comb begin
      report_clamp = report_good && (report_selected.occupancy > cfg.voq_limit);
      report_occupancy = report_clamp ? cfg.voq_limit : report_selected.occupancy;
    end

    always_comb begin
      answer_event = (slot_phase == ANSWER_PHASE) && answer_strobe_q && slot_answer[port].granted;
      grant_event = (slot_phase == GRANT_PHASE) && grant_strobe_q2 && commit_slot_grant[port].valid;
    end

    // Event issue
    always_comb begin
      event_issue = '0;
      event_issue.valid = answer_event || report_good || grant_event;
      event_issue.now = slot_count[AGE_W-1:0];
      event_issue.occupancy = report_occupancy;
      event_issue.grant_count = report_selected.grant_count;
      event_issue.write_off = slot_answer[port].fate != FATE_FORWARDED;
      case (slot_phase)
        ANSWER_PHASE: begin
          event_issue.kind = EVENT_ANSWER;
          event_port = slot_answer[port].port;
          event_cls = slot_answer[port].cls;
        end
        GRANT_PHASE: begin
          event_issue.kind = EVENT_GRANT;
          event_port = commit_slot_grant[port].port;
          event_cls = commit_slot_grant[port].cls;
        end
        default: begin
          event_issue.kind = EVENT_REPORT;
          event_port = report_selected.port;
          event_cls = report_selected.cls;
        end
      endcase
      event_issue.port = event_port;
      event_issue.cls = event_cls;
      event_issue.addr = {event_port[PORT_SEL_W-1:0], event_cls};
      event_issue.record_valid = record_valid_q[event_issue.addr];
      event_issue.fresh = reported_q[event_issue.addr] && !fence_resync_start[port];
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
        report_clamp_s1 <= 1'b0;
        report_bad_port_s1 <= 1'b0;
      end else begin
        report_clamp_s1 <= report_clamp;
        report_bad_port_s1 <= report_bad_port;
      end
    end

    // Load an event only on this port's own strobe. The kind and slot count are the same on every
    // port, and without the enable synthesis merges them into one flop that drives all ports.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_s1 <= '0;
      end else if (event_issue.valid) begin
        event_s1 <= event_issue;
      end else begin
        event_s1.valid <= 1'b0;
      end
    end

    // Bypass hits are decided at issue to keep the compare out of the compute stage.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bypass_newer_s1 <= 1'b0;
        bypass_older_s1 <= 1'b0;
      end else begin
        bypass_newer_s1 <= event_s1.valid && event_s1.addr == event_issue.addr;
        bypass_older_s1 <= write_valid_s2 && write_addr_s2 == event_issue.addr;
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

    // Bypass of the two writes the read missed
    always_comb begin
      if (bypass_newer_s1) begin
        record_current = record_s2;
      end else if (bypass_older_s1) begin
        record_current = record_s3;
      end else if (!event_s1.record_valid) begin
        record_current = '0;
      end else begin
        record_current = record_read_s1;
      end
    end

    // Count update
    always_comb begin
      record_counted = record_current;
      reconciled_charge = event_s1.grant_count + OCC_W'(record_current.in_flight);
      reconcile = 1'b0;
      case (event_s1.kind)
        EVENT_ANSWER: begin
          record_counted.in_flight = record_current.in_flight - 1'b1;
          if (event_s1.write_off) begin
            record_counted.charged = record_current.charged - 1'b1;
          end
        end
        EVENT_GRANT: begin
          record_counted.in_flight = record_current.in_flight + 1'b1;
          record_counted.charged   = record_current.charged + 1'b1;
        end
        default: begin
          record_counted.occupancy = event_s1.occupancy;
          record_counted.grant_count = event_s1.grant_count;
          record_counted.charged = reconciled_charge;
          reconcile = record_current.charged != reconciled_charge;
        end
      endcase
    end

    // Estimates before and after the event
    always_comb begin
      fresh_next = event_s1.fresh || (event_s1.kind == EVENT_REPORT);
      charged_outstanding_current = record_current.charged - record_current.grant_count;
      charged_outstanding_next = record_counted.charged - record_counted.grant_count;
      estimate_current = '0;
      estimate_next = '0;
      if (event_s1.fresh && record_current.occupancy > charged_outstanding_current) begin
        estimate_current = record_current.occupancy - charged_outstanding_current;
      end
      if (fresh_next && record_counted.occupancy > charged_outstanding_next) begin
        estimate_next = record_counted.occupancy - charged_outstanding_next;
      end
    end

    // Age stamp and boost
    always_comb begin
      age_reached = (event_s1.now - record_current.age_stamp) >= cfg.age_threshold;
      stamp_age = (event_s1.kind == EVENT_GRANT) || (estimate_current == '0 && estimate_next != '0);
      boost_next = (estimate_next != '0) && (stamp_age ? (cfg.age_threshold == '0) : age_reached);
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
    assign in_flight_current[port] = record_current.in_flight;
    assign occupancy_written[port] = record_s2.occupancy;
    assign report_in_issue[port] = report_good;
    assign report_occupancy_issue[port] = report_occupancy;
    assign event_port_in_range[port] = !event_issue.valid || ($bits(
        port_t
    ) + 1)'(event_port) < ($bits(
        port_t
    ) + 1)'(NPORTS);

  end

endmodule
