// Link error window

module chx_link_rx_window
  import chx_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  window_t degrade_threshold,
    input  window_t clear_threshold,
    input  logic    window_cell,
    input  logic    window_cell_errored,
    output logic    window_degraded,
    output logic    window_bad,
    output logic    window_good
);

  localparam int unsigned CELL_COUNT_W = $clog2(WINDOW_CELLS);
  typedef logic [CELL_COUNT_W-1:0] cell_count_t;
  localparam cell_count_t CELL_COUNT_LAST = cell_count_t'(WINDOW_CELLS - 1);

  cell_count_t window_cells_q;
  window_t     window_errors_q;
  window_t     window_errors_total;
  logic        window_end;

  // Window totals including this cell
  always_comb begin
    window_errors_total = window_errors_q + window_t'(window_cell_errored);
    window_end          = window_cell && window_cells_q == CELL_COUNT_LAST;
  end

  // Cell and error counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_cells_q  <= '0;
      window_errors_q <= '0;
    end else if (window_end) begin
      window_cells_q  <= '0;
      window_errors_q <= '0;
    end else if (window_cell) begin
      window_cells_q  <= window_cells_q + 1'b1;
      window_errors_q <= window_errors_total;
    end
  end

  // Window verdicts, bad ahead of good when the thresholds overlap
  logic window_verdict_bad;
  logic window_verdict_good;

  always_comb begin
    window_verdict_bad  = window_errors_total >= degrade_threshold;
    window_verdict_good = !window_verdict_bad && window_errors_total <= clear_threshold;
  end

  // Degraded flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_degraded <= 1'b0;
    end else if (window_end) begin
      if (window_verdict_bad) begin
        window_degraded <= 1'b1;
      end else if (window_verdict_good) begin
        window_degraded <= 1'b0;
      end
    end
  end

  // Window-end pulses, in the cycle the flag takes the verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_bad  <= 1'b0;
      window_good <= 1'b0;
    end else begin
      window_bad  <= window_end && window_verdict_bad;
      window_good <= window_end && window_verdict_good;
    end
  end

endmodule
