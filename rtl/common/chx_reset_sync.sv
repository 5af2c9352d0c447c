// Reset synchronizer

module chx_reset_sync #(
    parameter int unsigned STAGES = 3
) (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n,
    output logic rst_early_n
);

  logic [STAGES-1:0] sync_q;

  // Assert at once, release after STAGES clock edges
  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n  = sync_q[STAGES-1];

  // Release one edge ahead of rst_sync_n, for output registers that must be loaded by the edge at which
  // the rest of the logic leaves reset. The tap is taken after two stages, never from the first, which
  // can still be resolving on the release edge.
  assign rst_early_n = sync_q[STAGES-2];

endmodule
