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
    input logic [NPORTS-1:0] s4_weight_select,
    input logic [NPORTS-1:0] s4_scheduled,
    output price_t [NPORTS-1:0] assign_price,
    output logic [NPORTS-1:0] assign_assigned,
    output port_t [NPORTS-1:0] assign_output,
    output weight_t [NPORTS-1:0] assign_held_weight,
    output logic assign_saturated,
    output match_weight_t assign_weight,
    output logic assign_converged
);

  // Rows left after a number of 3:2 levels
  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned rows;
    rows = NPORTS;
    for (int unsigned level = 0; level < levels; level++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels;
    levels = 0;
    for (int unsigned rows = NPORTS; rows > 2; rows = rows - rows / 3) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned SUM_LEVELS = tree_levels();

  match_weight_t [1:0] weight_rows;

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

  // Reduce the matching weight terms to two rows
  // Each level adds the rows in groups of three with full adders and passes the remainder on,
  // so the depth grows with the log of NPORTS and no carry ripples before the last adder.
  always_comb begin
    match_weight_t [NPORTS-1:0] rows;
    match_weight_t [NPORTS-1:0] next_rows;
    weight_t won_term;
    weight_t kept_term;
    // Merge the won and kept terms with an OR
    // The OR is exact because a winner was a bidder and so held no output. The checker asserts this.
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      won_term = s4_weight_select[input_index] ? s4_weight_choice[input_index] : '0;
      kept_term = s4_keep[input_index] ? s4_weight_kept[input_index] : '0;
      rows[input_index] = match_weight_t'(won_term) | match_weight_t'(kept_term);
    end
    for (int unsigned level = 0; level < SUM_LEVELS; level++) begin
      next_rows = '0;
      for (int unsigned triple = 0; triple < rows_after(level) / 3; triple++) begin
        next_rows[2*triple] = rows[3*triple] ^ rows[3*triple+1] ^ rows[3*triple+2];
        next_rows[2*triple+1] = match_weight_t'({
          (rows[3*triple] & rows[3*triple+1])
              | (rows[3*triple] & rows[3*triple+2])
              | (rows[3*triple+1] & rows[3*triple+2]),
          1'b0
        });
      end
      for (
          int unsigned row_index = rows_after(level) / 3 * 3;
          row_index < rows_after(level);
          row_index++
      ) begin
        next_rows[row_index-rows_after(level)/3] = rows[row_index];
      end
      rows = next_rows;
    end
    weight_rows = rows[1:0];
  end

  // Matching weight
  always_comb begin
    assign_weight = weight_rows[0] + weight_rows[1];
  end

  // Convergence
  always_comb begin
    assign_converged = &(~s4_scheduled | assign_assigned);
  end

endmodule
