// Matching commit and fill

module chx_commit
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                                                 clk,
    // The bound checker samples rst_n in its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  phase_t                                               slot_phase,
    input  slot_t                                                slot_count,
    input  match_info_t                                          auction_commit_info,
    input  logic        [NPORTS-1:0]                             auction_commit_assigned,
    input  port_t       [NPORTS-1:0]                             auction_commit_output,
    input  occ_t        [NPORTS-1:0][  NPORTS-1:0][NCLASSES-1:0] weight_estimate,
    input  logic        [NPORTS-1:0][  NPORTS-1:0][NCLASSES-1:0] weight_boost,
    input  logic        [NPORTS-1:0][NCLASSES-1:0]               credit_available,
    input  logic        [NPORTS-1:0]                             fence_scheduled,
    output grant_t      [NPORTS-1:0]                             commit_grant,
    output logic                                                 commit_grant_strobe,
    output logic        [NPORTS-1:0]                             commit_csr_dropped_edge,
    output logic                                                 commit_csr_matching,
    output logic                                                 commit_csr_converged,
    output logic                                                 trace_valid,
    output slot_t                                                trace_slot,
    output match_info_t                                          trace_info,
    output logic        [NPORTS-1:0]                             trace_match_valid,
    output port_t       [NPORTS-1:0]                             trace_match_output
);

  localparam int unsigned SLOT_CYCLES = 2 ** PHASE_W;
  localparam int unsigned TX_SLOT_AHEAD = COMMIT_TX_SLOT_AHEAD;
  localparam int unsigned PORT_SELECT_W = $clog2(NPORTS);

  // Every grant set strobed less than GRANT_EST_MAX cycles ago may still be
  // missing from the estimate.
  localparam int unsigned ISSUED_DEPTH = (GRANT_EST_MAX + SLOT_CYCLES - 1) / SLOT_CYCLES;
  localparam int unsigned ISSUED_COUNT_W = $clog2(ISSUED_DEPTH + 1);
  localparam int unsigned ISSUED_AGE_W = $clog2(GRANT_EST_MAX + 1);

  // Pipeline phases, from the matching strobe to the cycle before the grant strobe
  localparam phase_t CAPTURE_PHASE = 2'd3;
  localparam phase_t EDGE_PHASE = 2'd0;
  localparam phase_t SECOND_FILL_PHASE = 2'd2;

  typedef logic [NPORTS-1:0] port_mask_t;
  typedef logic [NCLASSES-1:0] class_mask_t;
  typedef logic [ISSUED_COUNT_W-1:0] issued_count_t;
  typedef logic [ISSUED_AGE_W-1:0] issued_age_t;
  typedef logic [PORT_SELECT_W-1:0] pointer_t;

  function automatic port_t onehot_index(input port_mask_t onehot);
    port_t index;
    index = '0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      index = index | (onehot[port] ? port_t'(port) : '0);
    end
    return index;
  endfunction

  // Pointer one past a one-hot partner
  function automatic pointer_t after_partner(input port_mask_t onehot);
    return pointer_t'(onehot_index(onehot)) + pointer_t'(1);
  endfunction

  // Ports at or after a pointer
  function automatic port_mask_t from_pointer(input pointer_t pointer);
    port_mask_t mask;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      mask[port] = port >= int'(pointer);
    end
    return mask;
  endfunction

  // Boosted classes first, then class order (class 0 is the high class)
  function automatic class_t pick_class(input class_mask_t eligible, input class_mask_t boost);
    class_mask_t candidates;
    class_t cls;
    candidates = |(eligible & boost) ? eligible & boost : eligible;
    cls = '0;
    for (int cls_index = NCLASSES - 1; cls_index >= 0; cls_index--) begin
      if (candidates[cls_index]) begin
        cls = class_t'(cls_index);
      end
    end
    return cls;
  endfunction

  // Own grants not yet in the estimate

  grant_t        [ISSUED_DEPTH-1:0][NPORTS-1:0]               issued_grant_q;
  issued_age_t   [ISSUED_DEPTH-1:0]                           issued_age_q;
  logic          [ISSUED_DEPTH-1:0]                           issued_live;
  issued_count_t [      NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] issued_count;
  grant_t        [      NPORTS-1:0]                           grant_next;
  logic                                                       issue;

  assign issue = slot_phase == SECOND_FILL_PHASE;

  // Retire by age
  always_comb begin
    for (int unsigned entry = 0; entry < ISSUED_DEPTH; entry++) begin
      issued_live[entry] = issued_age_q[entry] < issued_age_t'(GRANT_EST_MAX);
    end
  end

  // Grant sets, newest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_grant_q <= '0;
    end else if (issue) begin
      issued_grant_q[0] <= grant_next;
      for (int unsigned entry = 1; entry < ISSUED_DEPTH; entry++) begin
        issued_grant_q[entry] <= issued_grant_q[entry-1];
      end
    end
  end

  // Cycles since each strobe, saturating once retired
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_age_q <= {ISSUED_DEPTH{issued_age_t'(GRANT_EST_MAX)}};
    end else begin
      for (int unsigned entry = 0; entry < ISSUED_DEPTH; entry++) begin
        if (issue && entry == 0) begin
          issued_age_q[entry] <= '0;
        end else if (issue) begin
          issued_age_q[entry] <= issued_live[entry-1] ? issued_age_q[entry-1] + 1'b1
                                                      : issued_age_q[entry-1];
        end else if (issued_live[entry]) begin
          issued_age_q[entry] <= issued_age_q[entry] + 1'b1;
        end
      end
    end
  end

  // Live grants per VOQ
  always_comb begin
    issued_count = '0;
    for (int unsigned entry = 0; entry < ISSUED_DEPTH; entry++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        grant_t grant;
        grant = issued_grant_q[entry][input_port];
        if (issued_live[entry] && grant.valid) begin
          issued_count[input_port][grant.port][grant.cls] =
              issued_count[input_port][grant.port][grant.cls] + 1'b1;
        end
      end
    end
  end

  // Capture: matching, open VOQs and boost flags

  logic                                               capture;
  logic                                               match_present_q;
  match_info_t                                        match_info_q;
  port_mask_t                                         match_assigned_q;
  port_t       [NPORTS-1:0]                           match_output_q;
  slot_t                                              match_tx_slot_q;
  port_mask_t  [NPORTS-1:0]                           edge_onehot;
  port_mask_t                                         edge_present_q;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_open;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_ready;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_ready_q;
  logic        [NPORTS-1:0][NPORTS-1:0]               voq_low_first_q;
  class_mask_t [NPORTS-1:0]                           edge_open_by_output;
  class_mask_t [NPORTS-1:0]                           edge_open_by_output_q;
  class_mask_t [NPORTS-1:0]                           edge_boost_by_output;
  class_mask_t [NPORTS-1:0]                           edge_boost_by_output_q;

  assign capture = slot_phase == CAPTURE_PHASE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_present_q <= 1'b0;
    end else if (capture) begin
      match_present_q <= auction_commit_info.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (capture && auction_commit_info.valid) begin
      match_info_q     <= auction_commit_info;
      match_assigned_q <= auction_commit_assigned;
      match_output_q   <= auction_commit_output;
      match_tx_slot_q  <= slot_count + slot_t'(TX_SLOT_AHEAD);
    end
  end

  // Decode matching edges, [input][output]
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        edge_onehot[input_port][output_port] = auction_commit_info.valid
            && auction_commit_assigned[input_port]
            && auction_commit_output[input_port] == port_t'(output_port);
      end
    end
  end

  // Estimate less own grants
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          voq_open[input_port][output_port][cls] = weight_estimate[input_port][output_port][cls]
              > occ_t'(issued_count[input_port][output_port][cls]);
        end
      end
    end
  end

  // Fold the matching's valid bit and both scheduled bits into the open flags
  // The fence shows the same mask in the capture and edge cycles, so the edge
  // cycle reads no fence and an absent matching leaves no fill request.
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        voq_ready[input_port][output_port] = voq_open[input_port][output_port]
            & {NCLASSES{auction_commit_info.valid && fence_scheduled[input_port]
                        && fence_scheduled[output_port]}};
      end
    end
  end

  // Load the pair and edge flags in every cycle
  // They are read only in the edge cycle that follows the capture, and a
  // capture enable would fan out to several thousand flops. With two classes
  // a boost changes the class pick only when it marks the low class alone, so
  // one flag per pair holds it.
  always_ff @(posedge clk) begin
    voq_ready_q <= voq_ready;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        voq_low_first_q[input_port][output_port] <= weight_boost[input_port][output_port][CLASS_LO]
            && !weight_boost[input_port][output_port][CLASS_HI];
      end
    end
  end

  // Select the open and boost flags of the edge into each output
  // The matching is a partial permutation, so every output has at most one
  // edge and its kept flag is formed next to the output's own credit.
  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      edge_open_by_output[output_port]  = '0;
      edge_boost_by_output[output_port] = '0;
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        if (edge_onehot[input_port][output_port]) begin
          edge_open_by_output[output_port] = edge_open_by_output[output_port]
              | voq_ready[input_port][output_port];
          edge_boost_by_output[output_port] = edge_boost_by_output[output_port]
              | weight_boost[input_port][output_port];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_present_q         <= '0;
      edge_open_by_output_q  <= '0;
      edge_boost_by_output_q <= '0;
    end else begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        edge_present_q[input_port] <= |edge_onehot[input_port];
      end
      edge_open_by_output_q  <= edge_open_by_output;
      edge_boost_by_output_q <= edge_boost_by_output;
    end
  end

  // Edge check and first grant: credit per pair and per edge, matching edges
  // kept, fill requests and the first output grants

  logic                                 edge_stage;
  class_mask_t [NPORTS-1:0][NPORTS-1:0] pair_credit_ok;
  port_mask_t  [NPORTS-1:0]             pair_credit_any;
  class_t      [NPORTS-1:0][NPORTS-1:0] pair_class;
  class_mask_t [NPORTS-1:0]             output_class_ok;
  port_mask_t                           output_kept;
  class_t      [NPORTS-1:0]             output_class;
  port_mask_t                           edge_kept;
  class_t      [NPORTS-1:0]             edge_class;
  port_mask_t                           input_idle;
  port_mask_t                           output_idle;
  port_mask_t  [NPORTS-1:0]             first_request;
  port_mask_t  [NPORTS-1:0]             fill_request;
  port_mask_t  [NPORTS-1:0]             fill_request_by_output;
  port_mask_t  [NPORTS-1:0]             first_grant_by_output;
  port_mask_t  [NPORTS-1:0]             first_offer;
  pointer_t    [NPORTS-1:0]             grant_pointer_q;
  port_mask_t  [NPORTS-1:0]             grant_from;

  class_t      [NPORTS-1:0][NPORTS-1:0] pair_class_q;
  port_mask_t                           edge_kept_q;
  class_t      [NPORTS-1:0]             edge_class_q;
  port_mask_t                           edge_dropped_q;
  port_mask_t  [NPORTS-1:0]             fill_request_q;
  port_mask_t  [NPORTS-1:0]             first_offer_q;

  assign edge_stage = slot_phase == EDGE_PHASE;

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      grant_from[output_port] = from_pointer(grant_pointer_q[output_port]);
    end
  end

  // Classes with an open VOQ and output credit per pair
  // The class of an ineligible pair is never used, because only eligible
  // pairs are granted.
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        pair_credit_ok[input_port][output_port] = voq_ready_q[input_port][output_port]
            & credit_available[output_port];
        pair_credit_any[input_port][output_port] = |pair_credit_ok[input_port][output_port];
        pair_class[input_port][output_port] =
            pair_credit_ok[input_port][output_port][CLASS_LO]
            && (!pair_credit_ok[input_port][output_port][CLASS_HI]
                || voq_low_first_q[input_port][output_port]) ?
            class_t'(CLASS_LO) : class_t'(CLASS_HI);
      end
    end
  end

  // Keep the edge into each output while one of its open classes has credit
  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      output_class_ok[output_port] = edge_open_by_output_q[output_port]
          & credit_available[output_port];
      output_kept[output_port] = |output_class_ok[output_port];
      output_class[output_port] =
          pick_class(output_class_ok[output_port], edge_boost_by_output_q[output_port]);
    end
  end

  // Return the kept flag and class to each edge input
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      edge_kept[input_port] = edge_present_q[input_port]
          && output_kept[match_output_q[input_port][PORT_SELECT_W-1:0]];
      edge_class[input_port] = output_class[match_output_q[input_port][PORT_SELECT_W-1:0]];
    end
  end

  // Fill requests over idle ports, [input][output]
  // The pair flags hold both scheduled bits, so a fenced port requests nothing.
  assign input_idle  = ~edge_kept;
  assign output_idle = ~output_kept;

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      first_request[input_port] = pair_credit_any[input_port] & {NPORTS{input_idle[input_port]}};
      fill_request[input_port]  = first_request[input_port] & output_idle;
    end
  end

  // First iteration, output grants
  // A taken output has no request in its column, so its pick is masked
  // afterwards to keep the output mask off the pick input.
  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        fill_request_by_output[output_port][input_port] = first_request[input_port][output_port];
      end
    end
  end

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        first_offer[input_port][output_port] = first_grant_by_output[output_port][input_port]
            && output_idle[output_port];
      end
    end
  end

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_first_grant
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (fill_request_by_output[output_port]),
        .pick_from_pointer(grant_from[output_port]),
        .pick_onehot      (first_grant_by_output[output_port])
    );
  end

  always_ff @(posedge clk) begin
    if (edge_stage) begin
      pair_class_q <= pair_class;
      edge_class_q <= edge_class;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_kept_q    <= '0;
      edge_dropped_q <= '0;
    end else if (edge_stage) begin
      edge_kept_q    <= edge_kept;
      edge_dropped_q <= edge_present_q & ~edge_kept;
    end
  end

  // Load the fill requests and offers in every cycle, as only the next cycle reads them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_request_q <= '0;
      first_offer_q  <= '0;
    end else begin
      fill_request_q <= fill_request;
      first_offer_q  <= first_offer;
    end
  end

  // First accept and second grant

  pointer_t   [NPORTS-1:0] accept_pointer_q;
  port_mask_t [NPORTS-1:0] accept_from;
  port_mask_t [NPORTS-1:0] first_accept;
  port_mask_t              output_matched_first;
  port_mask_t [NPORTS-1:0] second_request;
  port_mask_t [NPORTS-1:0] second_request_by_output;
  port_mask_t [NPORTS-1:0] second_grant_by_output;
  port_mask_t [NPORTS-1:0] second_grant;

  port_mask_t [NPORTS-1:0] first_accept_q;
  port_mask_t              output_matched_first_q;
  port_mask_t [NPORTS-1:0] second_grant_q;

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      accept_from[input_port] = from_pointer(accept_pointer_q[input_port]);
    end
  end

  // First iteration, input accepts
  for (genvar input_port = 0; input_port < NPORTS; input_port++) begin : g_first_accept
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (first_offer_q[input_port]),
        .pick_from_pointer(accept_from[input_port]),
        .pick_onehot      (first_accept[input_port])
    );
  end

  always_comb begin
    output_matched_first = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      output_matched_first = output_matched_first | first_accept[input_port];
    end
  end

  // Second iteration, output grants
  // An input that was offered an output in the first iteration accepted one,
  // so the offer flag is its matched flag without waiting for the accept tree.
  // Outputs matched in the first iteration are masked in the next cycle, at
  // the input accepts, so the accept tree stays off this path.
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      second_request[input_port] = fill_request_q[input_port]
          & {NPORTS{!(|first_offer_q[input_port])}};
    end
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        second_request_by_output[output_port][input_port] = second_request[input_port][output_port];
      end
    end
  end

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        second_grant[input_port][output_port] = second_grant_by_output[output_port][input_port];
      end
    end
  end

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_second_grant
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (second_request_by_output[output_port]),
        .pick_from_pointer(grant_from[output_port]),
        .pick_onehot      (second_grant_by_output[output_port])
    );
  end

  // Load the first accepts in every cycle, as only the issue cycle reads them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_accept_q         <= '0;
      output_matched_first_q <= '0;
      second_grant_q         <= '0;
    end else begin
      first_accept_q         <= first_accept;
      output_matched_first_q <= output_matched_first;
      second_grant_q         <= second_grant;
    end
  end

  // Second accept and pointers

  port_mask_t [NPORTS-1:0] second_offer;
  port_mask_t [NPORTS-1:0] second_accept;
  port_mask_t [NPORTS-1:0] first_accept_by_output;

  // Second iteration, input accepts, on outputs left free by the first
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      second_offer[input_port] = second_grant_q[input_port] & ~output_matched_first_q;
    end
  end

  for (genvar input_port = 0; input_port < NPORTS; input_port++) begin : g_second_accept
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (second_offer[input_port]),
        .pick_from_pointer(accept_from[input_port]),
        .pick_onehot      (second_accept[input_port])
    );
  end

  // Pointers move on first-iteration accepts only
  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        first_accept_by_output[output_port][input_port] = first_accept_q[input_port][output_port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_pointer_q <= '0;
    end else if (issue) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        if (|first_accept_q[input_port]) begin
          accept_pointer_q[input_port] <= after_partner(first_accept_q[input_port]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_pointer_q <= '0;
    end else if (issue) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        if (output_matched_first_q[output_port]) begin
          grant_pointer_q[output_port] <= after_partner(first_accept_by_output[output_port]);
        end
      end
    end
  end

  // Grant sets and strobes

  port_mask_t edge_granted;
  port_mask_t dropped_edge;

  // Final grants, with the fence applied once more
  // The two accepts of an input are exclusive, so the port and class are
  // encoded from their union and the fence gates only the valid bit.
  always_comb begin
    port_mask_t fill_onehot;
    logic       fill_valid;
    class_t     fill_class;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      edge_granted[input_port] = fence_scheduled[input_port] && edge_kept_q[input_port]
          && fence_scheduled[match_output_q[input_port][PORT_SELECT_W-1:0]];
      dropped_edge[input_port] = edge_dropped_q[input_port]
          || (edge_kept_q[input_port] && !edge_granted[input_port]);
      fill_onehot = first_accept_q[input_port] | second_accept[input_port];
      fill_valid = fence_scheduled[input_port] && |(fill_onehot & fence_scheduled);
      fill_class = '0;
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        fill_class = fill_class
            | (fill_onehot[output_port] ? pair_class_q[input_port][output_port] : '0);
      end
      if (edge_granted[input_port]) begin
        grant_next[input_port].valid = 1'b1;
        grant_next[input_port].port  = match_output_q[input_port];
        grant_next[input_port].cls   = edge_class_q[input_port];
      end else begin
        grant_next[input_port].valid = fill_valid;
        grant_next[input_port].port  = fill_valid ? onehot_index(fill_onehot) : '0;
        grant_next[input_port].cls   = fill_valid ? fill_class : '0;
      end
    end
  end

  logic       grant_strobe_q;
  port_mask_t dropped_edge_q;
  logic       matching_q;
  logic       converged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_strobe_q <= 1'b0;
      dropped_edge_q <= '0;
      matching_q     <= 1'b0;
      converged_q    <= 1'b0;
    end else begin
      grant_strobe_q <= issue;
      dropped_edge_q <= issue ? dropped_edge : '0;
      matching_q     <= issue && match_present_q;
      converged_q    <= issue && match_present_q && match_info_q.converged;
    end
  end

  assign commit_grant = issued_grant_q[0];
  assign commit_grant_strobe = grant_strobe_q;
  assign commit_csr_dropped_edge = dropped_edge_q;
  assign commit_csr_matching = matching_q;
  assign commit_csr_converged = converged_q;

  // Trace of the matching as received; the capture registers hold it through the strobe
  assign trace_valid = matching_q;
  assign trace_slot = match_tx_slot_q;
  assign trace_info = match_info_q;
  assign trace_match_valid = match_assigned_q;
  assign trace_match_output = match_output_q;

endmodule
