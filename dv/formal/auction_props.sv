// Auction proof wrapper

module chx_auction_props
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 4
) (
    input logic                                 clk,
    input weight_t     [NPORTS-1:0][NPORTS-1:0] weight_matrix,
    input pair_cells_t [NPORTS-1:0][NPORTS-1:0] weight_pair_cells,
    input weight_t                              weight_epsilon,
    input logic        [NPORTS-1:0]             fence_scheduled
);

  localparam phase_t LAST_PHASE = phase_t'(SLOT_CYCLES - 1);

  // Reset in the first cycle only
  // The proof starts from the initial value of this flop.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Slot phase and count as slot_ctl counts them
  phase_t slot_phase;
  slot_t  slot_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase <= '0;
    end else begin
      slot_phase <= slot_phase + phase_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count <= '0;
    end else if (slot_phase == LAST_PHASE) begin
      slot_count <= slot_count + slot_t'(1);
    end
  end

  match_info_t              auction_commit_info;
  logic        [NPORTS-1:0] auction_commit_assigned;
  port_t       [NPORTS-1:0] auction_commit_output;
  logic                     auction_csr_price_saturated;

  chx_auction #(
      .NPORTS(NPORTS)
  ) u_auction (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slot_phase                 (slot_phase),
      .slot_count                 (slot_count),
      .weight_matrix              (weight_matrix),
      .weight_pair_cells          (weight_pair_cells),
      .weight_epsilon             (weight_epsilon),
      .fence_scheduled            (fence_scheduled),
      .auction_commit_info        (auction_commit_info),
      .auction_commit_assigned    (auction_commit_assigned),
      .auction_commit_output      (auction_commit_output),
      .auction_csr_price_saturated(auction_csr_price_saturated)
  );

  // Delivered matchings are partial permutations of the build's ports
  always_comb begin
    if (rst_n && auction_commit_info.valid) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        logic [NPORTS-1:0] holders;
        for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
          holders[input_port] = auction_commit_assigned[input_port]
              && auction_commit_output[input_port] == port_t'(output_port);
        end
        assert ((holders & (holders - 1'b1)) == '0);
      end
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        assert (!auction_commit_assigned[input_port]
                || int'(auction_commit_output[input_port]) < NPORTS);
      end
    end
  end

endmodule
