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

  // A lowered limit leaves older occupancies above it until their next report.
  occ_t voq_limit_q;
  logic limit_lowered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_limit_q <= '0;
      limit_lowered_q <= 1'b0;
    end else begin
      voq_limit_q <= voq_limit;
      if (voq_limit < voq_limit_q) begin
        limit_lowered_q <= 1'b1;
      end
    end
  end

  // Epsilon floor
  assert property (@(posedge clk) disable iff (!rst_n) weight_epsilon != '0)
  else $error("weight: epsilon is zero");

  for (genvar row = 0; row < NPORTS; row++) begin : g_row

    // Estimates written within the VOQ limit
    assert property (@(posedge clk) disable iff (!rst_n)
        track_weight_update[row].valid && !limit_lowered_q |->
        track_weight_update[row].estimate <= voq_limit)
    else
      $error(
          "weight: input %0d output %0d class %0d estimate %0d above limit %0d",
          row,
          track_weight_update[row].port,
          track_weight_update[row].cls,
          track_weight_update[row].estimate,
          voq_limit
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
