// Auction side tree: minimum scheduled price at matching start

module chx_auction_min_tree
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8,
    parameter int unsigned FIRST_LEVELS = 3
) (
    input logic clk,
    input price_or_none_t [NPORTS-1:0] s1_price,
    input logic s2_first,
    output price_t s3_renorm_price
);

  localparam int unsigned LEVELS = $clog2(NPORTS);
  localparam int unsigned S1_LEVELS = (FIRST_LEVELS < LEVELS) ? FIRST_LEVELS : LEVELS;
  localparam int unsigned PARTIALS = NPORTS >> S1_LEVELS;

  price_or_none_t [PARTIALS-1:0] s1_partial;
  price_or_none_t [PARTIALS-1:0] s2_partial;
  price_or_none_t s2_minimum;

  // First levels, unscheduled outputs above every price
  always_comb begin
    price_or_none_t [NPORTS-1:0] level;
    level = s1_price;
    for (int unsigned width = NPORTS; width > PARTIALS; width = width / 2) begin
      for (int unsigned node = 0; node < width / 2; node++) begin
        level[node] = (level[2*node] <= level[2*node+1]) ? level[2*node] : level[2*node+1];
      end
    end
    s1_partial = level[PARTIALS-1:0];
  end

  always_ff @(posedge clk) begin
    s2_partial <= s1_partial;
  end

  // Remaining levels
  always_comb begin
    price_or_none_t [PARTIALS-1:0] level;
    level = s2_partial;
    for (int unsigned width = PARTIALS; width > 1; width = width / 2) begin
      for (int unsigned node = 0; node < width / 2; node++) begin
        level[node] = (level[2*node] <= level[2*node+1]) ? level[2*node] : level[2*node+1];
      end
    end
    s2_minimum = level[0];
  end

  // Subtracted in the first iteration only; the minimum of no scheduled output is zero
  always_ff @(posedge clk) begin
    s3_renorm_price <= (s2_first && !s2_minimum[PRICE_W]) ? price_t'(s2_minimum) : '0;
  end

endmodule
