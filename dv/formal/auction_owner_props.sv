// Auction ownership properties

module chx_auction_owner_props
  import chx_pkg::*;
  import chx_auction_pkg::*;
#(
    parameter int unsigned NPORTS = 4
) (
    input logic                                    rst_n,
    input frame_t                                  frame,
    input frame_ctl_t                              frame_ctl_q,
    input stage_ctl_t                              s2_ctl_q,
    input stage_ctl_t                              s3_ctl_q,
    input ctx_t                                    s4_context_q,
    input logic                                    s4_last_q,
    input ctx_onehot_t [   NPORTS-1:0]             s1_port_context_q,
    input ctx_onehot_t [   NPORTS-1:0]             s2_port_context_q,
    input ctx_onehot_t [   NPORTS-1:0]             s4_port_context_q,
    input ctx_onehot_t [   NPORTS-1:0]             latch_row_q,
    input logic        [NCONTEXTS-1:0][NPORTS-1:0] ctx_assigned_q,
    input port_t       [NCONTEXTS-1:0][NPORTS-1:0] ctx_output_q
);

  // Ownership matrix per context, [context][input][output]
  logic [NCONTEXTS-1:0][NPORTS-1:0][NPORTS-1:0] owns;

  always_comb begin
    for (int unsigned context_id = 0; context_id < NCONTEXTS; context_id++) begin
      for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          owns[context_id][input_port][output_port] = ctx_assigned_q[context_id][input_port]
              && ctx_output_q[context_id][input_port] == port_t'(output_port);
        end
      end
    end
  end

  // No output held by two inputs of one context
  always_comb begin
    if (rst_n) begin
      for (int unsigned context_id = 0; context_id < NCONTEXTS; context_id++) begin
        for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
          logic [NPORTS-1:0] holders;
          for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
            holders[input_port] = owns[context_id][input_port][output_port];
          end
          assert ((holders & (holders - 1'b1)) == '0);
        end
      end
    end
  end

  // No input holding two outputs
  // The input's single output field cannot name two ports, so what this proves is that an assigned
  // input names exactly one port of the build and an idle input none.
  always_comb begin
    if (rst_n) begin
      for (int unsigned context_id = 0; context_id < NCONTEXTS; context_id++) begin
        for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
          logic [NPORTS-1:0] held;
          held = owns[context_id][input_port];
          assert ((held & (held - 1'b1)) == '0
                  && (held != '0) == ctx_assigned_q[context_id][input_port]);
        end
      end
    end
  end

  // Stage control follows the frame
  // These hold from reset and are proved with the rest; the induction needs them because the
  // context rings never recover from a state that breaks them.
  always_comb begin
    if (rst_n) begin
      assert (frame_ctl_q == frame_control(frame));
      assert (s2_ctl_q == frame_control(frame - frame_t'(1)).stage);
      assert (s3_ctl_q == frame_control(frame - frame_t'(2)).stage);
      assert (s4_context_q == frame_control(frame - frame_t'(3)).stage.context_id);
      assert (s4_last_q == frame_control(frame - frame_t'(3)).stage.last);
      for (int unsigned port = 0; port < NPORTS; port++) begin
        assert (s2_port_context_q[port] == context_onehot(s2_ctl_q.context_id));
        assert (s4_port_context_q[port] == context_onehot(s4_context_q));
        assert (latch_row_q[port] == frame_ctl_q.latch);
        assert (s1_port_context_q[port] == context_onehot(frame_ctl_q.stage.context_id));
      end
    end
  end

endmodule

bind chx_auction chx_auction_owner_props #(
    .NPORTS(NPORTS)
) u_owner_props (
    .rst_n            (rst_n),
    .frame            (frame),
    .frame_ctl_q      (frame_ctl_q),
    .s2_ctl_q         (s2_ctl_q),
    .s3_ctl_q         (s3_ctl_q),
    .s4_context_q     (s4_context_q),
    .s4_last_q        (s4_last_q),
    .s1_port_context_q(s1_port_context_q),
    .s2_port_context_q(s2_port_context_q),
    .s4_port_context_q(s4_port_context_q),
    .latch_row_q      (latch_row_q),
    .ctx_assigned_q   (ctx_assigned_q),
    .ctx_output_q     (ctx_output_q)
);
