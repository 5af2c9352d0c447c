// Register block counters

module chx_csr_counters
  import chx_pkg::*;
  import chx_csr_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  rx_events_t    [         NPORTS-1:0]                    rx_csr_events,
    input  slot_events_t  [         NPORTS-1:0]                    slot_csr_events,
    input  track_events_t [         NPORTS-1:0]                    track_csr_events,
    input  logic          [         NPORTS-1:0]                    credit_csr_freed_refused,
    input  logic          [         NPORTS-1:0]                    commit_csr_dropped_edge,
    input  logic                                                   commit_csr_matching,
    input  logic                                                   commit_csr_converged,
    input  logic                                                   auction_csr_price_saturated,
    input  logic          [         NPORTS-1:0][PORT_COUNTERS-1:0] port_counter_clear,
    input  logic          [GLOBAL_COUNTERS-1:0]                    global_counter_clear,
    output counter_t      [         NPORTS-1:0][PORT_COUNTERS-1:0] port_counter_q,
    output counter_t      [GLOBAL_COUNTERS-1:0]                    global_counter_q,
    output logic          [         NPORTS-1:0]                    port_protocol_event,
    output logic          [         NPORTS-1:0]                    port_saturated_q,
    output logic                                                   global_saturated_q
);

  // Counter events
  event_count_t [         NPORTS-1:0][PORT_COUNTERS-1:0] port_event_count;
  event_count_t [GLOBAL_COUNTERS-1:0]                    global_event_count;

  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      port_event_count[port][PORT_CELLS_RX] = event_count_t'(rx_csr_events[port].cell_received);
      port_event_count[port][PORT_FORWARDED] = event_count_t'(slot_csr_events[port].forwarded);
      port_event_count[port][PORT_HEADER_ERRORS] = event_count_t'(rx_csr_events[port].header_error);
      port_event_count[port][PORT_MISMATCHES] = event_count_t'(slot_csr_events[port].mismatch);
      port_event_count[port][PORT_UNEXPECTED] = event_count_t'(slot_csr_events[port].unexpected);
      port_event_count[port][PORT_EMPTY_SLOTS] = event_count_t'(slot_csr_events[port].empty_slot);
      port_event_count[port][PORT_PAYLOAD_ERRORS] =
          event_count_t'(rx_csr_events[port].payload_error);
      port_event_count[port][PORT_FRAMING_ERRORS] =
          event_count_t'(rx_csr_events[port].framing_error);
      port_event_count[port][PORT_FENCED] = event_count_t'(slot_csr_events[port].fenced);
      port_event_count[port][PORT_PCS_ERRORS] = event_count_t'(rx_csr_events[port].pcs_error);
      port_event_count[port][PORT_PROTOCOL_ERRORS] =
          event_count_t'(track_csr_events[port].bad_report_port) +
          event_count_t'(track_csr_events[port].occupancy_clamp) +
          event_count_t'(credit_csr_freed_refused[port]);
      port_event_count[port][PORT_RECONCILES] = event_count_t'(track_csr_events[port].reconcile);
      port_event_count[port][PORT_DROPPED_EDGES] = event_count_t'(commit_csr_dropped_edge[port]);
      // Header errors of every cell, granted or not, are counted from link_rx; a granted slot whose
      // fate is a header error is counted from slot_ctl as a header loss
      port_event_count[port][PORT_HEADER_LOSSES] =
          event_count_t'(slot_csr_events[port].header_error);
      port_protocol_event[port] = port_event_count[port][PORT_PROTOCOL_ERRORS] != '0;
    end
    global_event_count[GLOBAL_MATCHINGS] = event_count_t'(commit_csr_matching);
    global_event_count[GLOBAL_CONVERGED] = event_count_t'(commit_csr_converged);
    global_event_count[GLOBAL_PRICE_SATURATIONS] = event_count_t'(auction_csr_price_saturated);
  end

  // Saturating counters; a clear counts the events of its own cycle
  counter_t [         NPORTS-1:0][PORT_COUNTERS-1:0] port_counter_next;
  logic     [         NPORTS-1:0][PORT_COUNTERS-1:0] port_counter_saturating;
  counter_t [GLOBAL_COUNTERS-1:0]                    global_counter_next;
  logic     [GLOBAL_COUNTERS-1:0]                    global_counter_saturating;

  function automatic counter_t counter_step(input counter_t count, input event_count_t events,
                                            input logic clear);
    logic [CNT_W:0] sum;
    sum = {1'b0, count} + (CNT_W + 1)'(events);
    if (clear) begin
      return counter_t'(events);
    end else if (sum[CNT_W]) begin
      return '1;
    end
    return sum[CNT_W-1:0];
  endfunction

  // Saturation is decided from the count and the event number, not from the
  // sum, to keep the carry chain off the interrupt path. A clear never
  // saturates, because at most three events follow it.
  function automatic logic counter_saturates(input counter_t count, input event_count_t events,
                                             input logic clear);
    logic [EVENT_W:0] low_sum;
    low_sum = {1'b0, count[EVENT_W-1:0]} + (EVENT_W + 1)'(events);
    return !clear && &count[CNT_W-1:EVENT_W] && count[EVENT_W-1:0] != '1 &&
        low_sum >= (EVENT_W + 1)'({EVENT_W{1'b1}});
  endfunction

  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      for (int unsigned index = 0; index < PORT_COUNTERS; index++) begin
        port_counter_next[port][index] = counter_step(
          port_counter_q[port][index],
          port_event_count[port][index],
          port_counter_clear[port][index]
        );
        port_counter_saturating[port][index] = counter_saturates(
          port_counter_q[port][index],
          port_event_count[port][index],
          port_counter_clear[port][index]
        );
      end
    end
    for (int unsigned index = 0; index < GLOBAL_COUNTERS; index++) begin
      global_counter_next[index] = counter_step(global_counter_q[index], global_event_count[index],
                                                global_counter_clear[index]);
      global_counter_saturating[index] = counter_saturates(
          global_counter_q[index], global_event_count[index], global_counter_clear[index]);
    end
  end

  // Load a counter only on an event or a clear
  logic [         NPORTS-1:0][PORT_COUNTERS-1:0] port_counter_load;
  logic [GLOBAL_COUNTERS-1:0]                    global_counter_load;

  always_comb begin
    for (int unsigned port = 0; port < NPORTS; port++) begin
      for (int unsigned index = 0; index < PORT_COUNTERS; index++) begin
        port_counter_load[port][index] = port_counter_clear[port][index] ||
            port_event_count[port][index] != '0;
      end
    end
    for (int unsigned index = 0; index < GLOBAL_COUNTERS; index++) begin
      global_counter_load[index] = global_counter_clear[index] || global_event_count[index] != '0;
    end
  end

  for (genvar port = 0; port < NPORTS; port++) begin : g_port_counter
    for (genvar index = 0; index < PORT_COUNTERS; index++) begin : g_counter
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_counter_q[port][index] <= '0;
        end else if (port_counter_load[port][index]) begin
          port_counter_q[port][index] <= port_counter_next[port][index];
        end
      end
    end
  end

  for (genvar index = 0; index < GLOBAL_COUNTERS; index++) begin : g_global_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        global_counter_q[index] <= '0;
      end else if (global_counter_load[index]) begin
        global_counter_q[index] <= global_counter_next[index];
      end
    end
  end

  // Saturation flags, registered beside each port's counters because one
  // reduction over every counter spans the die; IRQ_STATUS takes them a cycle
  // later.
  for (genvar port = 0; port < NPORTS; port++) begin : g_port_saturated
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_saturated_q[port] <= 1'b0;
      end else begin
        port_saturated_q[port] <= |port_counter_saturating[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_saturated_q <= 1'b0;
    end else begin
      global_saturated_q <= |global_counter_saturating;
    end
  end

endmodule
