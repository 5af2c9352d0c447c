// Multicast queue checker

module chx_mc_track_queue_checker
  import chx_pkg::*;
  import chx_mc_track_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input mc_seq_t                                base_q,
    input logic       [MC_WINDOW-1:0]             active_q,
    input logic       [MC_WINDOW-1:0][NPORTS-1:0] residue_q,
    input mc_window_t [MC_WINDOW-1:0]             entry_position,
    input mc_seq_t    [MC_WINDOW-1:0]             entry_seq,
    input logic                                   input_scheduled,
    input logic                                   input_leaving,
    input logic                                   grant_valid,
    input mc_window_t                             grant_window,
    input mc_seq_t                                grant_seq,
    input logic       [   NPORTS-1:0]             grant_outputs,
    input logic       [MC_WINDOW-1:0]             grant_hit,
    input logic       [MC_WINDOW-1:0]             activate_hit
);

  typedef logic [NPORTS-1:0] port_mask_t;

  // Checks start after the first reset: before it, random initial state can look like a grant in the
  // window. The initial value exists in simulation only, as this checker does.
  logic armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // Window shape: the active entries are the first cells from the base, and only they hold copies
  logic [MC_WINDOW_W:0] active_count;
  logic [MC_WINDOW-1:0] active_expected;

  always_comb begin
    active_count = '0;
    for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
      active_count = active_count + (MC_WINDOW_W + 1)'(active_q[entry]);
    end
    for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
      active_expected[entry] = (MC_WINDOW_W + 1)'(entry_position[entry]) < active_count;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed) active_q == active_expected)
  else $error("mc_track: active entries %b are not the first from base %0d", active_q, base_q);

  for (genvar entry = 0; entry < MC_WINDOW; entry++) begin : g_entry

    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        !active_q[entry] |-> residue_q[entry] == '0)
    else $error("mc_track: inactive entry %0d holds residue %b", entry, residue_q[entry]);

    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        activate_hit[entry] |-> !active_q[entry])
    else $error("mc_track: activation of active entry %0d", entry);

    // Residues only shrink from activation to release
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        active_q[entry] && !activate_hit[entry] |=> (residue_q[entry] & ~$past(
        residue_q[entry]
    )) == '0)
    else $error("mc_track: residue of entry %0d grew to %b", entry, residue_q[entry]);

  end

  // The base passes only cells with an empty residue, except at an input fence
  mc_seq_t base_prev_q;
  logic [MC_WINDOW-1:0][NPORTS-1:0] residue_prev_q;
  logic input_leaving_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_prev_q <= '0;
      residue_prev_q <= '0;
      input_leaving_prev_q <= 1'b0;
    end else begin
      base_prev_q <= base_q;
      residue_prev_q <= residue_q;
      input_leaving_prev_q <= input_leaving;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      base_q != base_prev_q && !input_leaving_prev_q |->
      base_q == base_prev_q + 1'b1 && residue_prev_q[base_prev_q[MC_WINDOW_W-1:0]] == '0)
  else $error("mc_track: base moved from %0d to %0d past a cell with copies", base_prev_q, base_q);

  // Grants name an active cell of a scheduled input, and only copies in its residue
  assert property (@(posedge clk) disable iff (!rst_n || !armed) grant_valid |-> |grant_hit)
  else $error("mc_track: grant of entry %0d seq %0d names no active cell", grant_window, grant_seq);

  assert property (@(posedge clk) disable iff (!rst_n || !armed) grant_valid |-> input_scheduled)
  else $error("mc_track: grant to an input that is not scheduled");

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      grant_valid |-> (grant_outputs & ~residue_q[grant_window]) == '0)
  else
    $error(
        "mc_track: grant of seq %0d to %b outside residue %b",
        grant_seq,
        grant_outputs,
        residue_q[grant_window]
    );

  // No copy is granted twice. The record of an entry restarts when a grant names another cell.
  mc_seq_t [MC_WINDOW-1:0] granted_seq_q;
  port_mask_t [MC_WINDOW-1:0] granted_outputs_q;
  port_mask_t granted_before;

  always_comb begin
    granted_before = '0;
    if (granted_seq_q[grant_window] == grant_seq) begin
      granted_before = granted_outputs_q[grant_window];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_seq_q <= '0;
      granted_outputs_q <= '0;
    end else if (grant_valid) begin
      granted_seq_q[grant_window] <= grant_seq;
      granted_outputs_q[grant_window] <= granted_before | grant_outputs;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      grant_valid |-> (grant_outputs & granted_before) == '0)
  else $error("mc_track: seq %0d granted again to %b", grant_seq, grant_outputs & granted_before);

  // Order per output: no older active cell still needs an output the grant serves, and every
  // output receives the sequence numbers in increasing order
  port_mask_t older_residue;

  always_comb begin
    older_residue = '0;
    for (int unsigned entry = 0; entry < MC_WINDOW; entry++) begin
      if (entry_position[entry] < entry_position[grant_window]) begin
        older_residue = older_residue | residue_q[entry];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      grant_valid |-> (grant_outputs & older_residue) == '0)
  else $error("mc_track: seq %0d granted ahead of an older cell", grant_seq);

  // Sequence numbers counted without wrap, from the base's moves
  typedef logic [31:0] absolute_t;

  absolute_t base_absolute_prev_q;
  absolute_t base_absolute;
  absolute_t grant_absolute;
  absolute_t [NPORTS-1:0] last_absolute_q;
  port_mask_t last_valid_q;

  always_comb begin
    base_absolute  = base_absolute_prev_q + absolute_t'(mc_seq_t'(base_q - base_prev_q));
    grant_absolute = base_absolute + absolute_t'(mc_seq_t'(grant_seq - base_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_absolute_prev_q <= '0;
      last_absolute_q <= '0;
      last_valid_q <= '0;
    end else begin
      base_absolute_prev_q <= base_absolute;
      for (int unsigned output_port = 0; output_port < NPORTS; output_port++) begin
        if (grant_valid && grant_outputs[output_port]) begin
          last_absolute_q[output_port] <= grant_absolute;
          last_valid_q[output_port] <= 1'b1;
        end
      end
    end
  end

  for (genvar output_port = 0; output_port < NPORTS; output_port++) begin : g_output
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        grant_valid && grant_outputs[output_port] && last_valid_q[output_port] |->
        grant_absolute > last_absolute_q[output_port])
    else
      $error(
          "mc_track: output %0d granted cell %0d after cell %0d",
          output_port,
          grant_absolute,
          last_absolute_q[output_port]
      );
  end

  // Every grant in the window matches the names it carries
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      grant_valid |-> entry_seq[grant_window] == grant_seq)
  else $error("mc_track: grant names seq %0d for entry %0d", grant_seq, grant_window);

endmodule

bind chx_mc_track_queue chx_mc_track_queue_checker #(
    .NPORTS(NPORTS)
) u_queue_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .base_q         (base_q),
    .active_q       (active_q),
    .residue_q      (residue_q),
    .entry_position (entry_position),
    .entry_seq      (entry_seq),
    .input_scheduled(input_scheduled),
    .input_leaving  (input_leaving),
    .grant_valid    (grant_valid),
    .grant_window   (grant_window),
    .grant_seq      (grant_seq),
    .grant_outputs  (grant_outputs),
    .grant_hit      (grant_hit),
    .activate_hit   (activate_hit)
);
