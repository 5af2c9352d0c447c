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
  localparam int unsigned TX_SLOT_AHEAD = 2;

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

  // Bits at or above the lowest set bit, with a log-depth prefix OR
  function automatic port_mask_t at_or_above(input port_mask_t request);
    port_mask_t covered;
    covered = request;
    for (int unsigned span = 1; span < NPORTS; span = span * 2) begin
      covered = covered | (covered << span);
    end
    return covered;
  endfunction

  function automatic port_t onehot_index(input port_mask_t onehot);
    port_t index;
    index = '0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      index = index | (onehot[port] ? port_t'(port) : '0);
    end
    return index;
  endfunction

  // Pointer mask one past a one-hot partner
  function automatic port_mask_t from_after(input port_mask_t onehot);
    return at_or_above({onehot[NPORTS-2:0], onehot[NPORTS-1]});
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
  port_mask_t  [NPORTS-1:0]                           edge_onehot_q;
  port_mask_t                                         edge_present_q;
  class_mask_t [NPORTS-1:0]                           edge_open;
  class_mask_t [NPORTS-1:0]                           edge_open_q;
  class_mask_t [NPORTS-1:0]                           edge_boost;
  class_mask_t [NPORTS-1:0]                           edge_boost_q;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_open;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_open_q;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_boost_q;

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

  // Load the edge and pair flags in every cycle
  // They are read only in the edge cycle that follows the capture, and a
  // capture enable would fan out to several thousand flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_onehot_q <= '0;
    end else begin
      edge_onehot_q <= edge_onehot;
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

  // Fold the matching's valid bit into the open flags
  // An absent matching then leaves no fill request, and the valid flop
  // stays off the path into the first-iteration picks.
  always_ff @(posedge clk) begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      voq_open_q[input_port] <= voq_open[input_port]
          & {NPORTS * NCLASSES{auction_commit_info.valid}};
    end
  end

  // Select the open and boost flags of each matching edge
  // The edge check reads only these, so the pair array is not reduced
  // across each row in the edge cycle.
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      edge_open[input_port]  = '0;
      edge_boost[input_port] = '0;
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        if (edge_onehot[input_port][output_port]) begin
          edge_open[input_port]  = edge_open[input_port] | voq_open[input_port][output_port];
          edge_boost[input_port] = edge_boost[input_port] | weight_boost[input_port][output_port];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_present_q <= '0;
      edge_open_q    <= '0;
      edge_boost_q   <= '0;
    end else begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        edge_present_q[input_port] <= |edge_onehot[input_port];
      end
      edge_open_q  <= edge_open;
      edge_boost_q <= edge_boost;
    end
  end

  always_ff @(posedge clk) begin
    voq_boost_q <= weight_boost;
  end

  // Edge check and first grant: pair eligibility with credit and fence,
  // matching edges kept, fill requests and the first output grants

  logic                                 edge_stage;
  class_mask_t [NPORTS-1:0][NPORTS-1:0] pair_credit_ok;
  port_mask_t  [NPORTS-1:0]             pair_credit_any;
  class_t      [NPORTS-1:0][NPORTS-1:0] pair_class;
  port_mask_t  [NPORTS-1:0]             edge_kept_onehot;
  port_mask_t                           edge_kept;
  class_t      [NPORTS-1:0]             edge_class;
  port_mask_t                           output_taken;
  class_mask_t [NPORTS-1:0]             edge_output_ok;
  class_mask_t [NPORTS-1:0]             edge_class_ok;
  port_mask_t                           input_idle;
  port_mask_t                           output_idle;
  port_mask_t  [NPORTS-1:0]             first_request;
  port_mask_t  [NPORTS-1:0]             fill_request;
  port_mask_t  [NPORTS-1:0]             fill_request_by_output;
  port_mask_t  [NPORTS-1:0]             first_grant_by_output;
  port_mask_t  [NPORTS-1:0]             first_offer;
  port_mask_t  [NPORTS-1:0]             grant_from_q;

  class_t      [NPORTS-1:0][NPORTS-1:0] pair_class_q;
  port_mask_t  [NPORTS-1:0]             edge_kept_onehot_q;
  class_t      [NPORTS-1:0]             edge_class_q;
  port_mask_t                           edge_dropped_q;
  port_mask_t  [NPORTS-1:0]             fill_request_q;
  port_mask_t  [NPORTS-1:0]             first_offer_q;

  assign edge_stage = slot_phase == EDGE_PHASE;

  // Classes with an open VOQ and output credit per pair
  // The fence is applied per row and per column further on, so the fence
  // inputs do not fan out to every pair. The class of a fenced pair is never
  // used, because only eligible pairs are granted.
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        pair_credit_ok[input_port][output_port] = voq_open_q[input_port][output_port]
            & credit_available[output_port];
        pair_credit_any[input_port][output_port] = |pair_credit_ok[input_port][output_port];
        pair_class[input_port][output_port] = pick_class(pair_credit_ok[input_port][output_port],
                                                         voq_boost_q[input_port][output_port]);
      end
    end
  end

  // Credit and fence of each edge output
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      edge_output_ok[input_port] = '0;
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        edge_output_ok[input_port] = edge_output_ok[input_port]
            | (credit_available[output_port]
               & {NCLASSES{edge_onehot_q[input_port][output_port]
                           && fence_scheduled[output_port]}});
      end
    end
  end

  // Matching edges kept
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      edge_class_ok[input_port] = edge_open_q[input_port] & edge_output_ok[input_port]
          & {NCLASSES{fence_scheduled[input_port]}};
      edge_kept[input_port] = |edge_class_ok[input_port];
      edge_kept_onehot[input_port] = edge_onehot_q[input_port] & {NPORTS{edge_kept[input_port]}};
      edge_class[input_port] = edge_kept[input_port] ?
          pick_class(edge_class_ok[input_port], edge_boost_q[input_port]) : '0;
    end
  end

  always_comb begin
    output_taken = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        output_taken[output_port] = output_taken[output_port]
            | edge_kept_onehot[input_port][output_port];
      end
    end
  end

  // Fill requests over idle ports, [input][output]
  assign input_idle  = fence_scheduled & ~edge_kept;
  assign output_idle = fence_scheduled & ~output_taken;

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      first_request[input_port] = pair_credit_any[input_port] & {NPORTS{input_idle[input_port]}};
      fill_request[input_port]  = first_request[input_port] & output_idle;
    end
  end

  // First iteration, output grants
  // A fenced or taken output has no request in its column, so its pick is
  // masked afterwards to keep the output mask off the pick input.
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
        .pick_from_pointer(grant_from_q[output_port]),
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
      edge_kept_onehot_q <= '0;
      edge_dropped_q     <= '0;
    end else if (edge_stage) begin
      edge_kept_onehot_q <= edge_kept_onehot;
      edge_dropped_q     <= edge_present_q & ~edge_kept;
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

  port_mask_t [NPORTS-1:0] accept_from_q;
  port_mask_t [NPORTS-1:0] first_accept;
  port_mask_t              output_matched_first;
  port_mask_t [NPORTS-1:0] second_request;
  port_mask_t [NPORTS-1:0] second_request_by_output;
  port_mask_t [NPORTS-1:0] second_grant_by_output;
  port_mask_t [NPORTS-1:0] second_grant;

  port_mask_t [NPORTS-1:0] first_accept_q;
  port_mask_t              output_matched_first_q;
  port_mask_t [NPORTS-1:0] second_grant_q;

  // First iteration, input accepts
  for (genvar input_port = 0; input_port < NPORTS; input_port++) begin : g_first_accept
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (first_offer_q[input_port]),
        .pick_from_pointer(accept_from_q[input_port]),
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
  // An output matched in the first iteration is masked after its pick.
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
        second_grant[input_port][output_port] = second_grant_by_output[output_port][input_port]
            && !output_matched_first[output_port];
      end
    end
  end

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_second_grant
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (second_request_by_output[output_port]),
        .pick_from_pointer(grant_from_q[output_port]),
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

  port_mask_t [NPORTS-1:0] second_accept;
  port_mask_t [NPORTS-1:0] first_accept_by_output;

  // Second iteration, input accepts

  for (genvar input_port = 0; input_port < NPORTS; input_port++) begin : g_second_accept
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (second_grant_q[input_port]),
        .pick_from_pointer(accept_from_q[input_port]),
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
      accept_from_q <= {NPORTS{port_mask_t'('1)}};
    end else if (issue) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        if (|first_accept_q[input_port]) begin
          accept_from_q[input_port] <= from_after(first_accept_q[input_port]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_from_q <= {NPORTS{port_mask_t'('1)}};
    end else if (issue) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        if (output_matched_first_q[output_port]) begin
          grant_from_q[output_port] <= from_after(first_accept_by_output[output_port]);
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
      edge_granted[input_port] = fence_scheduled[input_port]
          && |(edge_kept_onehot_q[input_port] & fence_scheduled);
      dropped_edge[input_port] = edge_dropped_q[input_port]
          || (|edge_kept_onehot_q[input_port] && !edge_granted[input_port]);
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
