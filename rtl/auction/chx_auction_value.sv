// Auction stage 1: values and first top-two levels

module chx_auction_value
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8,
    parameter int unsigned GROUP_LEVELS = 2
) (
    input logic clk,
    input weight_t [NPORTS-1:0][NPORTS-1:0] s1_snapshot,
    // Stage 1 operands as seen by each input row, [input][output]
    input price_t [NPORTS-1:0][NPORTS-1:0] s1_price,
    input logic [NPORTS-1:0][NPORTS-1:0] s1_scheduled,
    input logic [NPORTS-1:0][NPORTS-1:0] s1_priority,
    input logic [NPORTS-1:0] s1_bidder,
    output top_two_t [NPORTS-1:0][NPORTS/(1<<GROUP_LEVELS)-1:0] s2_group,
    output logic [NPORTS-1:0] s2_bidder
);

  localparam int unsigned GROUP_SIZE = 1 << GROUP_LEVELS;
  localparam int unsigned NGROUPS = NPORTS / GROUP_SIZE;
  localparam int unsigned PAIRS = NPORTS / 2;
  localparam int unsigned FOLD_W = KEY_W + 1;

  typedef logic signed [FOLD_W-1:0] fold_t;

  key_t [NPORTS-1:0][NPORTS-1:0] value_key;
  top_two_t [NPORTS-1:0][PAIRS-1:0] pair_top_two;
  top_two_t [NPORTS-1:0][NGROUPS-1:0] group_top_two;

  // Keys of scheduled outputs
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned output_index = 0; output_index < NPORTS; output_index++) begin
        if (s1_scheduled[input_index][output_index]) begin
          value_key[input_index][output_index] = {
            value_t'({1'b0, s1_snapshot[input_index][output_index]})
                - value_t'({1'b0, s1_price[input_index][output_index]}),
            s1_priority[input_index][output_index]
          };
        end else begin
          value_key[input_index][output_index] = KEY_NONE;
        end
      end
    end
  end

  // Pair compare with the subtraction folded in
  // The sign of (2w_lo + pri_lo + 2p_hi) - (2w_hi + pri_hi + 2p_lo) ranks the pair without
  // waiting for either value, so the first level costs one carry-save adder and one carry chain.
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned pair_index = 0; pair_index < PAIRS; pair_index++) begin
        int unsigned lower;
        int unsigned upper;
        fold_t fold_difference;
        logic lower_wins;
        lower = 2 * pair_index;
        upper = lower + 1;
        fold_difference = fold_t'({
          s1_snapshot[input_index][lower], s1_priority[input_index][lower]
        }) + fold_t'({
          s1_price[input_index][upper], 1'b0
        }) - fold_t'({
          s1_snapshot[input_index][upper], s1_priority[input_index][upper]
        }) - fold_t'({
          s1_price[input_index][lower], 1'b0
        });
        lower_wins = !s1_scheduled[input_index][upper]
            || (s1_scheduled[input_index][lower] && !fold_difference[FOLD_W-1]);
        if (lower_wins) begin
          pair_top_two[input_index][pair_index].best   = value_key[input_index][lower];
          pair_top_two[input_index][pair_index].choice = port_t'(lower);
          pair_top_two[input_index][pair_index].weight = s1_snapshot[input_index][lower];
          pair_top_two[input_index][pair_index].second = value_key[input_index][upper];
        end else begin
          pair_top_two[input_index][pair_index].best   = value_key[input_index][upper];
          pair_top_two[input_index][pair_index].choice = port_t'(upper);
          pair_top_two[input_index][pair_index].weight = s1_snapshot[input_index][upper];
          pair_top_two[input_index][pair_index].second = value_key[input_index][lower];
        end
      end
    end
  end

  // Merge pairs into groups
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      top_two_t [PAIRS-1:0] level;
      level = pair_top_two[input_index];
      for (int unsigned width = PAIRS; width > NGROUPS; width = width / 2) begin
        for (int unsigned node = 0; node < width / 2; node++) begin
          level[node] = top_two_merge(level[2*node], level[2*node+1]);
        end
      end
      group_top_two[input_index] = level[NGROUPS-1:0];
    end
  end

  // Stage 2 registers
  always_ff @(posedge clk) begin
    s2_group  <= group_top_two;
    s2_bidder <= s1_bidder;
  end

endmodule
