// Crossbar output

module chx_xbar_output
  import chx_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic                     clk,
    // The bound checker samples rst_n in its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  phase_t                   slot_phase,
    input  word_t       [NPORTS-1:0] rx_xbar_word,
    input  rx_payload_t [NPORTS-1:0] rx_xbar_payload,
    input  logic        [NPORTS-1:0] fence_xbar_degraded,
    input  route_t                   slot_xbar_route,
    input  logic                     slot_xbar_forward,
    output word_t                    xbar_tx_word,
    output logic                     xbar_tx_forward,
    output port_t                    xbar_tx_source,
    output class_t                   xbar_tx_class,
    output marks_t                   xbar_tx_marks
);

  // The routed input's word is passed whether or not the cell is forwarded, because link_tx
  // zeroes the payload of every idle cell.

  // Inputs are muxed in groups of GROUP_PORTS in stage 1, then the groups in stage 2
  localparam int unsigned GROUP_PORTS = 8;
  localparam int unsigned MEMBER_W = $clog2(GROUP_PORTS);
  localparam int unsigned NGROUPS = (NPORTS + GROUP_PORTS - 1) / GROUP_PORTS;
  localparam int unsigned GROUP_SEL_W = PORT_W - MEMBER_W;

  // Stage 1 selects change at the slot boundary, stage 2 selects one cycle later
  localparam phase_t ROUTE_LOAD_PHASE = 2'd3;
  localparam phase_t ROUTE_S2_LOAD_PHASE = 2'd0;

  // The payload verdict of slot s is held in slot s+1 and the forward decision of slot s ends
  // in cycle 4s+4, so both are taken at phase 0 of the next slot. The degraded mark is taken in
  // the same cycle, the last one of the forward decision.
  localparam phase_t CELL_INFO_LOAD_PHASE = 2'd0;

  typedef logic [MEMBER_W-1:0] member_sel_t;
  typedef logic [GROUP_SEL_W-1:0] group_sel_t;

  route_t               route_s1_q;
  route_t               route_s2_q;
  word_t  [NGROUPS-1:0] group_word_d;
  word_t  [NGROUPS-1:0] group_word_s1_q;
  word_t                output_word_d;
  logic                 forward_s2;
  marks_t               marks_d;

  // Load stage 1 select a slot ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_s1_q <= '0;
    end else if (slot_phase == ROUTE_LOAD_PHASE) begin
      route_s1_q <= slot_xbar_route;
    end
  end

  // Load stage 2 select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_s2_q <= '0;
    end else if (slot_phase == ROUTE_S2_LOAD_PHASE) begin
      route_s2_q <= route_s1_q;
    end
  end

  // Mux members of each group
  always_comb begin
    for (int unsigned group = 0; group < NGROUPS; group++) begin
      group_word_d[group] = '0;
      for (int unsigned member = 0; member < GROUP_PORTS; member++) begin
        if (group * GROUP_PORTS + member < NPORTS &&
            route_s1_q.source[MEMBER_W-1:0] == member_sel_t'(member)) begin
          group_word_d[group] = rx_xbar_word[group*GROUP_PORTS+member];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    group_word_s1_q <= group_word_d;
  end

  // Mux groups
  if (NGROUPS > 1) begin : g_group_mux
    always_comb begin
      output_word_d = '0;
      for (int unsigned group = 0; group < NGROUPS; group++) begin
        if (route_s2_q.source[PORT_W-1:MEMBER_W] == group_sel_t'(group)) begin
          output_word_d = group_word_s1_q[group];
        end
      end
    end
  end else begin : g_single_group
    always_comb begin
      output_word_d = group_word_s1_q[0];
    end
  end

  always_ff @(posedge clk) begin
    xbar_tx_word <= output_word_d;
  end

  // Forward condition
  always_comb begin
    forward_s2 = slot_xbar_forward && route_s2_q.valid;
  end

  // Restamp marks of the source input
  always_comb begin
    marks_d = '0;
    for (int unsigned input_port = 0; input_port < NPORTS; input_port++) begin
      if (route_s2_q.source == port_t'(input_port)) begin
        marks_d.degraded  = fence_xbar_degraded[input_port];
        marks_d.pcs_error = rx_xbar_payload[input_port].pcs_error;
        marks_d.crc_error = rx_xbar_payload[input_port].crc_error;
      end
    end
  end

  // Cell information toward link_tx
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_tx_forward <= 1'b0;
      xbar_tx_source  <= '0;
      xbar_tx_class   <= '0;
      xbar_tx_marks   <= '0;
    end else if (slot_phase == CELL_INFO_LOAD_PHASE) begin
      xbar_tx_forward <= forward_s2;
      xbar_tx_source  <= route_s2_q.source;
      xbar_tx_class   <= route_s2_q.cls;
      xbar_tx_marks   <= marks_d;
    end
  end

endmodule
