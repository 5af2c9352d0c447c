// Multicast queues of one input

module chx_mc_track_input
  import chx_pkg::*;
  import chx_mc_track_pkg::*;
#(
    parameter int unsigned NPORTS = 8,
    parameter int unsigned LOST_W = $clog2(9 * NPORTS + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     age_tick,
    input  logic                                     request_select,
    input  logic                                     activate_select,
    input  logic                                     input_scheduled,
    input  logic       [  NPORTS-1:0]                outputs_scheduled,
    input  logic       [  NPORTS-1:0]                outputs_leaving,
    input  logic                                     input_leaving,
    input  logic                                     down_entry,
    input  mc_report_t                               report,
    input  mc_grant_t                                grant,
    input  logic       [  NPORTS-1:0]                grant_outputs,
    input  logic       [  NPORTS-1:0]                group_outputs,
    output mc_group_t                                request_group,
    output logic       [NCLASSES-1:0][   NPORTS-1:0] grantable,
    output mc_window_t [NCLASSES-1:0][   NPORTS-1:0] grantable_window,
    output mc_cell_t   [NCLASSES-1:0][MC_WINDOW-1:0] cells,
    output mc_seq_t    [NCLASSES-1:0]                released,
    output logic       [  LOST_W-1:0]                lost,
    output logic                                     conflict,
    output logic                                     past_range
);

  localparam int unsigned COUNT_W = $clog2(NPORTS + 1);

  typedef logic [LOST_W-1:0] lost_t;

  logic [NCLASSES-1:0] candidate_valid;
  mc_window_t [NCLASSES-1:0] candidate_window;
  mc_group_t [NCLASSES-1:0] candidate_group;
  logic [NCLASSES-1:0] class_conflict;
  logic [NCLASSES-1:0] class_past_range;
  logic [NCLASSES-1:0][MC_LOST_TERMS-1:0][COUNT_W-1:0] lost_counts;

  // Choose the class to activate, alternating while both have a candidate
  class_t prefer_q;
  class_t other;
  class_t chosen;
  mc_request_t request_next;
  mc_request_t request_q;
  logic activate;

  always_comb begin
    other = prefer_q ^ 1'b1;
    chosen = candidate_valid[prefer_q] ? prefer_q : other;
    request_next.valid = |candidate_valid;
    request_next.cls = chosen;
    request_next.window = candidate_window[chosen];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else if (request_select) begin
      request_q <= request_next;
    end
  end

  assign request_group = candidate_group[chosen];

  // Activate two cycles after the choice, once the group table has been read
  assign activate = activate_select && request_q.valid && input_scheduled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_q <= class_t'(CLASS_HI);
    end else if (activate) begin
      prefer_q <= request_q.cls ^ 1'b1;
    end
  end

  for (genvar cls = 0; cls < NCLASSES; cls++) begin : g_class

    chx_mc_track_queue #(
        .NPORTS (NPORTS),
        .COUNT_W(COUNT_W)
    ) u_queue (
        .clk              (clk),
        .rst_n            (rst_n),
        .age_tick         (age_tick),
        .input_scheduled  (input_scheduled),
        .outputs_scheduled(outputs_scheduled),
        .outputs_leaving  (outputs_leaving),
        .input_leaving    (input_leaving),
        .down_entry       (down_entry),
        .report_valid     (report.valid && report.cls == class_t'(cls)),
        .report_seq       (report.seq),
        .report_group     (report.group),
        .grant_valid      (grant.valid && grant.cls == class_t'(cls)),
        .grant_window     (grant.window),
        .grant_seq        (grant.seq),
        .grant_outputs    (grant_outputs),
        .activate_valid   (activate && request_q.cls == class_t'(cls)),
        .activate_window  (request_q.window),
        .activate_fanout  (group_outputs),
        .candidate_valid  (candidate_valid[cls]),
        .candidate_window (candidate_window[cls]),
        .candidate_group  (candidate_group[cls]),
        .released         (released[cls]),
        .grantable        (grantable[cls]),
        .grantable_window (grantable_window[cls]),
        .cells            (cells[cls]),
        .conflict         (class_conflict[cls]),
        .past_range       (class_past_range[cls]),
        .lost_counts      (lost_counts[cls])
    );

  end

  // Sum the lost copies of both classes in a balanced tree
  localparam int unsigned TERMS = NCLASSES * MC_LOST_TERMS;
  localparam int unsigned TREE_LEAVES = 1 << $clog2(TERMS);

  lost_t lost_tree[TREE_LEAVES];
  lost_t lost_sum;
  lost_t lost_q;

  always_comb begin
    for (int unsigned leaf = 0; leaf < TREE_LEAVES; leaf++) begin
      lost_tree[leaf] = '0;
    end
    for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
      for (int unsigned term = 0; term < MC_LOST_TERMS; term++) begin
        lost_tree[cls*MC_LOST_TERMS+term] = lost_t'(lost_counts[cls][term]);
      end
    end
    for (int unsigned width = TREE_LEAVES; width > 1; width = width / 2) begin
      for (int unsigned leaf = 0; leaf < width / 2; leaf++) begin
        lost_tree[leaf] = lost_tree[2*leaf] + lost_tree[2*leaf+1];
      end
    end
    lost_sum = lost_tree[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_sum;
    end
  end

  assign lost = lost_q;
  assign conflict = |class_conflict;
  assign past_range = |class_past_range;

endmodule
