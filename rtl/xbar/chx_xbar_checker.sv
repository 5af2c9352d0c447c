// Crossbar checker

module chx_xbar_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input phase_t              slot_phase,
    input word_t  [NPORTS-1:0] rx_xbar_word,
    input route_t [NPORTS-1:0] slot_xbar_route,
    input route_t [NPORTS-1:0] route_s2_q,
    input word_t  [NPORTS-1:0] xbar_tx_word
);

  localparam phase_t ROUTE_LOAD_PHASE = 2'd3;

  word_t [NPORTS-1:0] rx_word_past_q;
  logic  [NPORTS-1:0] route_s2_in_range;
  word_t [NPORTS-1:0] routed_past_word;

  // Input words one cycle back
  always_ff @(posedge clk) begin
    rx_word_past_q <= rx_xbar_word;
  end

  // Routed input word one cycle back
  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      route_s2_in_range[output_port] = 32'(route_s2_q[output_port].source) < NPORTS;
      routed_past_word[output_port]  = '0;
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        if (route_s2_q[output_port].source == port_t'(input_port)) begin
          routed_past_word[output_port] = rx_word_past_q[input_port];
        end
      end
    end
  end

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

    // Every word leaves two cycles after it enters, from the routed input
    assert property (@(posedge clk) disable iff (!rst_n)
        route_s2_in_range[output_port] |=>
        xbar_tx_word[output_port] == $past(
        routed_past_word[output_port]
    ))
    else $error("xbar output %0d: word differs from the word of its routed input", output_port);

  end

endmodule

bind chx_xbar chx_xbar_checker #(
    .NPORTS(NPORTS)
) u_xbar_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_phase     (slot_phase),
    .rx_xbar_word   (rx_xbar_word),
    .slot_xbar_route(slot_xbar_route),
    .route_s2_q     (route_s2_q),
    .xbar_tx_word   (xbar_tx_word)
);
