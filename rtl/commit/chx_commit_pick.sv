// Commit round-robin pick

module chx_commit_pick #(
    parameter int unsigned NPORTS = 8
) (
    input  logic [NPORTS-1:0] pick_request,
    input  logic [NPORTS-1:0] pick_from_pointer,
    output logic [NPORTS-1:0] pick_onehot
);

  // Synthesis folds a prefix OR across the ports into a ripple of 5-input
  // gates, so the group flags are held in kept nets and the prefix stays two
  // levels deep.
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned GROUPS = (NPORTS + GROUP_W - 1) / GROUP_W;

  typedef logic [NPORTS-1:0] port_mask_t;
  typedef logic [GROUPS-1:0] group_mask_t;

  port_mask_t  preferred;
  (* keep *)group_mask_t group_preferred;
  (* keep *)group_mask_t group_request;
  (* keep *)group_mask_t group_preferred_below;
  (* keep *)group_mask_t group_request_below;
  port_mask_t  preferred_below;
  port_mask_t  request_below;

  assign preferred = pick_request & pick_from_pointer;

  // Flag groups with a request, and with one at or after the pointer
  always_comb begin
    group_preferred = '0;
    group_request   = '0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      group_preferred[port/GROUP_W] = group_preferred[port/GROUP_W] | preferred[port];
      group_request[port/GROUP_W]   = group_request[port/GROUP_W] | pick_request[port];
    end
  end

  // Flag the groups below each group
  always_comb begin
    group_preferred_below = '0;
    group_request_below   = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      for (int unsigned lower = 0; lower < group; lower++) begin
        group_preferred_below[group] = group_preferred_below[group] | group_preferred[lower];
        group_request_below[group]   = group_request_below[group] | group_request[lower];
      end
    end
  end

  // Extend the flags to each port within its group
  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      preferred_below[port] = group_preferred_below[port/GROUP_W];
      request_below[port]   = group_request_below[port/GROUP_W];
      for (int unsigned lower = (port / GROUP_W) * GROUP_W; lower < port; lower++) begin
        preferred_below[port] = preferred_below[port] | preferred[lower];
        request_below[port]   = request_below[port] | pick_request[lower];
      end
    end
  end

  // Take the first request at or after the pointer, else the first request
  assign pick_onehot = pick_request & ~preferred_below
      & (pick_from_pointer | ~request_below & {NPORTS{!(|group_preferred)}});

endmodule
