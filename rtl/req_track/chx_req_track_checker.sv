// VOQ request tracker checker

module chx_req_track_checker
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8,
    parameter int unsigned VOQ_ADDR_W = $clog2(NPORTS) + CLASS_W,
    parameter int unsigned RECORD_W = 3 * OCC_W + INFLIGHT_W + AGE_W
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic        [NPORTS-1:0]                 event_in_compute,
    input logic        [NPORTS-1:0][VOQ_ADDR_W-1:0] event_addr_compute,
    input logic        [NPORTS-1:0][  RECORD_W-1:0] record_in_compute,
    input logic        [NPORTS-1:0]                 record_write_valid,
    input logic        [NPORTS-1:0][VOQ_ADDR_W-1:0] record_write_addr,
    input logic        [NPORTS-1:0][  RECORD_W-1:0] record_write_data,
    input occ_t        [NPORTS-1:0]                 voq_limit_compute,
    input est_update_t [NPORTS-1:0]                 track_weight_update,
    input logic        [NPORTS-1:0]                 answer_in_compute,
    input logic        [NPORTS-1:0][INFLIGHT_W-1:0] in_flight_current,
    input occ_t        [NPORTS-1:0]                 occupancy_written,
    input logic        [NPORTS-1:0]                 report_in_compute,
    input occ_t        [NPORTS-1:0]                 report_occupancy_compute,
    input logic        [NPORTS-1:0]                 event_port_in_range
);

  localparam int unsigned VOQS = 1 << VOQ_ADDR_W;

  for (genvar port = 0; port < NPORTS; port++) begin : g_port

    // Shadow of the port's records, written with every record write and cleared in reset
    logic [VOQS-1:0][RECORD_W-1:0] shadow_q;
    logic [RECORD_W-1:0] record_expected;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q <= '0;
      end else if (record_write_valid[port]) begin
        shadow_q[record_write_addr[port]] <= record_write_data[port];
      end
    end

    // The write of the cycle before is still on its way into the shadow.
    always_comb begin
      if (record_write_valid[port] && record_write_addr[port] == event_addr_compute[port]) begin
        record_expected = record_write_data[port];
      end else begin
        record_expected = shadow_q[event_addr_compute[port]];
      end
    end

    // Record read and bypass
    assert property (@(posedge clk) disable iff (!rst_n)
        event_in_compute[port] |-> record_in_compute[port] == record_expected)
    else $error("req_track port %0d: record of VOQ %0d read wrong", port, event_addr_compute[port]);

    // In-flight count
    assert property (@(posedge clk) disable iff (!rst_n)
        answer_in_compute[port] |-> in_flight_current[port] != '0)
    else $error("req_track port %0d: answer with no grant in flight", port);

    // Estimate bounds
    assert property (@(posedge clk) disable iff (!rst_n)
        report_in_compute[port] |-> report_occupancy_compute[port] <= voq_limit_compute[port])
    else
      $error(
          "req_track port %0d: occupancy %0d above limit %0d",
          port,
          report_occupancy_compute[port],
          voq_limit_compute[port]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        track_weight_update[port].valid |->
        track_weight_update[port].estimate <= occupancy_written[port])
    else
      $error(
          "req_track port %0d: estimate %0d above occupancy %0d",
          port,
          track_weight_update[port].estimate,
          occupancy_written[port]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        track_weight_update[port].valid && track_weight_update[port].boost |->
        track_weight_update[port].estimate != '0)
    else $error("req_track port %0d: boost on an empty VOQ", port);

    // Answer and grant ports
    assert property (@(posedge clk) disable iff (!rst_n) event_port_in_range[port])
    else $error("req_track port %0d: answer or grant names a port at or above %0d", port, NPORTS);

  end

endmodule

bind chx_req_track chx_req_track_checker #(
    .NPORTS    (NPORTS),
    .VOQ_ADDR_W(VOQ_ADDR_W),
    .RECORD_W  (RECORD_W)
) u_req_track_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .event_in_compute        (event_in_compute),
    .event_addr_compute      (event_addr_compute),
    .record_in_compute       (record_in_compute),
    .record_write_valid      (record_write_valid),
    .record_write_addr       (record_write_addr),
    .record_write_data       (record_write_data),
    .voq_limit_compute       (voq_limit_compute),
    .track_weight_update     (track_weight_update),
    .answer_in_compute       (answer_in_compute),
    .in_flight_current       (in_flight_current),
    .occupancy_written       (occupancy_written),
    .report_in_compute       (report_in_compute),
    .report_occupancy_compute(report_occupancy_compute),
    .event_port_in_range     (event_port_in_range)
);
