// Gate-level reset from unknown state

`timescale 1ns / 1ps

module chx_gate_reset_tb;
  import chx_pkg::*;

  localparam int unsigned NPORTS = 8;
  localparam real CLOCK_HALF_NS = 1.0415;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RUN_CYCLES = 400;

  logic clk;
  logic rst_n;
  logic [NPORTS-1:0] pcs_rx_valid;
  logic [NPORTS-1:0] pcs_rx_sop;
  logic [NPORTS-1:0] pcs_rx_error;
  logic [NPORTS-1:0] pcs_rx_link_up;
  logic [NPORTS*WORD_W-1:0] pcs_rx_data;
  logic [NPORTS-1:0] pcs_tx_valid;
  logic [NPORTS-1:0] pcs_tx_sop;
  logic [NPORTS*WORD_W-1:0] pcs_tx_data;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_STRB_W-1:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic trace_valid;
  logic [SLOT_W-1:0] trace_slot;
  logic [CTX_W-1:0] trace_context;
  logic trace_converged;
  logic [WEIGHT_W-1:0] trace_epsilon;
  logic [NPORTS-1:0] trace_match_valid;
  logic [NPORTS*PORT_W-1:0] trace_match_output;
  logic [MATCH_WEIGHT_W-1:0] trace_match_weight;
  logic [NPORTS-1:0] trace_grant_valid;
  logic [NPORTS*PORT_W-1:0] trace_grant_output;
  logic [NPORTS*CLASS_W-1:0] trace_grant_class;

  chx_top_8p u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .pcs_rx_valid      (pcs_rx_valid),
      .pcs_rx_sop        (pcs_rx_sop),
      .pcs_rx_error      (pcs_rx_error),
      .pcs_rx_link_up    (pcs_rx_link_up),
      .pcs_rx_data       (pcs_rx_data),
      .pcs_tx_valid      (pcs_tx_valid),
      .pcs_tx_sop        (pcs_tx_sop),
      .pcs_tx_data       (pcs_tx_data),
      .apb_paddr         (apb_paddr),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .trace_valid       (trace_valid),
      .trace_slot        (trace_slot),
      .trace_context     (trace_context),
      .trace_converged   (trace_converged),
      .trace_epsilon     (trace_epsilon),
      .trace_match_valid (trace_match_valid),
      .trace_match_output(trace_match_output),
      .trace_match_weight(trace_match_weight),
      .trace_grant_valid (trace_grant_valid),
      .trace_grant_output(trace_grant_output),
      .trace_grant_class (trace_grant_class)
  );

  // Control outputs that must be known
  logic [2*NPORTS+3:0] control;

  assign control = {pcs_tx_valid, pcs_tx_sop, apb_pready, apb_pslverr, irq, trace_valid};

  // Free-running clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_NS) clk = ~clk;
  end

  int unsigned errors;
  int unsigned cycle;
  int skip_reset;

  // Report each unknown control bit by name
  task automatic check_known(input string when);
    if (!$isunknown(control)) begin
      return;
    end
    errors++;
    if (errors > 20) begin
      return;
    end
    $display("gate reset: %s cycle %0d: pcs_tx_valid %b pcs_tx_sop %b", when, cycle, pcs_tx_valid,
             pcs_tx_sop);
    $display("gate reset:   apb_pready %b apb_pslverr %b irq %b trace_valid %b", apb_pready,
             apb_pslverr, irq, trace_valid);
  endtask

  initial begin
    errors = 0;
    skip_reset = 0;
    void'($value$plusargs("skip_reset=%d", skip_reset));

    // Hold every input idle and leave the netlist in its unknown start state
    rst_n = skip_reset != 0 ? 1'b1 : 1'b0;
    pcs_rx_valid = '0;
    pcs_rx_sop = '0;
    pcs_rx_error = '0;
    pcs_rx_link_up = '0;
    pcs_rx_data = '0;
    apb_paddr = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;

    // Announce the run
    if (skip_reset != 0) begin
      $display("gate reset: control run, reset never asserted");
    end else begin
      $display("gate reset: reset asserted for %0d cycles", RESET_CYCLES);
    end

    // Check the last reset cycles
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= RESET_CYCLES / 2) begin
        check_known("in reset");
      end
    end

    // Release the reset and check every cycle after it
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate reset: released, checking %0d cycles", RUN_CYCLES);
    for (cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset");
      if (cycle % 100 == 99) begin
        $display("gate reset: %0d cycles after release, %0d unknown samples so far", cycle + 1,
                 errors);
      end
    end

    if (errors == 0) begin
      $display("gate reset: PASS, every control output known during and after reset");
    end else begin
      $display("gate reset: FAIL, %0d samples with an unknown control output", errors);
    end
    $finish;
  end

endmodule
