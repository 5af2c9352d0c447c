// Pair weights, Q* and epsilon

module chx_weight
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // The weight unit reads the weight and epsilon fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                 cfg,
    input  cfg_t                                                 cfg_staged,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 cfg_apply,
    input  est_update_t [NPORTS-1:0]                             track_weight_update,
    input  logic        [NPORTS-1:0][NCLASSES-1:0]               credit_available,
    input  logic        [NPORTS-1:0]                             fence_scheduled,
    output weight_t     [NPORTS-1:0][  NPORTS-1:0]               weight_matrix,
    output pair_cells_t [NPORTS-1:0][  NPORTS-1:0]               weight_pair_cells,
    output weight_t                                              weight_epsilon,
    output occ_t        [NPORTS-1:0][  NPORTS-1:0][NCLASSES-1:0] weight_estimate,
    output logic        [NPORTS-1:0][  NPORTS-1:0][NCLASSES-1:0] weight_boost
);

  localparam int unsigned PAIRS = NPORTS * NPORTS;
  localparam int unsigned SHIFT_SPAN_W = OCC_W + (1 << SHIFT_W) - 1;
  localparam int unsigned TREE_RADIX_W = 2;
  localparam int unsigned TREE_STAGES = ($clog2(PAIRS) + TREE_RADIX_W - 1) / TREE_RADIX_W;
  localparam weight_t EPSILON_MIN = WEIGHT_W'(1);
  localparam int unsigned TREE_FILL_W = $clog2(TREE_STAGES + 1);

  // Wide enough for the high term, the low term and boost_add together
  typedef logic [WEIGHT_W+1:0] weight_sum_t;

  // Nodes left after a number of four-way tree stages
  function automatic int unsigned tree_width(input int unsigned stage);
    int unsigned width = PAIRS;
    for (int unsigned level = 0; level < stage; level++) begin
      width = (width + (1 << TREE_RADIX_W) - 1) >> TREE_RADIX_W;
    end
    return width;
  endfunction

  function automatic weight_t weight_max(input weight_t left, input weight_t right);
    return (right > left) ? right : left;
  endfunction

  // A counted estimate of at least three cells caps the pair count
  function automatic pair_cells_t capped_cells(input occ_t estimate);
    if (estimate >= OCC_W'(PAIR_CELLS_MAX)) begin
      return pair_cells_t'(PAIR_CELLS_MAX);
    end
    return pair_cells_t'(estimate);
  endfunction

  // High-class estimate shifted above the low class, saturated to the weight width
  function automatic weight_t high_term(input occ_t estimate, input logic [SHIFT_W-1:0] shift);
    logic [SHIFT_SPAN_W-1:0] shifted;
    shifted = SHIFT_SPAN_W'(estimate) << shift;
    if (|shifted[SHIFT_SPAN_W-1:WEIGHT_W]) begin
      return WEIGHT_MAX;
    end
    return shifted[WEIGHT_W-1:0];
  endfunction

  for (genvar row = 0; row < NPORTS; row++) begin : g_row

    occ_t        [ NPORTS-1:0][NCLASSES-1:0] estimate_q;
    logic        [ NPORTS-1:0][NCLASSES-1:0] boost_q;
    logic        [ NPORTS-1:0][NCLASSES-1:0] estimate_write;
    weight_t     [ NPORTS-1:0]               high_term_q;
    weight_t     [ NPORTS-1:0]               high_term_next;
    logic        [ NPORTS-1:0]               high_term_write;
    weight_t                                 update_high_term;
    weight_t                                 sweep_high_term;
    occ_t                                    sweep_estimate;
    logic        [ NPORTS-1:0]               sweep_onehot_q;
    weight_t     [ NPORTS-1:0]               weight_next;
    pair_cells_t [ NPORTS-1:0]               pair_cells_next;
    logic        [SHIFT_W-1:0]               hi_shift_q;
    weight_t                                 boost_add_q;

    // Each row keeps its own copy of the shift and the boost so that no configuration net spans the array.
    // A copy loads from the staged set on the apply strobe, at the edge at which the live configuration
    // loads. The enable also reads the row's own copy, which keeps synthesis from merging the copies
    // back into one register that drives every row.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hi_shift_q <= CFG_RESET.hi_shift;
      end else if (cfg_apply && hi_shift_q != cfg_staged.hi_shift) begin
        hi_shift_q <= cfg_staged.hi_shift;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boost_add_q <= CFG_RESET.boost_add;
      end else if (cfg_apply && boost_add_q != cfg_staged.boost_add) begin
        boost_add_q <= cfg_staged.boost_add;
      end
    end

    // Decode the estimate update
    always_comb begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          estimate_write[output_port][cls] = track_weight_update[row].valid &&
              track_weight_update[row].port == PORT_W'(output_port) &&
              track_weight_update[row].cls == CLASS_W'(cls);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        estimate_q <= '0;
        boost_q <= '0;
      end else begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
            if (estimate_write[output_port][cls]) begin
              estimate_q[output_port][cls] <= track_weight_update[row].estimate;
              boost_q[output_port][cls] <= track_weight_update[row].boost;
            end
          end
        end
      end
    end

    assign weight_estimate[row] = estimate_q;
    assign weight_boost[row] = boost_q;

    // Each row sweeps its own columns, starting at its own index, so that no sweep select crosses the
    // array. In cycle c row i visits output (c + i) mod NPORTS.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_onehot_q <= NPORTS'(1) << row;
      end else begin
        sweep_onehot_q <= {sweep_onehot_q[NPORTS-2:0], sweep_onehot_q[NPORTS-1]};
      end
    end

    // Select the swept estimate
    always_comb begin
      sweep_estimate = '0;
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        sweep_estimate = sweep_estimate |
            (sweep_onehot_q[output_port] ? estimate_q[output_port][CLASS_HI] : '0);
      end
    end

    // Shift the updated and the swept high-class estimates
    always_comb begin
      update_high_term = high_term(track_weight_update[row].estimate, hi_shift_q);
      sweep_high_term  = high_term(sweep_estimate, hi_shift_q);
    end

    // An update of the same pair wins over the sweep, which still reads the old estimate.
    always_comb begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        high_term_write[output_port] = estimate_write[output_port][CLASS_HI] ||
            sweep_onehot_q[output_port];
        high_term_next[output_port] = estimate_write[output_port][CLASS_HI] ?
            update_high_term : sweep_high_term;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_term_q <= '0;
      end else begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          if (high_term_write[output_port]) begin
            high_term_q[output_port] <= high_term_next[output_port];
          end
        end
      end
    end

    // Mask by credit and schedule, add and saturate
    always_comb begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        logic                         high_counted;
        logic                         low_counted;
        logic                         boosted;
        weight_sum_t                  weight_sum;
        logic        [PAIR_CELLS_W:0] cells_sum;

        high_counted = credit_available[output_port][CLASS_HI] &&
            estimate_q[output_port][CLASS_HI] != '0;
        low_counted = credit_available[output_port][CLASS_LO] &&
            estimate_q[output_port][CLASS_LO] != '0;
        boosted = (high_counted && boost_q[output_port][CLASS_HI]) ||
            (low_counted && boost_q[output_port][CLASS_LO]);

        weight_sum = (high_counted ? weight_sum_t'(high_term_q[output_port]) : '0) +
            (low_counted ? weight_sum_t'(estimate_q[output_port][CLASS_LO]) : '0) +
            (boosted ? weight_sum_t'(boost_add_q) : '0);
        weight_next[output_port] = (weight_sum > weight_sum_t'(WEIGHT_MAX)) ?
            WEIGHT_MAX : weight_sum[WEIGHT_W-1:0];
        if (!fence_scheduled[row] || !fence_scheduled[output_port]) begin
          weight_next[output_port] = '0;
        end

        cells_sum = (PAIR_CELLS_W + 1)
            '(high_counted ? capped_cells(estimate_q[output_port][CLASS_HI]) : '0) +
            (PAIR_CELLS_W + 1)'(low_counted ? capped_cells(estimate_q[output_port][CLASS_LO]) : '0);
        pair_cells_next[output_port] = (cells_sum >= (PAIR_CELLS_W + 1)'(PAIR_CELLS_MAX)) ?
            pair_cells_t'(PAIR_CELLS_MAX) : cells_sum[PAIR_CELLS_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_matrix[row] <= '0;
        weight_pair_cells[row] <= '0;
      end else begin
        weight_matrix[row] <= weight_next;
        weight_pair_cells[row] <= pair_cells_next;
      end
    end

  end

  // Q* max tree, four inputs per stage
  for (genvar stage = 0; stage < TREE_STAGES; stage++) begin : g_tree
    localparam int unsigned IN_WIDTH = tree_width(stage);
    localparam int unsigned OUT_WIDTH = tree_width(stage + 1);

    weight_t [ IN_WIDTH-1:0] level_in;
    weight_t [OUT_WIDTH-1:0] level_max;
    weight_t [OUT_WIDTH-1:0] level_max_q;

    if (stage == 0) begin : g_leaves
      assign level_in = weight_matrix;
    end else begin : g_inner
      assign level_in = g_tree[stage-1].level_max_q;
    end

    // Balanced two-level compare within each node
    always_comb begin
      for (int unsigned node = 0; node < OUT_WIDTH; node++) begin
        weight_t [(1<<TREE_RADIX_W)-1:0] leaves;
        for (int unsigned leaf = 0; leaf < (1 << TREE_RADIX_W); leaf++) begin
          leaves[leaf] = ((node << TREE_RADIX_W) + leaf < IN_WIDTH) ?
              level_in[(node<<TREE_RADIX_W)+leaf] : '0;
        end
        level_max[node] =
            weight_max(weight_max(leaves[0], leaves[1]), weight_max(leaves[2], leaves[3]));
      end
    end

    always_ff @(posedge clk) begin
      level_max_q <= level_max;
    end
  end

  // Epsilon
  weight_t q_star;
  weight_t epsilon_next;

  assign q_star = g_tree[TREE_STAGES-1].level_max_q[0];

  always_comb begin
    epsilon_next = cfg.eps_constant_mode ? cfg.eps_const : (q_star >> cfg.eps_shift);
    if (epsilon_next < EPSILON_MIN) begin
      epsilon_next = EPSILON_MIN;
    end
  end

  // Hold epsilon at its reset value until the tree has filled, because the tree registers have no
  // reset and Q* is unknown for the first TREE_STAGES cycles.
  logic [TREE_FILL_W-1:0] tree_fill_q;
  logic tree_filled;

  assign tree_filled = tree_fill_q == TREE_FILL_W'(TREE_STAGES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_fill_q <= '0;
    end else if (!tree_filled) begin
      tree_fill_q <= tree_fill_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_epsilon <= EPSILON_MIN;
    end else if (tree_filled) begin
      weight_epsilon <= epsilon_next;
    end
  end

endmodule
