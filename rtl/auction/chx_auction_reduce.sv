// Auction stage 2: top-two reduction

module chx_auction_reduce
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS  = 8,
    parameter int unsigned NGROUPS = 2
) (
    input logic clk,
    input top_two_t [NPORTS-1:0][NGROUPS-1:0] s2_group,
    input logic [NPORTS-1:0] s2_bidder,
    input logic s2_lone,
    output port_t [NPORTS-1:0] s3_choice,
    output weight_t [NPORTS-1:0] s3_best_weight,
    output value_t [NPORTS-1:0] s3_best_value,
    output value_t [NPORTS-1:0] s3_second_value,
    output logic [NPORTS-1:0] s3_bidder
);

  port_t   [NPORTS-1:0] choice;
  weight_t [NPORTS-1:0] best_weight;
  value_t  [NPORTS-1:0] best_value;
  value_t  [NPORTS-1:0] second_value;

  // Merge groups per input
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      top_two_t [NGROUPS-1:0] level;
      level = s2_group[input_index];
      for (int unsigned width = NGROUPS; width > 1; width = width / 2) begin
        for (int unsigned node = 0; node < width / 2; node++) begin
          level[node] = top_two_merge(level[2*node], level[2*node+1]);
        end
      end
      choice[input_index] = level[0].choice;
      best_weight[input_index] = level[0].weight;
      best_value[input_index] = value_t'(level[0].best >>> 1);
      second_value[input_index] = value_t'(level[0].second >>> 1);
    end
  end

  // Stage 3 registers
  // A lone candidate prices against zero, so its second value becomes min(v, 0).
  always_ff @(posedge clk) begin
    s3_choice <= choice;
    s3_best_weight <= best_weight;
    s3_best_value <= best_value;
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      if (!s2_lone) begin
        s3_second_value[input_index] <= second_value[input_index];
      end else if (best_value[input_index][VALUE_W-1]) begin
        s3_second_value[input_index] <= best_value[input_index];
      end else begin
        s3_second_value[input_index] <= '0;
      end
    end
    s3_bidder <= s2_bidder;
  end

endmodule
