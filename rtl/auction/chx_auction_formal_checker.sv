// Auction ownership checker

module chx_auction_formal_checker
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic  [NCONTEXTS-1:0][NPORTS-1:0] ctx_assigned_q,
    input port_t [NCONTEXTS-1:0][NPORTS-1:0] ctx_output_q
);

  // Held pairs, [context][input][output] and [context][output][input]
  logic [NCONTEXTS-1:0][NPORTS-1:0][NPORTS-1:0] input_holds;
  logic [NCONTEXTS-1:0][NPORTS-1:0][NPORTS-1:0] output_holders;

  always_comb begin
    for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
      for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
        for (int unsigned output_index = 0; output_index < NPORTS; output_index++) begin
          input_holds[context_index][input_index][output_index] =
              ctx_assigned_q[context_index][input_index]
              && ctx_output_q[context_index][input_index] == port_t'(output_index);
          output_holders[context_index][output_index][input_index] =
              input_holds[context_index][input_index][output_index];
        end
      end
    end
  end

  for (genvar context_index = 0; context_index < NCONTEXTS; context_index++) begin : g_context

    // No output held by two inputs of one context
    for (genvar output_index = 0; output_index < NPORTS; output_index++) begin : g_output
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          output_holders[context_index][output_index]
      ))
      else
        $error(
            "auction: context %0d output %0d held by inputs %b",
            context_index,
            output_index,
            output_holders[context_index][output_index]
        );
    end

    // No input holding two outputs, and an assigned input holds a port of the build
    for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_input
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          input_holds[context_index][input_index]
      ) && (|input_holds[context_index][input_index]) == ctx_assigned_q[context_index][input_index])
      else
        $error(
            "auction: context %0d input %0d assigned %b holds outputs %b",
            context_index,
            input_index,
            ctx_assigned_q[context_index][input_index],
            input_holds[context_index][input_index]
        );
    end

  end

endmodule

bind chx_auction chx_auction_formal_checker #(
    .NPORTS(NPORTS)
) u_auction_formal_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctx_assigned_q(ctx_assigned_q),
    .ctx_output_q  (ctx_output_q)
);
