// Auction stage 4: output prices, assignments and matching weight

module chx_auction_assign
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic [NPORTS-1:0] s4_won,
    input port_t [NPORTS-1:0] s4_choice,
    input logic [NPORTS-1:0][NPORTS-1:0] s4_choice_onehot,
    input price_t [NPORTS-1:0] s4_bid_price,
    input logic [NPORTS-1:0] s4_saturated,
    input price_t [NPORTS-1:0] s4_kept_price,
    input logic [NPORTS-1:0] s4_keep,
    input port_t [NPORTS-1:0] s4_output,
    input weight_t [NPORTS-1:0] s4_weight_choice,
    input weight_t [NPORTS-1:0] s4_weight_kept,
    input logic [NPORTS-1:0] s4_scheduled,
    output price_t [NPORTS-1:0] assign_price,
    output logic [NPORTS-1:0] assign_assigned,
    output port_t [NPORTS-1:0] assign_output,
    output weight_t [NPORTS-1:0] assign_held_weight,
    output logic assign_saturated,
    output match_weight_t assign_weight,
    output logic assign_converged
);

  weight_t [NPORTS-1:0] weight_term;

  // Price write-back
  // At most one winner per output and a kept price only where no bid arrived, so an OR of the
  // masked terms selects the new price.
  always_comb begin
    for (int unsigned output_index = 0; output_index < NPORTS; output_index++) begin
      assign_price[output_index] = s4_kept_price[output_index];
      for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
        if (s4_won[input_index] && s4_choice_onehot[input_index][output_index]) begin
          assign_price[output_index] = assign_price[output_index] | s4_bid_price[input_index];
        end
      end
    end
  end

  // Assignment write-back
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      assign_assigned[input_index] = s4_won[input_index] || s4_keep[input_index];
      if (s4_won[input_index]) begin
        assign_output[input_index] = s4_choice[input_index];
        assign_held_weight[input_index] = s4_weight_choice[input_index];
      end else begin
        assign_output[input_index] = s4_output[input_index];
        assign_held_weight[input_index] = s4_weight_kept[input_index];
      end
    end
  end

  // Saturation of a winning bid
  always_comb begin
    assign_saturated = |(s4_won & s4_saturated);
  end

  // Matching weight terms
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      if (s4_won[input_index]) begin
        weight_term[input_index] = s4_weight_choice[input_index];
      end else if (s4_keep[input_index]) begin
        weight_term[input_index] = s4_weight_kept[input_index];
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
