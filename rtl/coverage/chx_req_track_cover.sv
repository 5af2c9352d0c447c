// VOQ tracker cover points

module chx_req_track_cover
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input logic clk,
    input logic rst_n,
    input track_events_t [NPORTS-1:0] track_csr_events
);

  // Tracker events of any port
  logic reconcile_seen;
  logic clamp_seen;
  logic bad_port_seen;

  always_comb begin
    reconcile_seen = 1'b0;
    clamp_seen = 1'b0;
    bad_port_seen = 1'b0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      reconcile_seen = reconcile_seen | track_csr_events[port].reconcile;
      clamp_seen = clamp_seen | track_csr_events[port].occupancy_clamp;
      bad_port_seen = bad_port_seen | track_csr_events[port].bad_report_port;
    end
  end

  // Reconcile and protocol errors
  cover_track_reconcile :
  cover property (@(posedge clk) disable iff (!rst_n) reconcile_seen);
  cover_track_occupancy_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) clamp_seen);
  cover_track_bad_report_port :
  cover property (@(posedge clk) disable iff (!rst_n) bad_port_seen);

endmodule

bind chx_req_track chx_req_track_cover #(
    .NPORTS(NPORTS)
) u_req_track_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .track_csr_events(track_csr_events)
);
