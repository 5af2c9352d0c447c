// Transmit link checker

module chx_link_tx_checker
  import chx_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input phase_t slot_phase,
    input logic   commit_grant_strobe,
    input logic   pcs_tx_valid,
    input logic   pcs_tx_sop,
    input word_t  pcs_tx_data
);

  localparam phase_t SOP_PHASE = phase_t'(TX_PHASE);
  localparam phase_t GRANT_STROBE_PHASE = 2'd3;

  // The checker reads the type, source, class, marks and reserved fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  down_hdr_t header;
  /* verilator lint_on UNUSEDSIGNAL */

  // Header fields of the word on the pins
  always_comb begin
    header = down_hdr_t'(pcs_tx_data[HDR_FIELD_W-1:0]);
  end

  // Valid in every cycle out of reset
  assert property (@(posedge clk) disable iff (!rst_n) pcs_tx_valid |=> pcs_tx_valid)
  else $error("link_tx: pcs_tx_valid fell out of reset");

  // Start of cell on the slot grid
  assert property (@(posedge clk) disable iff (!rst_n)
      pcs_tx_sop |-> pcs_tx_valid && slot_phase == SOP_PHASE)
  else $error("link_tx: pcs_tx_sop at phase %0d", slot_phase);

  assert property (@(posedge clk) disable iff (!rst_n)
      pcs_tx_valid && slot_phase == SOP_PHASE |-> pcs_tx_sop)
  else $error("link_tx: no pcs_tx_sop at phase %0d", slot_phase);

  assert property (@(posedge clk) disable iff (!rst_n)
      pcs_tx_sop |=> !pcs_tx_sop [* 3] ##1 pcs_tx_sop)
  else $error("link_tx: pcs_tx_sop not every fourth cycle");

  // Header CRC-16 and reserved bits
  assert property (@(posedge clk) disable iff (!rst_n) pcs_tx_sop |-> header_crc_ok(
      pcs_tx_data[HDR_W-1:0]
  ))
  else $error("link_tx: header CRC-16 wrong, header %h", pcs_tx_data[HDR_W-1:0]);

  assert property (@(posedge clk) disable iff (!rst_n) pcs_tx_sop |-> header.reserved == '0)
  else $error("link_tx: reserved header bits %h", header.reserved);

  // Header type data or idle
  assert property (@(posedge clk) disable iff (!rst_n)
      pcs_tx_sop |-> header.cell_type inside {CELL_IDLE, CELL_DATA})
  else $error("link_tx: header type %0d", header.cell_type);

  // Idle cell: control-only header, zero payload
  assert property (@(posedge clk) disable iff (!rst_n)
      pcs_tx_sop && header.cell_type == CELL_IDLE |->
      header.source == '0 && header.cls == '0 && header.marks == '0)
  else
    $error(
        "link_tx: idle header with source %0d class %0d marks %b",
        header.source,
        header.cls,
        header.marks
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      pcs_tx_sop && header.cell_type == CELL_IDLE |->
      pcs_tx_data[WORD_W-1:HDR_W] == '0 ##1 pcs_tx_data == '0 ##1 pcs_tx_data == '0
      ##1 pcs_tx_data == '0)
  else $error("link_tx: idle cell with a nonzero payload");

  // Grant strobe on the slot grid
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_grant_strobe |-> slot_phase == GRANT_STROBE_PHASE)
  else $error("link_tx: grant strobe at phase %0d", slot_phase);

endmodule

bind chx_link_tx chx_link_tx_checker u_link_tx_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .slot_phase         (slot_phase),
    .commit_grant_strobe(commit_grant_strobe),
    .pcs_tx_valid       (pcs_tx_valid),
    .pcs_tx_sop         (pcs_tx_sop),
    .pcs_tx_data        (pcs_tx_data)
);
