// Churu-XBAR register block definitions

package chx_csr_pkg;

  import chx_pkg::*;

  typedef logic [CNT_W-1:0] counter_t;

  // Per-port counters in address order from the first counter offset
  typedef enum int unsigned {
    PORT_CELLS_RX,
    PORT_FORWARDED,
    PORT_HEADER_ERRORS,
    PORT_MISMATCHES,
    PORT_UNEXPECTED,
    PORT_EMPTY_SLOTS,
    PORT_PAYLOAD_ERRORS,
    PORT_FRAMING_ERRORS,
    PORT_FENCED,
    PORT_PCS_ERRORS,
    PORT_PROTOCOL_ERRORS,
    PORT_RECONCILES,
    PORT_DROPPED_EDGES,
    PORT_HEADER_LOSSES,
    PORT_COUNTERS
  } port_counter_e;

  // Index of a per-port counter
  typedef logic [$clog2(PORT_COUNTERS)-1:0] counter_sel_t;

  typedef enum int unsigned {
    GLOBAL_MATCHINGS,
    GLOBAL_CONVERGED,
    GLOBAL_PRICE_SATURATIONS,
    GLOBAL_COUNTERS
  } global_counter_e;

  // A protocol-error count takes three simultaneous events
  localparam int unsigned EVENT_W = 2;
  typedef logic [EVENT_W-1:0] event_count_t;

  // Interrupt causes
  localparam int unsigned IRQ_STATE_CHANGE = 0;
  localparam int unsigned IRQ_DEGRADED = 1;
  localparam int unsigned IRQ_PROTOCOL_ERROR = 2;
  localparam int unsigned IRQ_COUNTER_SATURATION = 3;
  localparam int unsigned IRQ_W = 4;

endpackage
