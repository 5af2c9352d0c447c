// Commit scoreboard checker

module chx_commit_formal_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input occ_t   [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] weight_estimate,
    input grant_t [NPORTS-1:0]                           commit_grant,
    input logic                                          commit_grant_strobe
);

  // Cells left for the matching that a strobe cycle captures, and for the one
  // captured at the strobe before, as signed counts. At most three own grants
  // are taken off, so an estimate above four is held as four.
  localparam int unsigned LEFT_W = 4;
  localparam int unsigned LEFT_CAP = 4;

  typedef logic signed [LEFT_W-1:0] left_t;

  logic  [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] granted_hit;
  logic  [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] granted_before_q;
  left_t [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] left_next_q;
  left_t [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] left_due_q;
  logic  [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] exhausted;
  left_t [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] estimate_capped;

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          estimate_capped[input_port][output_port][cls] =
              weight_estimate[input_port][output_port][cls] > occ_t'(LEFT_CAP) ?
              left_t'(LEFT_CAP) : left_t'(weight_estimate[input_port][output_port][cls]);
        end
      end
    end
  end

  always_comb begin
    granted_hit = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      if (commit_grant_strobe && commit_grant[input_port].valid
          && int'(commit_grant[input_port].port) < NPORTS) begin
        granted_hit[input_port][commit_grant[input_port].port][commit_grant[input_port].cls] = 1'b1;
      end
    end
  end

  // The strobe cycle is also the capture cycle of the matching strobed two
  // strobes later. The grants of this strobe and the one before may both be
  // missing from the estimate then, as a grant reaches it GRANT_EST_MAX cycles
  // after its strobe, and the grants of the strobe in between are decided but
  // not yet strobed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_before_q <= '0;
      left_next_q      <= {NPORTS{{NPORTS{{NCLASSES{left_t'(LEFT_CAP)}}}}}};
      left_due_q       <= {NPORTS{{NPORTS{{NCLASSES{left_t'(LEFT_CAP)}}}}}};
    end else if (commit_grant_strobe) begin
      granted_before_q <= granted_hit;
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
            left_next_q[input_port][output_port][cls] <=
                estimate_capped[input_port][output_port][cls]
                - left_t'(granted_hit[input_port][output_port][cls])
                - left_t'(granted_before_q[input_port][output_port][cls]);
            left_due_q[input_port][output_port][cls] <= left_next_q[input_port][output_port][cls]
                - left_t'(granted_hit[input_port][output_port][cls]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          exhausted[input_port][output_port][cls] =
              left_due_q[input_port][output_port][cls] <= left_t'(0);
        end
      end
    end
  end

  // No grant beyond the estimate less the own grants it may lack (DR-4)
  for (genvar input_port = 0; input_port < NPORTS; input_port++) begin : g_input
    for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_output
      for (genvar cls = 0; cls < NCLASSES; cls++) begin : g_class
        assert property (@(posedge clk) disable iff (!rst_n)
            !(granted_hit[input_port][output_port][cls]
              && exhausted[input_port][output_port][cls]))
        else
          $error(
              "commit input %0d output %0d class %0d: granted beyond its estimate",
              input_port,
              output_port,
              cls
          );
      end
    end
  end

endmodule

bind chx_commit chx_commit_formal_checker #(
    .NPORTS(NPORTS)
) u_commit_formal_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .weight_estimate    (weight_estimate),
    .commit_grant       (commit_grant),
    .commit_grant_strobe(commit_grant_strobe)
);
