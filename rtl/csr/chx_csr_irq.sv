// Register block interrupts

module chx_csr_irq
  import chx_csr_pkg::*;
#(
    parameter int unsigned NPORTS = 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [NPORTS-1:0] fence_csr_state_change,
    input  logic [NPORTS-1:0] fence_csr_degraded,
    input  logic [NPORTS-1:0] port_protocol_event,
    input  logic [NPORTS-1:0] port_saturated,
    input  logic              global_saturated,
    input  logic              status_write,
    input  logic              enable_write,
    input  logic [ IRQ_W-1:0] write_data,
    input  logic [ IRQ_W-1:0] write_lanes,
    output logic [ IRQ_W-1:0] irq_status_q,
    output logic [ IRQ_W-1:0] irq_enable_q,
    output logic              irq
);

  // Interrupt causes
  logic [IRQ_W-1:0] irq_cause;

  always_comb begin
    irq_cause[IRQ_STATE_CHANGE] = |fence_csr_state_change;
    irq_cause[IRQ_DEGRADED] = |fence_csr_degraded;
    irq_cause[IRQ_PROTOCOL_ERROR] = |port_protocol_event;
    irq_cause[IRQ_COUNTER_SATURATION] = |port_saturated || global_saturated;
  end

  // Write-one-to-clear status and byte-lane enable writes
  logic [IRQ_W-1:0] irq_status_clear;
  logic [IRQ_W-1:0] irq_enable_write;

  always_comb begin
    irq_status_clear = status_write ? write_data & write_lanes : '0;
    irq_enable_write = (irq_enable_q & ~write_lanes) | (write_data & write_lanes);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (irq_cause != '0 || irq_status_clear != '0) begin
      irq_status_q <= (irq_status_q & ~irq_status_clear) | irq_cause;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (enable_write) begin
      irq_enable_q <= irq_enable_write;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

endmodule
