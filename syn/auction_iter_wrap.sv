// Auction timing wrapper

// The module keeps the house prefix while the file keeps the wrapper's file name
// verilog_lint: waive module-filename
module chx_auction_iter_wrap
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 32,
    parameter int unsigned FOLD_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic load_shift,
    input logic load_data,
    output logic [FOLD_W-1:0] result_fold
);

  // The auction's inputs come from flops, as the weight unit's registers drive them
  localparam int unsigned INPUT_W = NPORTS * NPORTS * (WEIGHT_W + 2) + WEIGHT_W + NPORTS;
  localparam int unsigned RESULT_W = $bits(match_info_t) + NPORTS * (PORT_W + 1) + 1;

  logic [INPUT_W-1:0] input_chain_q;
  phase_t slot_phase_q;
  slot_t slot_count_q;
  weight_t [NPORTS-1:0][NPORTS-1:0] weight_matrix;
  logic [NPORTS-1:0][NPORTS-1:0][1:0] weight_pair_cells;
  weight_t weight_epsilon;
  logic [NPORTS-1:0] fence_scheduled;
  match_info_t auction_commit_info;
  logic [NPORTS-1:0] auction_commit_assigned;
  port_t [NPORTS-1:0] auction_commit_output;
  logic auction_csr_price_saturated;
  logic [RESULT_W-1:0] result;

  // Serial input load
  always_ff @(posedge clk) begin
    if (load_shift) begin
      input_chain_q <= {input_chain_q[INPUT_W-2:0], load_data};
    end
  end

  always_comb begin
    {weight_matrix, weight_pair_cells, weight_epsilon, fence_scheduled} = input_chain_q;
  end

  // Slot counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase_q <= '0;
      slot_count_q <= '0;
    end else begin
      slot_phase_q <= slot_phase_q + phase_t'(1);
      if (slot_phase_q == '1) begin
        slot_count_q <= slot_count_q + slot_t'(1);
      end
    end
  end

  chx_auction #(
      .NPORTS(NPORTS)
  ) u_auction (
      .clk(clk),
      .rst_n(rst_n),
      .slot_phase(slot_phase_q),
      .slot_count(slot_count_q),
      .weight_matrix(weight_matrix),
      .weight_pair_cells(weight_pair_cells),
      .weight_epsilon(weight_epsilon),
      .fence_scheduled(fence_scheduled),
      .auction_commit_info(auction_commit_info),
      .auction_commit_assigned(auction_commit_assigned),
      .auction_commit_output(auction_commit_output),
      .auction_csr_price_saturated(auction_csr_price_saturated)
  );

  // Result fold, so that every output stays in the netlist
  always_comb begin
    result = {
      auction_commit_info,
      auction_commit_assigned,
      auction_commit_output,
      auction_csr_price_saturated
    };
    result_fold = '0;
    for (int unsigned bit_index = 0; bit_index < RESULT_W; bit_index++) begin
      result_fold[bit_index%FOLD_W] = result_fold[bit_index%FOLD_W] ^ result[bit_index];
    end
  end

endmodule
