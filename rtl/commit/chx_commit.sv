// Matching commit and fill, two matchings in flight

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
    input  logic        [NPORTS-1:0][NCLASSES-1:0]               credit_available_two,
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

  // Every grant set strobed less than GRANT_EST_MAX cycles ago may still be
  // missing from the estimate.
  localparam int unsigned ISSUED_DEPTH = (GRANT_EST_MAX + SLOT_CYCLES - 1) / SLOT_CYCLES;
  localparam int unsigned ISSUED_COUNT_W = $clog2(ISSUED_DEPTH + 2);
  localparam int unsigned ISSUED_AGE_W = $clog2(GRANT_EST_MAX + 1);

  // Phase of each stage, counted from the delivery phase
  localparam phase_t CAPTURE_PHASE = 2'd3;
  localparam phase_t FIRST_GRANT_PHASE = 2'd2;
  localparam phase_t FIRST_ACCEPT_PHASE = 2'd3;
  localparam phase_t SECOND_GRANT_PHASE = 2'd0;
  localparam phase_t SECOND_ACCEPT_PHASE = 2'd1;
  localparam phase_t ISSUE_PHASE = 2'd2;

  typedef logic [NPORTS-1:0] port_mask_t;
  typedef logic [NCLASSES-1:0] class_mask_t;
  typedef logic [ISSUED_COUNT_W-1:0] issued_count_t;
  typedef logic [ISSUED_AGE_W-1:0] issued_age_t;

  function automatic port_t onehot_index(input port_mask_t onehot);
    port_t index;
    index = '0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      index = index | (onehot[port] ? port_t'(port) : '0);
    end
    return index;
  endfunction

  // Ports after a one-hot partner: the pointer mask one past it
  // Past the last port the mask is empty, and an empty mask picks as one at port 0.
  function automatic port_mask_t after_partner(input port_mask_t onehot);
    port_mask_t mask;
    mask[0] = 1'b0;
    for (int unsigned port = 1; port < NPORTS; port++) begin
      mask[port] = mask[port-1] | onehot[port-1];
    end
    return mask;
  endfunction

  // Class of a pair from its eligible classes: a boosted low class alone goes
  // first, then the high class (class 0), then the low class
  function automatic class_t pair_class(input class_mask_t eligible, input logic low_first);
    return eligible[CLASS_LO] && (!eligible[CLASS_HI] || low_first) ? class_t'(CLASS_LO)
                                                                    : class_t'(CLASS_HI);
  endfunction

  logic issue;

  assign issue = slot_phase == ISSUE_PHASE;

  // Own grants not yet in the estimate
  // These are the grant sets issued up to the cycle before the capture. The
  // matching decided before it is not issued yet, and the two forms cover it.

  grant_t        [ISSUED_DEPTH-1:0][NPORTS-1:0]               issued_grant_q;
  issued_age_t   [ISSUED_DEPTH-1:0]                           issued_age_q;
  logic          [ISSUED_DEPTH-1:0]                           issued_live;
  issued_count_t [      NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] issued_count;
  grant_t        [      NPORTS-1:0]                           grant_next;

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

  // Capture (4m + 3): matching, open flags in two forms and boost flags

  logic                                               capture;
  logic                                               match_present_q;
  logic                                               held_present_q;
  match_info_t                                        match_info_q;
  match_info_t                                        held_info_q;
  port_mask_t                                         match_assigned_q;
  port_mask_t                                         held_assigned_q;
  port_t       [NPORTS-1:0]                           match_output_q;
  port_t       [NPORTS-1:0]                           held_output_q;
  slot_t                                              match_tx_slot_q;
  slot_t                                              held_tx_slot_q;
  port_mask_t  [NPORTS-1:0]                           edge_onehot;
  port_mask_t  [NPORTS-1:0]                           edge_q;
  port_mask_t  [NPORTS-1:0]                           held_edge_q;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_open;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_open_taken;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_ready_q;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] voq_ready_taken_q;
  logic        [NPORTS-1:0][NPORTS-1:0]               voq_low_first_q;

  assign capture = slot_phase == CAPTURE_PHASE;

  // The capture registers hold a matching through its first four cycles, and
  // the held registers through its last four, up to the strobe.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_present_q <= 1'b0;
      held_present_q  <= 1'b0;
    end else if (capture) begin
      match_present_q <= auction_commit_info.valid;
      held_present_q  <= match_present_q;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      held_info_q      <= match_info_q;
      held_assigned_q  <= match_assigned_q;
      held_output_q    <= match_output_q;
      held_tx_slot_q   <= match_tx_slot_q;
      match_info_q     <= auction_commit_info;
      match_assigned_q <= auction_commit_assigned & {NPORTS{auction_commit_info.valid}};
      match_output_q   <= auction_commit_output;
      match_tx_slot_q  <= slot_count + slot_t'(TX_SLOT_AHEAD);
    end
  end

  // Matching edges, [input][output]
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        edge_onehot[input_port][output_port] = auction_commit_info.valid
            && auction_commit_assigned[input_port]
            && auction_commit_output[input_port] == port_t'(output_port);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_q      <= '0;
      held_edge_q <= '0;
    end else if (capture) begin
      edge_q      <= edge_onehot;
      held_edge_q <= edge_q;
    end
  end

  // Estimate less own grants, as if the matching before took nothing from the
  // VOQ and as if it took one cell
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          voq_open[input_port][output_port][cls] = weight_estimate[input_port][output_port][cls]
              > occ_t'(issued_count[input_port][output_port][cls]);
          voq_open_taken[input_port][output_port][cls] =
              weight_estimate[input_port][output_port][cls]
              > occ_t'(issued_count[input_port][output_port][cls]) + occ_t'(1);
        end
      end
    end
  end

  // Fold the matching's valid bit and both scheduled bits into the open flags
  // The fence shows the same mask in the capture and credit cycles, so no later
  // stage reads the fence before the mask of the issue cycle, and an absent
  // matching leaves no fill request. With two classes a boost changes the
  // class pick only when it marks the low class alone, so one flag per pair
  // holds it.
  port_mask_t [NPORTS-1:0] pair_ready;

  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        pair_ready[input_port][output_port] = auction_commit_info.valid
            && fence_scheduled[input_port] && fence_scheduled[output_port];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        voq_ready_q[input_port][output_port] <= voq_open[input_port][output_port]
            & {NCLASSES{pair_ready[input_port][output_port]}};
        voq_ready_taken_q[input_port][output_port] <= voq_open_taken[input_port][output_port]
            & {NCLASSES{pair_ready[input_port][output_port]}};
        voq_low_first_q[input_port][output_port] <= weight_boost[input_port][output_port][CLASS_LO]
            && !weight_boost[input_port][output_port][CLASS_HI];
      end
    end
  end


  // Credit (4m + 4): both availability flags, and the capture flags moved on

  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] form_ready_q;
  logic        [NPORTS-1:0][NPORTS-1:0][NCLASSES-1:0] form_ready_taken_q;
  logic        [NPORTS-1:0][NPORTS-1:0]               form_low_first_q;
  class_mask_t [NPORTS-1:0]                           credit_one_q;
  class_mask_t [NPORTS-1:0]                           credit_two_q;

  always_ff @(posedge clk) begin
    form_ready_q       <= voq_ready_q;
    form_ready_taken_q <= voq_ready_taken_q;
    form_low_first_q   <= voq_low_first_q;
    credit_one_q       <= credit_available;
    credit_two_q       <= credit_available_two;
  end

  // Forms (4m + 5)
  // The matching before has decided its edges and first iteration, which are
  // taken here, and has made its second-iteration offers, whose accepts it
  // picks in this cycle. Each flag is formed as if the offer into its output
  // is declined (form A) and as if it is accepted (form B). The matching before
  // grants at most one cell per output and per VOQ, so one form per output
  // covers every case. An output with no offer has the same flags in both.

  port_mask_t  [NPORTS-1:0]             prior_pair_q;
  class_mask_t [NPORTS-1:0]             prior_output_q;
  port_mask_t  [NPORTS-1:0]             prior_offer_q;
  class_t      [NPORTS-1:0][NPORTS-1:0] pair_class_q;
  class_mask_t [NPORTS-1:0]             prior_offer_class;

  port_mask_t  [NPORTS-1:0]             pair_ok_a;
  port_mask_t  [NPORTS-1:0]             pair_ok_b;
  class_t      [NPORTS-1:0][NPORTS-1:0] pair_class_a;
  class_t      [NPORTS-1:0][NPORTS-1:0] pair_class_b;
  port_mask_t                           output_kept_a;
  port_mask_t                           output_kept_b;

  port_mask_t                           input_kept_a;
  port_mask_t                           input_kept_b;
  port_mask_t  [NPORTS-1:0]             request_aa_q;
  port_mask_t  [NPORTS-1:0]             request_ab_q;
  port_mask_t  [NPORTS-1:0]             request_ba_q;
  port_mask_t  [NPORTS-1:0]             request_bb_q;
  port_mask_t                           input_kept_a_q;
  port_mask_t                           input_kept_b_q;
  class_t      [NPORTS-1:0][NPORTS-1:0] pair_class_a_q;
  class_t      [NPORTS-1:0][NPORTS-1:0] pair_class_b_q;
  port_mask_t                           output_kept_a_q;
  port_mask_t                           output_kept_b_q;

  // Class of the offer into each output
  always_comb begin
    prior_offer_class = '0;
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        if (prior_offer_q[input_port][output_port]) begin
          prior_offer_class[output_port][pair_class_q[input_port][output_port]] = 1'b1;
        end
      end
    end
  end

  // One pair per generate block, so that no procedural loop unrolls the whole array
  for (genvar input_port = 0; input_port < NPORTS; input_port++) begin : g_form_input
    for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_form_output
      class_mask_t taken_voq_a;
      class_mask_t taken_voq_b;
      class_mask_t taken_output_a;
      class_mask_t taken_output_b;
      class_mask_t eligible_a;
      class_mask_t eligible_b;

      always_comb begin
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          taken_voq_a[cls] = prior_pair_q[input_port][output_port]
              && pair_class_q[input_port][output_port] == class_t'(cls);
          taken_voq_b[cls] = taken_voq_a[cls] || (prior_offer_q[input_port][output_port]
              && pair_class_q[input_port][output_port] == class_t'(cls));
        end
        taken_output_a = prior_output_q[output_port];
        taken_output_b = prior_output_q[output_port] | prior_offer_class[output_port];
        for (int unsigned cls = 0; cls < NCLASSES; cls++) begin
          eligible_a[cls] = (taken_voq_a[cls] ? form_ready_taken_q[input_port][output_port][cls]
                                              : form_ready_q[input_port][output_port][cls])
              && (taken_output_a[cls] ? credit_two_q[output_port][cls]
                                      : credit_one_q[output_port][cls]);
          eligible_b[cls] = (taken_voq_b[cls] ? form_ready_taken_q[input_port][output_port][cls]
                                              : form_ready_q[input_port][output_port][cls])
              && (taken_output_b[cls] ? credit_two_q[output_port][cls]
                                      : credit_one_q[output_port][cls]);
        end
      end

      // The present flag keeps the state before the first capture after reset out of the fill
      assign pair_ok_a[input_port][output_port] = match_present_q && |eligible_a;
      assign pair_ok_b[input_port][output_port] = match_present_q && |eligible_b;
      assign pair_class_a[input_port][output_port] = pair_class(
          eligible_a, form_low_first_q[input_port][output_port]
      );
      assign pair_class_b[input_port][output_port] = pair_class(
          eligible_b, form_low_first_q[input_port][output_port]
      );
    end
  end

  // Keep edges in both forms, per output and per input
  // The matching is a partial permutation, so each output and each input has at most one edge.
  always_comb begin
    output_kept_a = '0;
    output_kept_b = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      output_kept_a = output_kept_a | (edge_q[input_port] & pair_ok_a[input_port]);
      output_kept_b = output_kept_b | (edge_q[input_port] & pair_ok_b[input_port]);
      input_kept_a[input_port] = |(edge_q[input_port] & pair_ok_a[input_port]);
      input_kept_b[input_port] = |(edge_q[input_port] & pair_ok_b[input_port]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      request_aa_q[input_port] <= pair_ok_a[input_port] & {NPORTS{!input_kept_a[input_port]}};
      request_ab_q[input_port] <= pair_ok_a[input_port] & {NPORTS{!input_kept_b[input_port]}};
      request_ba_q[input_port] <= pair_ok_b[input_port] & {NPORTS{!input_kept_a[input_port]}};
      request_bb_q[input_port] <= pair_ok_b[input_port] & {NPORTS{!input_kept_b[input_port]}};
    end
    input_kept_a_q  <= input_kept_a;
    input_kept_b_q  <= input_kept_b;
    pair_class_a_q  <= pair_class_a;
    pair_class_b_q  <= pair_class_b;
    output_kept_a_q <= output_kept_a;
    output_kept_b_q <= output_kept_b;
  end

  // First grant (4m + 6)
  // Each request takes one of four registered forms, by the second accept of
  // the matching before on its output and on the output of its input's edge.
  // Both selects come straight from flops, so no reduction lies ahead of the
  // pick.

  port_mask_t                          taken_second_q;
  port_mask_t                          input_taken_q;
  port_mask_t                          output_kept;
  port_mask_t                          input_kept;
  class_t     [NPORTS-1:0][NPORTS-1:0] pair_class_sel;
  port_mask_t [NPORTS-1:0]             first_request_by_output;
  port_mask_t [NPORTS-1:0]             first_grant_by_output;
  port_mask_t [NPORTS-1:0]             grant_from_q;

  port_mask_t [NPORTS-1:0]             first_offer_q;
  port_mask_t [NPORTS-1:0]             fill_request_q;
  port_mask_t                          input_kept_q;
  port_mask_t                          edge_dropped_q;

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      output_kept[output_port] = taken_second_q[output_port] ? output_kept_b_q[output_port]
                                                             : output_kept_a_q[output_port];
    end
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      input_kept[input_port] = input_taken_q[input_port] ? input_kept_b_q[input_port]
                                                         : input_kept_a_q[input_port];
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        pair_class_sel[input_port][output_port] = taken_second_q[output_port]
            ? pair_class_b_q[input_port][output_port] : pair_class_a_q[input_port][output_port];
      end
    end
  end

  // A kept output has no request in its column, so its pick is masked
  // afterwards to keep the output's kept flag off the pick input.
  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        case ({
          taken_second_q[output_port], input_taken_q[input_port]
        })
          2'b00:
          first_request_by_output[output_port][input_port] = request_aa_q[input_port][output_port];
          2'b01:
          first_request_by_output[output_port][input_port] = request_ab_q[input_port][output_port];
          2'b10:
          first_request_by_output[output_port][input_port] = request_ba_q[input_port][output_port];
          default:
          first_request_by_output[output_port][input_port] = request_bb_q[input_port][output_port];
        endcase
      end
    end
  end

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_first_grant
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (first_request_by_output[output_port]),
        .pick_from_pointer(grant_from_q[output_port]),
        .pick_onehot      (first_grant_by_output[output_port])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_offer_q  <= '0;
      fill_request_q <= '0;
    end else begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          first_offer_q[input_port][output_port] <= first_grant_by_output[output_port][input_port]
              && !output_kept[output_port];
          fill_request_q[input_port][output_port] <=
              first_request_by_output[output_port][input_port] && !output_kept[output_port];
        end
      end
    end
  end

  // Held from the first grant to the issue, and read by the next matching's forms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_kept_q   <= '0;
      edge_dropped_q <= '0;
    end else if (slot_phase == FIRST_GRANT_PHASE) begin
      input_kept_q <= input_kept;
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        edge_dropped_q[input_port] <= |edge_q[input_port] && !input_kept[input_port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_phase == FIRST_GRANT_PHASE) begin
      pair_class_q <= pair_class_sel;
    end
  end

  // First accept (4m + 7)
  // An input that was offered an output accepts one, so the offer flag is its
  // matched flag without waiting for the accept pick.

  port_mask_t [NPORTS-1:0] accept_from_q;
  port_mask_t [NPORTS-1:0] first_accept;
  port_mask_t [NPORTS-1:0] first_accept_q;
  port_mask_t [NPORTS-1:0] second_request_q;

  for (genvar input_port = 0; input_port < NPORTS; input_port++) begin : g_first_accept
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (first_offer_q[input_port]),
        .pick_from_pointer(accept_from_q[input_port]),
        .pick_onehot      (first_accept[input_port])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_accept_q <= '0;
    end else if (slot_phase == FIRST_ACCEPT_PHASE) begin
      first_accept_q <= first_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_request_q <= '0;
    end else begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        second_request_q[input_port] <= fill_request_q[input_port]
            & {NPORTS{!(|first_offer_q[input_port])}};
      end
    end
  end

  // Second grant (4m + 8)
  // Outputs matched in the first iteration are masked after the pick. The
  // edges and first-iteration grants are handed to the next matching's forms.

  port_mask_t  [NPORTS-1:0] second_request_by_output;
  port_mask_t  [NPORTS-1:0] second_grant_by_output;
  port_mask_t               output_matched_first;
  port_mask_t  [NPORTS-1:0] decided_pair;
  class_mask_t [NPORTS-1:0] decided_output;

  always_comb begin
    for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        second_request_by_output[output_port][input_port] =
            second_request_q[input_port][output_port];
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

  always_comb begin
    output_matched_first = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      output_matched_first = output_matched_first | first_accept_q[input_port];
    end
  end

  always_comb begin
    decided_output = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      decided_pair[input_port] = (held_edge_q[input_port] & {NPORTS{input_kept_q[input_port]}})
          | first_accept_q[input_port];
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        if (decided_pair[input_port][output_port]) begin
          decided_output[output_port][pair_class_q[input_port][output_port]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_offer_q  <= '0;
      prior_pair_q   <= '0;
      prior_output_q <= '0;
    end else if (slot_phase == SECOND_GRANT_PHASE) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          prior_offer_q[input_port][output_port] <= second_grant_by_output[output_port][input_port]
              && !output_matched_first[output_port];
        end
      end
      prior_pair_q   <= decided_pair;
      prior_output_q <= decided_output;
    end
  end

  // Second accept and pointers (4m + 9)
  // The accept that takes an offer selects form B of its output for the next
  // matching. Pointers move on first-iteration accepts only, after the second
  // accept has read the accept pointers.

  port_mask_t [NPORTS-1:0] second_accept;
  port_mask_t [NPORTS-1:0] second_accept_q;
  port_mask_t [NPORTS-1:0] first_accept_by_output;
  port_mask_t              output_taken_second;
  port_mask_t              input_taken_second;

  for (genvar input_port = 0; input_port < NPORTS; input_port++) begin : g_second_accept
    chx_commit_pick #(
        .NPORTS(NPORTS)
    ) u_pick (
        .pick_request     (prior_offer_q[input_port]),
        .pick_from_pointer(accept_from_q[input_port]),
        .pick_onehot      (second_accept[input_port])
    );
  end

  always_comb begin
    output_taken_second = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      output_taken_second = output_taken_second | second_accept[input_port];
    end
  end

  // Take each output's accept to the input of the next matching's edge into it
  always_comb begin
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      input_taken_second[input_port] = |(edge_q[input_port] & output_taken_second);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_accept_q <= '0;
      taken_second_q  <= '0;
      input_taken_q   <= '0;
    end else if (slot_phase == SECOND_ACCEPT_PHASE) begin
      second_accept_q <= second_accept;
      taken_second_q  <= output_taken_second;
      input_taken_q   <= input_taken_second;
    end
  end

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
      grant_from_q  <= {NPORTS{port_mask_t'('1)}};
    end else if (slot_phase == SECOND_ACCEPT_PHASE) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        if (|first_accept_q[input_port]) begin
          accept_from_q[input_port] <= after_partner(first_accept_q[input_port]);
        end
      end
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        if (output_matched_first[output_port]) begin
          grant_from_q[output_port] <= after_partner(first_accept_by_output[output_port]);
        end
      end
    end
  end

  // Grant sets and strobes (4m + 10)

  port_mask_t edge_granted;
  port_mask_t dropped_edge;

  // Final grants, with the fence applied once more
  // The edge and the two accepts of an input are exclusive, so the port and
  // class are encoded from their union and the fence gates only the valid bit.
  always_comb begin
    port_mask_t grant_onehot;
    logic       grant_valid;
    class_t     grant_class;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      edge_granted[input_port] = fence_scheduled[input_port] && input_kept_q[input_port]
          && |(held_edge_q[input_port] & fence_scheduled);
      dropped_edge[input_port] = edge_dropped_q[input_port]
          || (input_kept_q[input_port] && !edge_granted[input_port]);
      grant_onehot = (held_edge_q[input_port] & {NPORTS{input_kept_q[input_port]}})
          | first_accept_q[input_port] | second_accept_q[input_port];
      grant_valid = fence_scheduled[input_port] && |(grant_onehot & fence_scheduled);
      grant_class = '0;
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        grant_class = grant_class
            | (grant_onehot[output_port] ? pair_class_q[input_port][output_port] : '0);
      end
      grant_next[input_port].valid = grant_valid;
      grant_next[input_port].port  = grant_valid ? onehot_index(grant_onehot) : '0;
      grant_next[input_port].cls   = grant_valid ? grant_class : '0;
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
      matching_q     <= issue && held_present_q;
      converged_q    <= issue && held_present_q && held_info_q.converged;
    end
  end

  assign commit_grant = issued_grant_q[0];
  assign commit_grant_strobe = grant_strobe_q;
  assign commit_csr_dropped_edge = dropped_edge_q;
  assign commit_csr_matching = matching_q;
  assign commit_csr_converged = converged_q;

  // Trace of the matching as received, with its grants; the held registers keep it through the strobe
  assign trace_valid = matching_q;
  assign trace_slot = held_tx_slot_q;
  assign trace_info = held_info_q;
  assign trace_match_valid = held_assigned_q;
  assign trace_match_output = held_output_q;

endmodule
