// Auction stage 4: per-output winners, prices and displacement

module chx_auction_assign
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic [NPORTS-1:0] s4_bidder,
    input port_t [NPORTS-1:0] s4_choice,
    input logic [NPORTS-1:0][NPORTS-1:0] s4_choice_onehot,
    input logic [NPORTS-1:0][NPORTS-1:0] s4_loses,
    input price_t [NPORTS-1:0] s4_bid_price,
    input logic [NPORTS-1:0] s4_saturated,
    input price_t [NPORTS-1:0] s4_kept_price,
    input logic [NPORTS-1:0] s4_got_bid,
    input logic [NPORTS-1:0] s4_keep,
    input weight_t [NPORTS-1:0] s4_weight_choice,
    input weight_t [NPORTS-1:0] s4_weight_kept,
    input logic [NPORTS-1:0] s4_scheduled,
    input port_t [NPORTS-1:0] s4_output,
    output price_t [NPORTS-1:0] assign_price,
    output logic [NPORTS-1:0] assign_assigned,
    output port_t [NPORTS-1:0] assign_output,
    output weight_t [NPORTS-1:0] assign_held_weight,
    output logic assign_saturated,
    output match_weight_t assign_weight,
    output logic assign_converged
);

  logic [NPORTS-1:0] won;
  weight_t [NPORTS-1:0] weight_term;

  // Winner per bid-for output
  // Every competing input that beats this one has flagged it in s4_loses, so the winner is
  // the one bidder left unflagged.
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      won[input_index] = s4_bidder[input_index] && !(|s4_loses[input_index]);
    end
  end

  // Price write-back
  always_comb begin
    for (int unsigned output_index = 0; output_index < NPORTS; output_index++) begin
      price_t winning_price;
      winning_price = '0;
      for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
        if (won[input_index] && s4_choice_onehot[input_index][output_index]) begin
          winning_price = winning_price | s4_bid_price[input_index];
        end
      end
      if (s4_got_bid[output_index]) begin
        assign_price[output_index] = winning_price;
      end else begin
        assign_price[output_index] = s4_kept_price[output_index];
      end
    end
  end

  // Assignment write-back
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      assign_assigned[input_index] = won[input_index] || s4_keep[input_index];
      if (won[input_index]) begin
        assign_output[input_index] = s4_choice[input_index];
      end else begin
        assign_output[input_index] = s4_output[input_index];
      end
      assign_held_weight[input_index] = won[input_index] ? s4_weight_choice[input_index]
          : s4_weight_kept[input_index];
    end
  end

  // Saturation of a winning bid
  always_comb begin
    assign_saturated = |(won & s4_saturated);
  end

  // Matching weight terms
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      if (assign_assigned[input_index]) begin
        weight_term[input_index] = assign_held_weight[input_index];
      end else begin
        weight_term[input_index] = '0;
      end
    end
  end

  // Matching weight
  // The terms are masked first so that the sum stays one multi-operand carry-save addition.
  always_comb begin
    assign_weight = '0;
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      assign_weight = assign_weight + match_weight_t'(weight_term[input_index]);
    end
  end

  // Convergence
  always_comb begin
    assign_converged = &(~s4_scheduled | assign_assigned);
  end

endmodule
