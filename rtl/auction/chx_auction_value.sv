// Auction stage 1: values and group top-two

module chx_auction_value
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8,
    parameter int unsigned GROUP_LEVELS = 2
) (
    input logic clk,
    input logic rst_n,
    input weight_t [NPORTS-1:0][NPORTS-1:0] s1_snapshot,
    // Stage 1 operands as seen by each input row, [input][output]
    input price_or_none_t [NPORTS-1:0][NPORTS-1:0] s1_price,
    input logic [NPORTS-1:0][NPORTS-1:0] s1_priority,
    input logic [NPORTS-1:0] s1_bidder,
    output top_two_t [NPORTS-1:0][NPORTS/(1<<GROUP_LEVELS)-1:0] s2_group,
    output logic [NPORTS-1:0] s2_bidder
);

  localparam int unsigned GROUP_SIZE = 1 << GROUP_LEVELS;
  localparam int unsigned NGROUPS = NPORTS / GROUP_SIZE;
  typedef logic [GROUP_SIZE-1:0] member_mask_t;

  key_t [NPORTS-1:0][NPORTS-1:0] value_key;
  member_mask_t [NPORTS-1:0][NGROUPS-1:0][GROUP_SIZE-1:0] beats;
  member_mask_t [NPORTS-1:0][NGROUPS-1:0] winner;
  member_mask_t [NPORTS-1:0][NGROUPS-1:0] runner_up;
  top_two_t [NPORTS-1:0][NGROUPS-1:0] group_top_two;

  // Keys, modulo 2^VALUE_W
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned output_index = 0; output_index < NPORTS; output_index++) begin
        value_key[input_index][output_index] = {
          value_t'({1'b0, s1_snapshot[input_index][output_index]})
              - value_t'(s1_price[input_index][output_index]),
          s1_priority[input_index][output_index]
        };
      end
    end
  end

  // Compare every pair of outputs in a group, the subtraction folded in
  // The sign of (2w_lo + pri_lo + 2p_hi) - (2w_hi + pri_hi + 2p_lo) ranks a pair without
  // waiting for either value, and all pairs of the group are ranked at once, so the stage
  // crosses one carry chain and one one-hot select. The lower output wins equal keys. Each
  // compare is its own generate instance because the synthesis front end caps the loop
  // iterations that one procedure may unroll.
  for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_compare_row
    for (genvar group_index = 0; group_index < NGROUPS; group_index++) begin : g_compare_group
      for (genvar lower = 0; lower < GROUP_SIZE; lower++) begin : g_lower
        localparam int unsigned LOWER_PORT = group_index * GROUP_SIZE + lower;

        assign beats[input_index][group_index][lower][lower] = 1'b0;

        for (genvar upper = lower + 1; upper < GROUP_SIZE; upper++) begin : g_upper
          localparam int unsigned UPPER_PORT = group_index * GROUP_SIZE + upper;

          logic upper_wins;

          assign upper_wins = fold_negative(
              fold_t'({
                s1_snapshot[input_index][LOWER_PORT], s1_priority[input_index][LOWER_PORT]
              }),
              fold_t'({
                s1_price[input_index][UPPER_PORT], 1'b0
              }),
              fold_t'({
                s1_snapshot[input_index][UPPER_PORT], s1_priority[input_index][UPPER_PORT]
              }),
              fold_t'({
                s1_price[input_index][LOWER_PORT], 1'b0
              })
          );
          assign beats[input_index][group_index][lower][upper] = !upper_wins;
          assign beats[input_index][group_index][upper][lower] = upper_wins;
        end
      end
    end
  end

  // Best and second-best outputs of each group, one-hot
  for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_rank_row
    for (genvar group_index = 0; group_index < NGROUPS; group_index++) begin : g_rank_group
      chx_auction_rank #(
          .MEMBERS(GROUP_SIZE)
      ) u_rank (
          .beats    (beats[input_index][group_index]),
          .winner   (winner[input_index][group_index]),
          .runner_up(runner_up[input_index][group_index])
      );
    end
  end

  // Select the group fields
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned group_index = 0; group_index < NGROUPS; group_index++) begin
        top_two_t selected;
        selected = '0;
        for (int unsigned member = 0; member < GROUP_SIZE; member++) begin
          int unsigned port_index;
          port_index = group_index * GROUP_SIZE + member;
          if (winner[input_index][group_index][member]) begin
            selected.best   = selected.best | value_key[input_index][port_index];
            selected.choice = selected.choice | port_t'(port_index);
            selected.weight = selected.weight | s1_snapshot[input_index][port_index];
          end
          if (runner_up[input_index][group_index][member]) begin
            selected.second = selected.second | value_key[input_index][port_index];
          end
        end
        group_top_two[input_index][group_index] = selected;
      end
    end
  end

  // Stage 2 group fields
  always_ff @(posedge clk) begin
    s2_group <= group_top_two;
  end

  // Stage 2 bidder flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_bidder <= '0;
    end else begin
      s2_bidder <= s1_bidder;
    end
  end

endmodule
