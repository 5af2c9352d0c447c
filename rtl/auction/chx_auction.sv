// Churu-XBAR interleaved epsilon-auction

module chx_auction
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    // The bound checker samples rst_n in its disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input phase_t slot_phase,
    // Only the position of the slot within the frame matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t slot_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input weight_t [NPORTS-1:0][NPORTS-1:0] weight_matrix,
    input pair_cells_t [NPORTS-1:0][NPORTS-1:0] weight_pair_cells,
    input weight_t weight_epsilon,
    input logic [NPORTS-1:0] fence_scheduled,
    output match_info_t auction_commit_info,
    output logic [NPORTS-1:0] auction_commit_assigned,
    output port_t [NPORTS-1:0] auction_commit_output,
    output logic auction_csr_price_saturated
);

  localparam int unsigned GROUP_LEVELS = 2;
  localparam int unsigned MIN_FIRST_LEVELS = 2;
  localparam int unsigned NGROUPS = NPORTS >> GROUP_LEVELS;
  localparam int unsigned S1_COPIES = NPORTS / S1_COPY_ROWS;

  typedef logic [PORT_W:0] tie_index_t;

  // Frame control
  frame_t frame;
  frame_ctl_t frame_ctl_next;
  frame_ctl_t frame_ctl_q;
  stage_ctl_t s2_ctl_q;
  stage_ctl_t s3_ctl_q;
  ctx_t s4_context_q;
  logic s4_last_q;

  // Context state, which the unit testbench reads and, for ctx_price_q, presets
  weight_t [NCONTEXTS-1:0][NPORTS-1:0][NPORTS-1:0] ctx_snapshot_q;
  weight_t [NCONTEXTS-1:0] ctx_epsilon_q;
  logic [NCONTEXTS-1:0][NPORTS-1:0] ctx_scheduled_q;
  logic [NCONTEXTS-1:0] ctx_start_q;
  price_t [NCONTEXTS-1:0][NPORTS-1:0] ctx_price_q;

  logic [NCONTEXTS-1:0] ctx_running_q;
  logic [NCONTEXTS-1:0] ctx_lone_q;
  port_t [NCONTEXTS-1:0] ctx_pointer_q;
  port_t [NCONTEXTS-1:0] ctx_rotation_q;
  logic [NCONTEXTS-1:0][NPORTS-1:0] ctx_priority_q;
  logic [NCONTEXTS-1:0][NPORTS-1:0] ctx_assigned_q;
  port_t [NCONTEXTS-1:0][NPORTS-1:0] ctx_output_q;
  weight_t [NCONTEXTS-1:0][NPORTS-1:0] ctx_held_weight_q;

  // Snapshot discount
  weight_t [NPORTS-1:0][NPORTS-1:0] snapshot_discounted;
  logic [NPORTS-1:0] start_priority;
  logic start_lone;

  // Stage signals
  weight_t [NPORTS-1:0][NPORTS-1:0] s4_snapshot;
  ctx_onehot_t [NPORTS-1:0] s1_port_context_q;
  ctx_onehot_t [NPORTS-1:0] s2_port_context_q;
  ctx_onehot_t [NPORTS-1:0] s4_port_context_q;
  logic [NPORTS-1:0][NCONTEXTS-1:0] s4_port_write;
  ctx_onehot_t [NPORTS-1:0] latch_row_q;
  weight_t [NPORTS-1:0][NPORTS-1:0] s1_snapshot_q;
  logic [NPORTS-1:0] s4_port_running;
  logic [NPORTS-1:0] s4_scheduled_next;
  price_or_none_t [S1_COPIES-1:0][NPORTS-1:0] s1_price_q;
  price_or_none_t [NPORTS-1:0][NPORTS-1:0] s1_row_price;
  port_t s4_rotation;
  tie_index_t [NPORTS-1:0] tie_start;
  logic [NPORTS-1:0][NPORTS-1:0] s1_row_priority_q;
  logic [NPORTS-1:0] s1_bidder;
  logic [NPORTS-1:0] s1_row_lone;
  logic [NPORTS-1:0] s2_row_lone_q;
  top_two_t [NPORTS-1:0][NGROUPS-1:0] s2_group;
  logic [NPORTS-1:0] s2_bidder;
  port_t [NPORTS-1:0] s3_choice;
  weight_t [NPORTS-1:0] s3_best_weight;
  second_candidate_t [NPORTS-1:0] s3_own_candidate;
  second_candidate_t [NPORTS-1:0] s3_runner_up_candidate;
  logic [NPORTS-1:0] s3_take_own;
  logic [NPORTS-1:0] s3_bidder;
  price_t s3_renorm_price;
  price_t [NPORTS-1:0] s3_price_q;
  logic [NPORTS-1:0] s3_priority_q;
  logic [NPORTS-1:0] s3_assigned_q;
  port_t [NPORTS-1:0] s3_output_q;
  weight_t [NPORTS-1:0] s3_held_weight_q;
  weight_t s3_epsilon_q;
  logic [NPORTS-1:0] s4_scheduled_q;
  logic [NPORTS-1:0] s4_won;
  port_t [NPORTS-1:0] s4_choice;
  logic [NPORTS-1:0][NPORTS-1:0] s4_choice_onehot;
  price_t [NPORTS-1:0] s4_bid_price;
  logic [NPORTS-1:0] s4_saturated;
  price_t [NPORTS-1:0] s4_kept_price;
  logic [NPORTS-1:0] s4_keep;
  port_t [NPORTS-1:0] s4_output;
  weight_t [NPORTS-1:0] s4_weight_choice;
  weight_t [NPORTS-1:0] s4_weight_kept;
  logic [NPORTS-1:0] s4_weight_select;

  // Write-back
  logic s4_write;
  logic s4_finish;
  price_t [NPORTS-1:0] assign_price;
  logic [NPORTS-1:0] assign_assigned;
  port_t [NPORTS-1:0] assign_output;
  weight_t [NPORTS-1:0] assign_held_weight;
  logic assign_saturated;
  match_weight_t assign_weight;
  logic assign_converged;

  // Holding register
  ctx_t holding_context_q;
  logic holding_converged_q;
  weight_t holding_epsilon_q;
  match_weight_t holding_weight_q;
  logic holding_pending_q;
  logic commit_strobe_q;
  logic commit_phase_next;

  // Frame position, slot mod NCONTEXTS then phase
  always_comb begin
    frame = {slot_count[CTX_W-1:0], slot_phase};
  end

  // Control of the next cycle
  always_comb begin
    frame_ctl_next = frame_control(frame + frame_t'(1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ctl_q <= frame_control('0);
    end else begin
      frame_ctl_q <= frame_ctl_next;
    end
  end

  // Stage 4 context, one-hot, one ring per port
  // A shared select or latch flag would fan out to every snapshot bit through a long buffer
  // chain, so each snapshot row and each port's write-back takes its own copy. The rings are
  // distinct state, so synthesis keeps them apart where it merges equal flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
        s4_port_context_q[port_index] <=
            context_onehot(frame_control(frame_t'(FRAME_CYCLES - 3)).stage.context_id);
      end
    end else begin
      for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
        s4_port_context_q[port_index] <= context_advance(s4_port_context_q[port_index]);
      end
    end
  end

  // Latch flags, one copy per snapshot row
  // The latching context is always the one in stage 4, so masking with the row's own ring
  // leaves the flags unchanged and keeps the copies distinct.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
        latch_row_q[input_index] <= frame_control('0).latch;
      end
    end else begin
      for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
        latch_row_q[input_index] <= frame_ctl_next.latch &
            context_advance(s4_port_context_q[input_index]);
      end
    end
  end

  // Stage control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_ctl_q <= frame_control(frame_t'(FRAME_CYCLES - 1)).stage;
      s3_ctl_q <= frame_control(frame_t'(FRAME_CYCLES - 2)).stage;
      s4_context_q <= frame_control(frame_t'(FRAME_CYCLES - 3)).stage.context_id;
      s4_last_q <= frame_control(frame_t'(FRAME_CYCLES - 3)).stage.last;
    end else begin
      s2_ctl_q <= frame_ctl_q.stage;
      s3_ctl_q <= s2_ctl_q;
      s4_context_q <= s3_ctl_q.context_id;
      s4_last_q <= s3_ctl_q.last;
    end
  end

  // Claims of the other contexts on each pair
  // The latching context's own assignment is excluded; the others show the iterations they
  // wrote back before this cycle.
  for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_discount_row
    for (genvar output_index = 0; output_index < NPORTS; output_index++) begin : g_discount_pair
      claim_t claims;

      always_comb begin
        claims = '0;
        for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
          if (!latch_row_q[input_index][context_index] && ctx_assigned_q[context_index][input_index]
              && ctx_output_q[context_index][input_index] == port_t'(output_index)) begin
            claims = claims + claim_t'(1);
          end
        end
      end

      always_comb begin
        if (weight_pair_cells[input_index][output_index] != PAIR_CELLS_MANY
            && weight_pair_cells[input_index][output_index] <= claims) begin
          snapshot_discounted[input_index][output_index] = '0;
        end else begin
          snapshot_discounted[input_index][output_index] = weight_matrix[input_index][output_index];
        end
      end
    end
  end

  // Snapshot latch
  always_ff @(posedge clk) begin
    for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
      for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
        if (latch_row_q[input_index][context_index]) begin
          ctx_snapshot_q[context_index][input_index] <= snapshot_discounted[input_index];
        end
      end
    end
  end

  // Epsilon latch
  always_ff @(posedge clk) begin
    for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
      if (frame_ctl_q.latch[context_index]) begin
        ctx_epsilon_q[context_index] <= weight_epsilon;
      end
    end
  end

  // Rotating priority of the starting context
  always_comb begin
    start_priority = '0;
    for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
      if (frame_ctl_q.latch[context_index]) begin
        for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
          start_priority[port_index] = port_t'(port_index) >= ctx_pointer_q[context_index];
        end
      end
    end
  end

  // Exactly one scheduled port
  always_comb begin
    start_lone = fence_scheduled != '0 && (fence_scheduled & (fence_scheduled - 1'b1)) == '0;
  end

  // Matching setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_scheduled_q <= '0;
      ctx_lone_q <= '0;
      ctx_priority_q <= '0;
      ctx_running_q <= '0;
    end else begin
      for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
        if (frame_ctl_q.latch[context_index]) begin
          ctx_scheduled_q[context_index] <= fence_scheduled;
          ctx_lone_q[context_index] <= start_lone;
          ctx_priority_q[context_index] <= start_priority;
          ctx_running_q[context_index] <= 1'b1;
        end
      end
    end
  end

  // Rotation pointer, matchings started mod NPORTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pointer_q  <= '0;
      ctx_rotation_q <= '0;
    end else begin
      for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
        if (frame_ctl_q.latch[context_index]) begin
          ctx_rotation_q[context_index] <= ctx_pointer_q[context_index];
          if (ctx_pointer_q[context_index] == port_t'(NPORTS - 1)) begin
            ctx_pointer_q[context_index] <= '0;
          end else begin
            ctx_pointer_q[context_index] <= ctx_pointer_q[context_index] + port_t'(1);
          end
        end
      end
    end
  end

  // Start pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_start_q <= '0;
    end else begin
      ctx_start_q <= frame_ctl_q.latch;
    end
  end

  // Stage 1 snapshot, selected a cycle ahead
  // The context in stage 4 enters stage 1 next, so its snapshot is copied one cycle early from
  // registered selects. Stage 1 then starts from local flops instead of a context mux.
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      s4_snapshot[input_index] = '0;
      for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
        if (s4_port_context_q[input_index][context_index]) begin
          s4_snapshot[input_index] = s4_snapshot[input_index]
              | ctx_snapshot_q[context_index][input_index];
        end
      end
    end
  end

  // Zero the columns of unscheduled outputs, which stage 1 ranks by price alone
  always_ff @(posedge clk) begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned output_index = 0; output_index < NPORTS; output_index++) begin
        if (!s4_scheduled_next[output_index]) begin
          s1_snapshot_q[input_index][output_index] <= '0;
        end else if (latch_row_q[input_index] != '0) begin
          s1_snapshot_q[input_index][output_index] <=
              snapshot_discounted[input_index][output_index];
        end else begin
          s1_snapshot_q[input_index][output_index] <= s4_snapshot[input_index][output_index];
        end
      end
    end
  end

  // Stage 1 context, one-hot, one ring per port
  // The rings select only the bidder state, which is read in stage 1 itself because the
  // assignment of the previous iteration lands at the end of the cycle before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
        s1_port_context_q[port_index] <= context_onehot(frame_control('0).stage.context_id);
      end
    end else begin
      for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
        s1_port_context_q[port_index] <= context_advance(s1_port_context_q[port_index]);
      end
    end
  end

  // Running flag of the stage 4 context, per port
  always_comb begin
    for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
      s4_port_running[port_index] = |(s4_port_context_q[port_index] & ctx_running_q);
    end
  end

  // Scheduled mask of the stage 4 context, the fence mask in its latch cycle
  always_comb begin
    for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
      s4_scheduled_next[port_index] = 1'b0;
      for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
        if (s4_port_context_q[port_index][context_index]) begin
          s4_scheduled_next[port_index] = latch_row_q[port_index][context_index] ?
              fence_scheduled[port_index] : ctx_scheduled_q[context_index][port_index];
        end
      end
    end
  end

  // Stage 1 operands, one copy per S1_COPY_ROWS inputs
  // The context in stage 4 enters stage 1 next, so its prices are taken straight from the
  // write-back rather than from ctx_price_q, which they reach only at the same edge. A context
  // that has not started carries the reset prices.
  always_ff @(posedge clk) begin
    for (int unsigned copy_index = 0; copy_index < S1_COPIES; copy_index++) begin
      for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
        if (!s4_scheduled_next[port_index]) begin
          s1_price_q[copy_index][port_index] <= PRICE_NONE;
        end else if (s4_port_running[port_index]) begin
          s1_price_q[copy_index][port_index] <= {1'b0, assign_price[port_index]};
        end else begin
          s1_price_q[copy_index][port_index] <= '0;
        end
      end
    end
  end

  // Operands seen by each input row
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      s1_row_price[input_index] = s1_price_q[input_index/S1_COPY_ROWS];
    end
  end

  // Stage 1 tie order, one start per input
  // Input i starts its tie order at output (r + i) mod NPORTS. The rows are decoded a cycle ahead
  // from the pointer of the context in stage 4, which is still being latched in its start cycle.
  always_comb begin
    s4_rotation = '0;
    for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
      if (s4_port_context_q[0][context_index]) begin
        s4_rotation = s4_rotation | (frame_ctl_q.latch[context_index] ?
            ctx_pointer_q[context_index] : ctx_rotation_q[context_index]);
      end
    end
  end

  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      tie_start[input_index] = tie_index_t'(s4_rotation) + tie_index_t'(input_index);
      if (tie_start[input_index] >= tie_index_t'(NPORTS)) begin
        tie_start[input_index] = tie_start[input_index] - tie_index_t'(NPORTS);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned output_index = 0; output_index < NPORTS; output_index++) begin
        s1_row_priority_q[input_index][output_index] <=
            tie_index_t'(output_index) >= tie_start[input_index];
      end
    end
  end

  // Bidders, every scheduled input in the first iteration
  always_comb begin
    s1_bidder = '0;
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
        if (s1_port_context_q[input_index][context_index]) begin
          s1_bidder[input_index] = s1_bidder[input_index]
              | ctx_scheduled_q[context_index][input_index]
              & (frame_ctl_q.stage.first | ~ctx_assigned_q[context_index][input_index]);
        end
      end
    end
  end

  // Lone-candidate flag, one copy per stage 2 row
  // One shared flag reached the selects of every row through a long buffer tree. Each copy is
  // selected by its row's own stage 1 ring and loads only when it changes, so no two copies share
  // an input and enable, which synthesis would otherwise merge.
  always_comb begin
    for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
      s1_row_lone[input_index] = |(s1_port_context_q[input_index] & ctx_lone_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_row_lone_q <= '0;
    end else begin
      for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
        if (s2_row_lone_q[input_index] != s1_row_lone[input_index]) begin
          s2_row_lone_q[input_index] <= s1_row_lone[input_index];
        end
      end
    end
  end

  chx_auction_value #(
      .NPORTS(NPORTS),
      .GROUP_LEVELS(GROUP_LEVELS)
  ) u_value (
      .clk(clk),
      .rst_n(rst_n),
      .s1_snapshot(s1_snapshot_q),
      .s1_price(s1_row_price),
      .s1_priority(s1_row_priority_q),
      .s1_bidder(s1_bidder),
      .s2_group(s2_group),
      .s2_bidder(s2_bidder)
  );

  chx_auction_min_tree #(
      .NPORTS(NPORTS),
      .FIRST_LEVELS(MIN_FIRST_LEVELS)
  ) u_min_tree (
      .clk(clk),
      .s1_price(s1_price_q[0]),
      .s2_first(s2_ctl_q.first),
      .s3_renorm_price(s3_renorm_price)
  );

  chx_auction_reduce #(
      .NPORTS (NPORTS),
      .NGROUPS(NGROUPS)
  ) u_reduce (
      .clk(clk),
      .rst_n(rst_n),
      .s2_group(s2_group),
      .s2_bidder(s2_bidder),
      .s2_lone(s2_row_lone_q),
      .s3_choice(s3_choice),
      .s3_best_weight(s3_best_weight),
      .s3_own_candidate(s3_own_candidate),
      .s3_runner_up_candidate(s3_runner_up_candidate),
      .s3_take_own(s3_take_own),
      .s3_bidder(s3_bidder)
  );

  // Stage 2 context, one-hot, one ring per port
  // Each port's ring selects only that port's stage 3 copies, as the stage 1 rings do.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
        s2_port_context_q[port_index] <=
            context_onehot(frame_control(frame_t'(FRAME_CYCLES - 1)).stage.context_id);
      end
    end else begin
      for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
        s2_port_context_q[port_index] <= context_advance(s2_port_context_q[port_index]);
      end
    end
  end

  // Stage 3 context operands, selected a cycle ahead
  // A context's state changes only in its own stage 4, so these copies equal the context
  // registers while the iteration uses them.
  always_ff @(posedge clk) begin
    for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
      for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
        if (s2_port_context_q[port_index][context_index]) begin
          s3_price_q[port_index] <= ctx_price_q[context_index][port_index];
          s3_priority_q[port_index] <= ctx_priority_q[context_index][port_index];
          s3_output_q[port_index] <= ctx_output_q[context_index][port_index];
          s3_held_weight_q[port_index] <= ctx_held_weight_q[context_index][port_index];
        end
      end
    end
  end

  // Assignment copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_assigned_q <= '0;
    end else begin
      for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
        for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
          if (s2_port_context_q[port_index][context_index]) begin
            s3_assigned_q[port_index] <= ctx_assigned_q[context_index][port_index];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    s3_epsilon_q <= ctx_epsilon_q[s2_ctl_q.context_id];
  end

  // Stage 4 scheduled mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_scheduled_q <= '0;
    end else begin
      s4_scheduled_q <= ctx_scheduled_q[s3_ctl_q.context_id];
    end
  end

  chx_auction_increment #(
      .NPORTS(NPORTS)
  ) u_increment (
      .clk(clk),
      .rst_n(rst_n),
      .s3_choice(s3_choice),
      .s3_best_weight(s3_best_weight),
      .s3_own_candidate(s3_own_candidate),
      .s3_runner_up_candidate(s3_runner_up_candidate),
      .s3_take_own(s3_take_own),
      .s3_bidder(s3_bidder),
      .s3_price(s3_price_q),
      .s3_priority(s3_priority_q),
      .s3_first(s3_ctl_q.first),
      .s3_assigned(s3_assigned_q),
      .s3_output(s3_output_q),
      .s3_held_weight(s3_held_weight_q),
      .s3_epsilon(s3_epsilon_q),
      .s3_renorm_price(s3_renorm_price),
      .s4_won(s4_won),
      .s4_choice(s4_choice),
      .s4_choice_onehot(s4_choice_onehot),
      .s4_bid_price(s4_bid_price),
      .s4_saturated(s4_saturated),
      .s4_kept_price(s4_kept_price),
      .s4_keep(s4_keep),
      .s4_output(s4_output),
      .s4_weight_choice(s4_weight_choice),
      .s4_weight_kept(s4_weight_kept),
      .s4_weight_select(s4_weight_select)
  );

  chx_auction_assign #(
      .NPORTS(NPORTS)
  ) u_assign (
      .s4_won(s4_won),
      .s4_choice(s4_choice),
      .s4_choice_onehot(s4_choice_onehot),
      .s4_bid_price(s4_bid_price),
      .s4_saturated(s4_saturated),
      .s4_kept_price(s4_kept_price),
      .s4_keep(s4_keep),
      .s4_output(s4_output),
      .s4_weight_choice(s4_weight_choice),
      .s4_weight_kept(s4_weight_kept),
      .s4_weight_select(s4_weight_select),
      .s4_scheduled(s4_scheduled_q),
      .assign_price(assign_price),
      .assign_assigned(assign_assigned),
      .assign_output(assign_output),
      .assign_held_weight(assign_held_weight),
      .assign_saturated(assign_saturated),
      .assign_weight(assign_weight),
      .assign_converged(assign_converged)
  );

  // Write-back only for started contexts, so reset-time pipeline contents are never stored
  always_comb begin
    s4_write  = ctx_running_q[s4_context_q];
    s4_finish = s4_write && s4_last_q;
  end

  // Write enables per port, from the port's own stage 4 ring
  always_comb begin
    for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
      s4_port_write[port_index] = s4_port_context_q[port_index] & ctx_running_q;
    end
  end

  // Price write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_price_q <= '0;
    end else begin
      for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
        for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
          if (s4_port_write[port_index][context_index]) begin
            ctx_price_q[context_index][port_index] <= assign_price[port_index];
          end
        end
      end
    end
  end

  // Assignment write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_assigned_q <= '0;
    end else begin
      for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
        for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
          if (s4_port_write[port_index][context_index]) begin
            ctx_assigned_q[context_index][port_index] <= assign_assigned[port_index];
          end
        end
      end
    end
  end

  // Held outputs and their weights
  always_ff @(posedge clk) begin
    for (int unsigned context_index = 0; context_index < NCONTEXTS; context_index++) begin
      for (int unsigned port_index = 0; port_index < NPORTS; port_index++) begin
        if (s4_port_write[port_index][context_index]) begin
          ctx_output_q[context_index][port_index] <= assign_output[port_index];
          ctx_held_weight_q[context_index][port_index] <= assign_held_weight[port_index];
        end
      end
    end
  end

  // Saturation count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auction_csr_price_saturated <= 1'b0;
    end else begin
      auction_csr_price_saturated <= s4_write && assign_saturated;
    end
  end

  // Holding register flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding_context_q <= '0;
      holding_converged_q <= 1'b0;
      auction_commit_assigned <= '0;
    end else if (s4_finish) begin
      holding_context_q <= s4_context_q;
      holding_converged_q <= assign_converged;
      auction_commit_assigned <= assign_assigned;
    end
  end

  // Holding register data
  // The delivery strobe and the assigned flags qualify these, so they are not reset.
  always_ff @(posedge clk) begin
    if (s4_finish) begin
      holding_epsilon_q <= ctx_epsilon_q[s4_context_q];
      holding_weight_q  <= assign_weight;
      for (int unsigned input_index = 0; input_index < NPORTS; input_index++) begin
        if (assign_assigned[input_index]) begin
          auction_commit_output[input_index] <= assign_output[input_index];
        end else begin
          auction_commit_output[input_index] <= '0;
        end
      end
    end
  end

  // Delivery at phase 3
  always_comb begin
    commit_phase_next = phase_t'(slot_phase + phase_t'(1)) == phase_t'(SLOT_CYCLES - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding_pending_q <= 1'b0;
      commit_strobe_q   <= 1'b0;
    end else begin
      holding_pending_q <= (holding_pending_q || s4_finish) && !commit_phase_next;
      commit_strobe_q   <= (holding_pending_q || s4_finish) && commit_phase_next;
    end
  end

  always_comb begin
    auction_commit_info.valid = commit_strobe_q;
    auction_commit_info.context_id = holding_context_q;
    auction_commit_info.converged = holding_converged_q;
    auction_commit_info.epsilon = holding_epsilon_q;
    auction_commit_info.weight = holding_weight_q;
  end

endmodule
