// Auction stage 3: bid prices and per-output winners

module chx_auction_increment
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,
    input port_t [NPORTS-1:0] s3_choice,
    input weight_t [NPORTS-1:0] s3_best_weight,
    input second_candidate_t [NPORTS-1:0] s3_own_candidate,
    input second_candidate_t [NPORTS-1:0] s3_runner_up_candidate,
    input logic [NPORTS-1:0] s3_take_own,
    input logic [NPORTS-1:0] s3_bidder,
    input price_t [NPORTS-1:0] s3_price,
    input logic [NPORTS-1:0] s3_priority,
    input logic s3_first,
    input logic [NPORTS-1:0] s3_assigned,
    input port_t [NPORTS-1:0] s3_output,
    input weight_t [NPORTS-1:0] s3_held_weight,
    input weight_t s3_epsilon,
    input price_t s3_renorm_price,
    output logic [NPORTS-1:0] s4_won,
    output port_t [NPORTS-1:0] s4_choice,
    output logic [NPORTS-1:0][NPORTS-1:0] s4_choice_onehot,
    output price_t [NPORTS-1:0] s4_bid_price,
    output logic [NPORTS-1:0] s4_saturated,
    output price_t [NPORTS-1:0] s4_kept_price,
    output logic [NPORTS-1:0] s4_keep,
    output port_t [NPORTS-1:0] s4_output,
    output weight_t [NPORTS-1:0] s4_weight_choice,
    output weight_t [NPORTS-1:0] s4_weight_kept,
    output logic [NPORTS-1:0] s4_weight_select
);

  localparam int unsigned INDEX_W = $clog2(NPORTS);
  localparam int unsigned SUM_W = BID_W + 1;
  localparam int unsigned RANK_GROUP_W = 5;
  localparam int unsigned RANK_GROUPS = (KEY_W + RANK_GROUP_W - 1) / RANK_GROUP_W;

  typedef logic signed [SUM_W-1:0] sum_t;

  increment_t [NPORTS-1:0] increment;
  value_t [NPORTS-1:0] second_value;
  logic [NPORTS-1:0][NPORTS-1:0] choice_onehot;
  logic [NPORTS-1:0][NPORTS-1:0] pair_lower_wins;
  logic [NPORTS-1:0][NPORTS-1:0] loses;
  logic [NPORTS-1:0] won;
  logic [NPORTS-1:0] got_bid;
  logic [NPORTS-1:0] keep;
  price_t [NPORTS-1:0] bid_price;
  logic [NPORTS-1:0] saturated;
  price_t [NPORTS-1:0] kept_price;
  logic [NPORTS-1:0] weight_select;
  price_t saturated_price;

  // Saturated price after renormalization
  always_comb begin
    saturated_price = PRICE_MAX - s3_renorm_price;
  end

  // Take the second value and the increment that stage 2 picked
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      if (s3_take_own[input_index]) begin
        increment[input_index] = s3_own_candidate[input_index].increment;
        second_value[input_index] = s3_own_candidate[input_index].second_value;
      end else begin
        increment[input_index] = s3_runner_up_candidate[input_index].increment;
        second_value[input_index] = s3_runner_up_candidate[input_index].second_value;
      end
    end
  end

  // Bid price per input
  // The bid p + (v - u + eps) equals w - u + eps, where w is the snapshot weight that the value
  // tree carries with its best key, so no price of the chosen output is looked up here. Since
  // v >= u, both sums lie in 0 .. 2^20 - 1.
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      saturated[input_index] = sum_t'({1'b0, s3_best_weight[input_index]})
          - sum_t'(second_value[input_index]) + sum_t'({1'b0, s3_epsilon})
          > sum_t'({1'b0, PRICE_MAX});
      bid_price[input_index] = saturated[input_index] ? saturated_price
          : price_t'(sum_t'({1'b0, s3_best_weight[input_index]})
          - sum_t'(second_value[input_index]) + sum_t'({1'b0, s3_epsilon})
          - sum_t'({1'b0, s3_renorm_price}));
    end
  end

  // Bid decode
  always_comb begin
    got_bid = '0;
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned output_index = 0; output_index < NPORTS; output_index++) begin
        choice_onehot[input_index][output_index] = s3_bidder[input_index]
            && s3_choice[input_index] == port_t'(output_index);
      end
      got_bid = got_bid | choice_onehot[input_index];
    end
  end

  // Renormalized price of outputs without a bid, zero where a bid replaces it
  always_comb begin
    for (int unsigned output_index = 0; output_index < NPORTS; output_index++) begin
      if (got_bid[output_index] || s3_price[output_index] < s3_renorm_price) begin
        kept_price[output_index] = '0;
      end else begin
        kept_price[output_index] = s3_price[output_index] - s3_renorm_price;
      end
    end
  end

  // Displacement of held outputs
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      keep[input_index] = !s3_first && s3_assigned[input_index]
          && !got_bid[s3_output[input_index][INDEX_W-1:0]];
    end
  end

  // Pairwise increment comparison
  // One comparison per input pair serves every output, because only inputs that chose the
  // same output compete. Epsilon is common to both increments and drops out, so the
  // increments v - u, with the input's priority bit below, rank the pair. The lower input wins
  // equal keys. Each compare is its own generate instance because the synthesis front end caps
  // the loop iterations that one procedure may unroll.
  // The compare is cut into groups of RANK_GROUP_W bits whose carry terms are kept nets, because
  // synthesis otherwise maps it as one carry chain that sees none of the wire delay around it.
  for (genvar lower = 0; lower < NPORTS; lower++) begin : g_lower
    assign pair_lower_wins[lower][lower] = 1'b1;

    for (genvar upper = lower + 1; upper < NPORTS; upper++) begin : g_upper
      logic [KEY_W-1:0] lower_key;
      logic [KEY_W-1:0] upper_inverted;
      logic [KEY_W-1:0] bit_generate;
      logic [KEY_W-1:0] bit_propagate;
      (* keep *) logic [RANK_GROUPS-1:0] group_generate;
      (* keep *) logic [RANK_GROUPS-1:1] group_propagate;

      // Form the carry of lower + ~upper + 1, the +1 folded into bit 0
      assign lower_key = {increment[lower], s3_priority[lower]};
      assign upper_inverted = ~{increment[upper], s3_priority[upper]};
      assign bit_generate = {
        lower_key[KEY_W-1:1] & upper_inverted[KEY_W-1:1], lower_key[0] | upper_inverted[0]
      };
      assign bit_propagate = lower_key | upper_inverted;

      // Reduce each group to its carry terms
      always_comb begin
        for (int unsigned group = 0; group < RANK_GROUPS; group++) begin
          logic carry_generate;
          logic carry_propagate;
          carry_generate  = 1'b0;
          carry_propagate = 1'b1;
          for (
              int unsigned bit_index = group * RANK_GROUP_W;
              bit_index < (group + 1) * RANK_GROUP_W && bit_index < KEY_W;
              bit_index++
          ) begin
            carry_generate  = bit_generate[bit_index] | bit_propagate[bit_index] & carry_generate;
            carry_propagate = carry_propagate & bit_propagate[bit_index];
          end
          group_generate[group] = carry_generate;
          if (group > 0) begin
            group_propagate[group] = carry_propagate;
          end
        end
      end

      // Carry out of the whole key, set unless lower < upper
      always_comb begin
        pair_lower_wins[lower][upper] = group_generate[0];
        for (int unsigned group = 1; group < RANK_GROUPS; group++) begin
          pair_lower_wins[lower][upper] = group_generate[group]
              | group_propagate[group] & pair_lower_wins[lower][upper];
        end
      end

      assign pair_lower_wins[upper][lower] = 1'b0;
    end
  end

  always_comb begin
    loses = '0;
    for (int unsigned lower = 0; lower < NPORTS; lower++) begin
      for (int unsigned upper = lower + 1; upper < NPORTS; upper++) begin
        logic same_choice;
        logic lower_wins;
        same_choice = s3_bidder[lower] && s3_bidder[upper] && s3_choice[lower] == s3_choice[upper];
        lower_wins = pair_lower_wins[lower][upper];
        loses[lower][upper] = same_choice && !lower_wins;
        loses[upper][lower] = same_choice && lower_wins;
      end
    end
  end

  // Winners, the one bidder per output that no competitor beats
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      won[input_index] = s3_bidder[input_index] && !(|loses[input_index]);
    end
  end

  // Winner's weight select for the matching weight
  // The flag leaves out winners of weight zero, which add nothing, so that synthesis keeps it
  // apart from s4_won. Its own flop then drives only the weight terms in stage 4, away from the
  // several hundred loads of the winner flag.
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      weight_select[input_index] = won[input_index] && s3_best_weight[input_index] != '0;
    end
  end

  // Stage 4 operands
  always_ff @(posedge clk) begin
    s4_choice <= s3_choice;
    s4_bid_price <= bid_price;
    s4_kept_price <= kept_price;
    s4_output <= s3_output;
    s4_weight_choice <= s3_best_weight;
    s4_weight_kept <= s3_held_weight;
  end

  // Stage 4 flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_won <= '0;
      s4_choice_onehot <= '0;
      s4_saturated <= '0;
      s4_keep <= '0;
      s4_weight_select <= '0;
    end else begin
      s4_won <= won;
      s4_choice_onehot <= choice_onehot;
      s4_saturated <= saturated;
      s4_keep <= keep;
      s4_weight_select <= weight_select;
    end
  end

endmodule
