// Crossbar checker

module chx_xbar_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input phase_t              slot_phase,
    input route_t [NPORTS-1:0] slot_xbar_route
);

  localparam phase_t ROUTE_LOAD_PHASE = 2'd3;

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_output

    // Routes name existing inputs
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_xbar_route[output_port].valid |-> 32'(slot_xbar_route[output_port].source) < NPORTS)
    else
      $error(
          "xbar output %0d: route source %0d at or above %0d",
          output_port,
          slot_xbar_route[output_port].source,
          NPORTS
      );

    // Routes form a partial permutation
    for (genvar other_port = output_port + 1; other_port < NPORTS; other_port++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_phase == ROUTE_LOAD_PHASE && slot_xbar_route[output_port].valid &&
          slot_xbar_route[other_port].valid |->
          slot_xbar_route[output_port].source != slot_xbar_route[other_port].source)
      else
        $error(
            "xbar outputs %0d and %0d: both routed from input %0d",
            output_port,
            other_port,
            slot_xbar_route[output_port].source
        );
    end

  end

endmodule

bind chx_xbar chx_xbar_checker #(
    .NPORTS(NPORTS)
) u_xbar_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_phase     (slot_phase),
    .slot_xbar_route(slot_xbar_route)
);
