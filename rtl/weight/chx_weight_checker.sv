// Pair weight checker

module chx_weight_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic        [NPORTS-1:0]                           fence_scheduled,
    input weight_t     [NPORTS-1:0][NPORTS-1:0]               weight_matrix,
    input occ_t        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] weight_estimate,
    input weight_t                                            weight_epsilon,
    input occ_t                                               voq_limit,
    input est_update_t [NPORTS-1:0]                           track_weight_update
);

  // The tracker applies an event two cycles before its update arrives here, and the event takes the
  // limit that is live in its apply cycle.
  localparam int unsigned APPLY_TO_UPDATE = 2;
  localparam int unsigned PORT_SEL_W = $clog2(NPORTS);

  typedef logic [OCC_W:0] estimate_step_t;

  occ_t [APPLY_TO_UPDATE-1:0] voq_limit_history_q;
  occ_t                       voq_limit_applied;

  // Delay the limit to each update's apply cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_limit_history_q <= {APPLY_TO_UPDATE{CFG_RESET.voq_limit}};
    end else begin
      voq_limit_history_q <= {voq_limit_history_q[APPLY_TO_UPDATE-2:0], voq_limit};
    end
  end

  assign voq_limit_applied = voq_limit_history_q[APPLY_TO_UPDATE-1];

  // Epsilon floor
  assert property (@(posedge clk) disable iff (!rst_n) weight_epsilon != '0)
  else $error("weight: epsilon is zero");

  for (genvar row = 0; row < NPORTS; row++) begin : g_row

    occ_t [    NPORTS-1:0][NCLASSES-1:0] estimate_last_q;
    logic                                update_in_range;
    logic [PORT_SEL_W-1:0]               update_output;
    occ_t                                estimate_previous;

    assign update_in_range = track_weight_update[row].valid &&
        (PORT_W + 1)'(track_weight_update[row].port) < (PORT_W + 1)'(NPORTS);
    assign update_output = track_weight_update[row].port[PORT_SEL_W-1:0];
    assign estimate_previous = estimate_last_q[update_output][track_weight_update[row].cls];

    // Keep the last estimate of every VOQ
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        estimate_last_q <= '0;
      end else if (update_in_range) begin
        estimate_last_q[update_output][track_weight_update[row].cls] <=
            track_weight_update[row].estimate;
      end
    end

    // A lowered limit keeps a held Q until the VOQ's next report. Only a report can raise an estimate
    // by more than one, and it leaves the estimate within the limit of its apply cycle.
    assert property (@(posedge clk) disable iff (!rst_n)
        update_in_range |-> track_weight_update[row].estimate <= voq_limit_applied ||
        estimate_step_t'(track_weight_update[row].estimate) <=
        estimate_step_t'(estimate_previous) + 1'b1)
    else
      $error(
          "weight: input %0d output %0d class %0d estimate %0d above limit %0d, previous %0d",
          row,
          track_weight_update[row].port,
          track_weight_update[row].cls,
          track_weight_update[row].estimate,
          voq_limit_applied,
          estimate_previous
      );

    for (genvar column = 0; column < NPORTS; column++) begin : g_column

      // Unscheduled rows and columns weigh zero
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          fence_scheduled[row]
      ) || !$past(
          fence_scheduled[column]
      ) |-> weight_matrix[row][column] == '0)
      else
        $error(
            "weight: pair %0d,%0d weighs %0d while not scheduled",
            row,
            column,
            weight_matrix[row][column]
        );

      // Nonzero weight needs a live estimate
      assert property (@(posedge clk) disable iff (!rst_n)
          weight_matrix[row][column] != '0 |-> $past(
          weight_estimate[row][column]
      ) != '0)
      else
        $error(
            "weight: pair %0d,%0d weighs %0d with both estimates zero",
            row,
            column,
            weight_matrix[row][column]
        );

    end
  end

endmodule

bind chx_weight chx_weight_checker #(
    .NPORTS(NPORTS)
) u_weight_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .fence_scheduled    (fence_scheduled),
    .weight_matrix      (weight_matrix),
    .weight_estimate    (weight_estimate),
    .weight_epsilon     (weight_epsilon),
    .voq_limit          (cfg.voq_limit),
    .track_weight_update(track_weight_update)
);
