// Auction assertions

module chx_auction_checker
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,
    input frame_t frame,
    input phase_t slot_phase,
    input frame_ctl_t frame_ctl_q,
    // Only the context fields of the later stages are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input stage_ctl_t s2_ctl_q,
    input stage_ctl_t s3_ctl_q,
    input match_info_t auction_commit_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input ctx_t s4_context_q,
    input logic s4_finish,
    input logic holding_pending_q,
    input logic [NCONTEXTS-1:0] ctx_start_q,
    input logic [NCONTEXTS-1:0] ctx_running_q,
    input weight_t [NCONTEXTS-1:0][NPORTS-1:0][NPORTS-1:0] ctx_snapshot_q,
    input weight_t [NPORTS-1:0][NPORTS-1:0] s1_snapshot_q,
    input price_or_none_t [NPORTS/S1_COPY_ROWS-1:0][NPORTS-1:0] s1_price_q,
    input logic [NCONTEXTS-1:0][NPORTS-1:0] ctx_scheduled_q,
    input price_t [NCONTEXTS-1:0][NPORTS-1:0] ctx_price_q,
    input ctx_onehot_t [NPORTS-1:0] s1_port_context_q,
    input ctx_onehot_t [NPORTS-1:0] s2_port_context_q,
    input ctx_onehot_t [NPORTS-1:0] s4_port_context_q,
    input ctx_onehot_t [NPORTS-1:0] latch_row_q,
    input logic [NCONTEXTS-1:0] ctx_lone_q,
    input logic [NPORTS-1:0] s2_row_lone_q,
    input logic [NCONTEXTS-1:0][NPORTS-1:0] ctx_assigned_q,
    input port_t [NCONTEXTS-1:0][NPORTS-1:0] ctx_output_q,
    input logic [NPORTS-1:0] auction_commit_assigned,
    input port_t [NPORTS-1:0] auction_commit_output,
    input logic s4_write,
    input logic [NPORTS-1:0] s4_won,
    input logic [NPORTS-1:0] s4_keep,
    input logic [NPORTS-1:0] s2_bidder,
    input logic [NPORTS-1:0] s3_bidder,
    input logic [NPORTS-1:0] s3_assigned_q,
    input logic [NPORTS-1:0] s4_scheduled_q,
    input logic [NPORTS-1:0][NPORTS-1:0] s4_choice_onehot,
    input logic [NPORTS-1:0] s4_weight_select,
    input logic [NPORTS-1:0][NCONTEXTS-1:0] s4_port_write
);

  // Track stage valids
  // An iteration is valid when its context runs in its stage 1 cycle. The flags are reset, so an
  // iteration cut by a reset never counts as valid.
  logic [4:2] stage_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[3:2], ctx_running_q[frame_ctl_q.stage.context_id]};
    end
  end

  // Control follows the slot counter
  assert property (@(posedge clk) disable iff (!rst_n) frame_ctl_q == frame_control(frame))
  else $error("auction: stage control %p does not match frame %0d", frame_ctl_q, frame);

  // Context k owns the cycles of phase k
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_ctl_q.stage.context_id == ctx_t'(slot_phase))
  else
    $error(
        "auction: context %0d in stage 1 at phase %0d", frame_ctl_q.stage.context_id, slot_phase
    );

  // No two contexts share a stage
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_ctl_q.stage.context_id != s2_ctl_q.context_id
      && frame_ctl_q.stage.context_id != s3_ctl_q.context_id
      && frame_ctl_q.stage.context_id != s4_context_q
      && s2_ctl_q.context_id != s3_ctl_q.context_id
      && s2_ctl_q.context_id != s4_context_q
      && s3_ctl_q.context_id != s4_context_q)
  else
    $error(
        "auction: stages hold contexts %0d %0d %0d %0d",
        frame_ctl_q.stage.context_id,
        s2_ctl_q.context_id,
        s3_ctl_q.context_id,
        s4_context_q
    );

  // Every stage 1 ring names the stage 1 context
  for (genvar port_index = 0; port_index < NPORTS; port_index++) begin : g_port_context
    assert property (@(posedge clk) disable iff (!rst_n)
        s1_port_context_q[port_index] == context_onehot(
        frame_ctl_q.stage.context_id
    ))
    else
      $error(
          "auction: port %0d stage 1 ring %b at context %0d",
          port_index,
          s1_port_context_q[port_index],
          frame_ctl_q.stage.context_id
      );
  end

  // Every port's stage 2 and stage 4 rings and latch flags follow the shared stage control
  for (genvar port_index = 0; port_index < NPORTS; port_index++) begin : g_port_rings
    assert property (@(posedge clk) disable iff (!rst_n)
        s2_port_context_q[port_index] == context_onehot(
        s2_ctl_q.context_id
    ))
    else
      $error(
          "auction: port %0d stage 2 ring %b at context %0d",
          port_index,
          s2_port_context_q[port_index],
          s2_ctl_q.context_id
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        s4_port_context_q[port_index] == context_onehot(
        s4_context_q
    ))
    else
      $error(
          "auction: port %0d stage 4 ring %b at context %0d",
          port_index,
          s4_port_context_q[port_index],
          s4_context_q
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        latch_row_q[port_index] == frame_ctl_q.latch)
    else
      $error(
          "auction: port %0d latch flags %b, frame latch %b",
          port_index,
          latch_row_q[port_index],
          frame_ctl_q.latch
      );
  end

  // Every stage 2 row's lone-candidate copy is the flag of the stage 2 context
  for (genvar port_index = 0; port_index < NPORTS; port_index++) begin : g_row_lone
    assert property (@(posedge clk) disable iff (!rst_n)
        s2_row_lone_q[port_index] == ctx_lone_q[s2_ctl_q.context_id])
    else
      $error(
          "auction: row %0d lone flag %b, stage 2 context %0d has %b",
          port_index,
          s2_row_lone_q[port_index],
          s2_ctl_q.context_id,
          ctx_lone_q[s2_ctl_q.context_id]
      );
  end

  // Stage 1 reads its own context's snapshot and prices, unscheduled outputs masked
  for (genvar output_index = 0; output_index < NPORTS; output_index++) begin : g_stage1_column
    for (genvar copy_index = 0; copy_index < NPORTS / S1_COPY_ROWS; copy_index++) begin : g_copy
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_running_q[frame_ctl_q.stage.context_id]
          |-> s1_price_q[copy_index][output_index]
          == (ctx_scheduled_q[frame_ctl_q.stage.context_id][output_index]
          ? {1'b0, ctx_price_q[frame_ctl_q.stage.context_id][output_index]} : PRICE_NONE))
      else
        $error(
            "auction: stage 1 price copy %0d of output %0d differs from context %0d",
            copy_index,
            output_index,
            frame_ctl_q.stage.context_id
        );
    end

    for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_stage1_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_running_q[frame_ctl_q.stage.context_id]
          |-> s1_snapshot_q[input_index][output_index]
          == (ctx_scheduled_q[frame_ctl_q.stage.context_id][output_index]
          ? ctx_snapshot_q[frame_ctl_q.stage.context_id][input_index][output_index] : '0))
      else
        $error(
            "auction: stage 1 snapshot of pair %0d %0d differs from context %0d",
            input_index,
            output_index,
            frame_ctl_q.stage.context_id
        );
    end
  end

  // One start at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_start_q))
  else $error("auction: several contexts started at once (%b)", ctx_start_q);

  // A finished matching never overwrites an undelivered one
  assert property (@(posedge clk) disable iff (!rst_n) s4_finish |-> !holding_pending_q)
  else $error("auction: matching of context %0d finished while another waits", s4_context_q);

  // Delivery at phase 3 only
  assert property (@(posedge clk) disable iff (!rst_n)
      auction_commit_info.valid |-> slot_phase == phase_t'(SLOT_CYCLES - 1))
  else $error("auction: matching delivered at phase %0d", slot_phase);

  // Assignments are partial permutations
  for (genvar lower = 0; lower < NPORTS; lower++) begin : g_lower
    for (genvar upper = lower + 1; upper < NPORTS; upper++) begin : g_upper
      for (genvar context_index = 0; context_index < NCONTEXTS; context_index++) begin : g_context
        assert property (@(posedge clk) disable iff (!rst_n)
            !(ctx_assigned_q[context_index][lower] && ctx_assigned_q[context_index][upper]
              && ctx_output_q[context_index][lower] == ctx_output_q[context_index][upper]))
        else
          $error(
              "auction: context %0d inputs %0d and %0d both hold output %0d",
              context_index,
              lower,
              upper,
              ctx_output_q[context_index][lower]
          );
      end

      assert property (@(posedge clk) disable iff (!rst_n)
          auction_commit_info.valid |-> !(auction_commit_assigned[lower]
            && auction_commit_assigned[upper]
            && auction_commit_output[lower] == auction_commit_output[upper]))
      else
        $error(
            "auction: delivered inputs %0d and %0d both hold output %0d",
            lower,
            upper,
            auction_commit_output[lower]
        );
    end
  end

  // No winner also keeps a held output
  // The stage 4 weight terms are ORed on the strength of this.
  assert property (@(posedge clk) disable iff (!rst_n) s4_write |-> (s4_won & s4_keep) == '0)
  else $error("auction: inputs %b both won and kept an output", s4_won & s4_keep);

  // Write back valid iterations only
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_port_write != '0 || s4_write |-> stage_valid_q[4])
  else $error("auction: stage 4 of context %0d written back without a valid", s4_context_q);

  assert property (@(posedge clk) disable iff (!rst_n) s4_finish |-> stage_valid_q[4])
  else
    $error(
        "auction: stage 4 of context %0d loaded the holding register without a valid", s4_context_q
    );

  // Keep stage flags clear without a valid
  assert property (@(posedge clk) disable iff (!rst_n) !stage_valid_q[2] |-> s2_bidder == '0)
  else $error("auction: stage 2 bidder flags %b without a valid", s2_bidder);

  assert property (@(posedge clk) disable iff (!rst_n)
      !stage_valid_q[3] |-> s3_bidder == '0 && s3_assigned_q == '0)
  else
    $error(
        "auction: stage 3 bidder flags %b, assignment copy %b without a valid",
        s3_bidder,
        s3_assigned_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      !stage_valid_q[4] |-> s4_won == '0 && s4_keep == '0 && s4_choice_onehot == '0
      && s4_weight_select == '0 && s4_scheduled_q == '0)
  else
    $error(
        "auction: stage 4 winner %b, keep %b, weight select %b, scheduled %b without a valid",
        s4_won,
        s4_keep,
        s4_weight_select,
        s4_scheduled_q
    );

  // Assigned outputs exist on builds with fewer ports than the port field can name
  if (NPORTS < (1 << PORT_W)) begin : g_output_range
    for (genvar input_index = 0; input_index < NPORTS; input_index++) begin : g_input
      assert property (@(posedge clk) disable iff (!rst_n)
          auction_commit_info.valid && auction_commit_assigned[input_index]
          |-> auction_commit_output[input_index] < port_t'(NPORTS))
      else
        $error(
            "auction: input %0d assigned to output %0d",
            input_index,
            auction_commit_output[input_index]
        );
    end
  end

endmodule

bind chx_auction chx_auction_checker #(.NPORTS(NPORTS)) u_auction_checker (.*);
