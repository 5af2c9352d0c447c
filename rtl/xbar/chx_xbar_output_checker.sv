// Crossbar output checker

module chx_xbar_output_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input word_t [NPORTS-1:0] rx_xbar_word,
    input port_t              route_s2_source,
    input word_t              xbar_tx_word
);

  word_t [NPORTS-1:0] rx_word_past_q;
  logic               route_s2_in_range;
  word_t              routed_past_word;

  // Hold input words one cycle
  always_ff @(posedge clk) begin
    rx_word_past_q <= rx_xbar_word;
  end

  // Pick the routed input word one cycle back
  always_comb begin
    route_s2_in_range = 32'(route_s2_source) < NPORTS;
    routed_past_word  = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      if (route_s2_source == port_t'(input_port)) begin
        routed_past_word = rx_word_past_q[input_port];
      end
    end
  end

  // Every word leaves two cycles after it enters, from the routed input
  assert property (@(posedge clk) disable iff (!rst_n) route_s2_in_range |=> xbar_tx_word == $past(
      routed_past_word
  ))
  else $error("xbar output %m: word differs from the word of its routed input");

endmodule

bind chx_xbar_output chx_xbar_output_checker #(
    .NPORTS(NPORTS)
) u_xbar_output_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_xbar_word   (rx_xbar_word),
    .route_s2_source(route_s2_q.source),
    .xbar_tx_word   (xbar_tx_word)
);
