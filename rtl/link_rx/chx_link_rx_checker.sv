// Receive link assertions

// Assertions sample the asynchronous reset as their disable condition
// verilator lint_off SYNCASYNCNET
module chx_link_rx_checker
  import chx_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input phase_t                     slot_phase,
    input word_t                      rx_xbar_word,
    input rx_payload_t                rx_xbar_payload,
    input rx_cell_t                   rx_slot_cell,
    input report_t                    rx_track_report_a,
    input report_t                    rx_track_report_b,
    input logic                       rx_credit_freed_valid,
    input credit_t     [NCLASSES-1:0] rx_credit_freed,
    input rx_link_t                   rx_fence_link,
    input rx_events_t                 rx_csr_events,
    input logic                       slot_boundary,
    input logic                       cell_enters,
    input logic        [   HDR_W-1:0] entry_header,
    input logic                       header_crc_good,
    input logic                       frame_active_q,
    input logic                       frame_presented_q,
    input logic                       pcs_rx_valid,
    input logic                       pcs_rx_sop,
    input logic                       pcs_rx_error,
    input logic                       pcs_rx_link_up,
    // Only the header of the receive word is read
    /* verilator lint_off UNUSEDSIGNAL */
    input word_t                      pcs_rx_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam phase_t PHASE_FIRST = '0;
  localparam int unsigned SLOT_CYCLES = CELL_WORDS;
  localparam int unsigned WORD_INDEX_W = $clog2(CELL_WORDS);
  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  localparam word_index_t WORD_LAST = word_index_t'(CELL_WORDS - 1);

  logic              slot_history_valid_q;
  phase_t            cycles_since_reset_q;

  logic              pin_word;
  logic              pin_sop;
  logic              pin_cut;
  // Only the cell type of the header fields is read
  /* verilator lint_off UNUSEDSIGNAL */
  up_hdr_t           pin_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              pin_header_ok;
  logic              pin_active_q;
  word_index_t       pin_words_q;
  logic              pin_pending_q;
  logic              pin_header_ok_q;
  logic              pin_cell_enters;
  logic              pin_good_header;
  logic              pin_slot_lost;
  logic        [1:0] lost_history_q;
  logic              frame_flag_q;
  logic              slot_flag_q;
  logic              pcs_event_expected_q;

  // Mark when the previous slot is in the sampled history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset_q <= '0;
      slot_history_valid_q <= 1'b0;
    end else if (!slot_history_valid_q) begin
      cycles_since_reset_q <= cycles_since_reset_q + 1'b1;
      slot_history_valid_q <= cycles_since_reset_q == phase_t'(SLOT_CYCLES - 1);
    end
  end

  // Judge the header on the pins
  always_comb begin
    pin_word = pcs_rx_link_up && pcs_rx_valid;
    pin_sop = pin_word && pcs_rx_sop;
    pin_cut = pin_active_q && (!pin_word || pcs_rx_sop);
    pin_fields = up_hdr_t'(pcs_rx_data[HDR_FIELD_W-1:0]);
    pin_header_ok = header_crc_ok(pcs_rx_data[HDR_W-1:0]) && !pcs_rx_error &&
        (pin_fields.cell_type == CELL_IDLE || pin_fields.cell_type == CELL_DATA);
  end

  // Follow each cell on the pins up to its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_active_q    <= 1'b0;
      pin_words_q     <= '0;
      pin_pending_q   <= 1'b0;
      pin_header_ok_q <= 1'b0;
    end else if (pin_sop) begin
      pin_active_q    <= 1'b1;
      pin_words_q     <= word_index_t'(1);
      pin_pending_q   <= 1'b1;
      pin_header_ok_q <= pin_header_ok;
    end else begin
      if (pin_active_q) begin
        pin_active_q <= pin_word && pin_words_q != WORD_LAST;
        pin_words_q  <= pin_words_q + 1'b1;
      end
      if (pin_cut || slot_boundary) begin
        pin_pending_q <= 1'b0;
      end
    end
  end

  // Slots without a good header seen from the pins
  always_comb begin
    pin_cell_enters = slot_boundary && pin_pending_q && !pin_cut;
    pin_good_header = pin_cell_enters && pin_header_ok_q;
    pin_slot_lost   = pcs_rx_link_up && !pin_good_header;
  end

  // Keep the last two slots of the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_history_q <= '0;
    end else if (slot_boundary) begin
      lost_history_q <= pin_slot_lost ? {lost_history_q[0], 1'b1} : 2'b00;
    end
  end

  // PCS flags on the words each slot cell delivered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_flag_q         <= 1'b0;
      slot_flag_q          <= 1'b0;
      pcs_event_expected_q <= 1'b0;
    end else begin
      if (pin_word && pcs_rx_sop) begin
        frame_flag_q <= pcs_rx_error;
      end else if (frame_active_q && pin_word) begin
        frame_flag_q <= frame_flag_q || pcs_rx_error;
      end
      if (slot_boundary) begin
        slot_flag_q <= cell_enters && (frame_flag_q || (frame_active_q && pin_word && !pcs_rx_sop &&
            pcs_rx_error));
        pcs_event_expected_q <= rx_slot_cell.present && slot_flag_q;
      end else if (frame_presented_q && frame_active_q && pin_word && !pcs_rx_sop) begin
        slot_flag_q <= slot_flag_q || pcs_rx_error;
      end
    end
  end

  // Words only for an aligned cell
  assert_word_zero_without_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_slot_cell.present |-> rx_xbar_word == '0)
  else $error("link_rx: word %0h on rx_xbar_word in a slot without a cell", rx_xbar_word);

  // Slot fields only for a present cell
  assert_cell_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_slot_cell.present |-> rx_slot_cell == '0)
  else $error("link_rx: rx_slot_cell %0h without present", rx_slot_cell);

  // Reports and freed counts only from a good header
  assert_report_a_good_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_track_report_a.valid |-> rx_slot_cell.present && rx_slot_cell.header_ok)
  else $error("link_rx: report A valid without a good header");

  assert_report_b_good_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_track_report_b.valid |-> rx_slot_cell.present && rx_slot_cell.header_ok)
  else $error("link_rx: report B valid without a good header");

  assert_freed_good_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_credit_freed_valid == (rx_slot_cell.present && rx_slot_cell.header_ok))
  else $error("link_rx: freed valid %0b disagrees with the slot header", rx_credit_freed_valid);

  assert_link_good_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_fence_link.good_header == (rx_slot_cell.present && rx_slot_cell.header_ok))
  else $error("link_rx: good_header %0b disagrees with the slot header", rx_fence_link.good_header);

  // Slot outputs change only at the slot boundary
  assert_slot_outputs_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_phase != PHASE_FIRST |-> $stable(
      rx_slot_cell
  ) && $stable(
      rx_track_report_a
  ) && $stable(
      rx_track_report_b
  ) && $stable(
      rx_credit_freed_valid
  ) && $stable(
      rx_credit_freed
  ) && $stable(
      rx_fence_link
  ) && $stable(
      rx_xbar_payload
  ))
  else $error("link_rx: slot output changed at phase %0d", slot_phase);

  // Payload verdict only for a present data cell with a good header in the previous slot
  assert_payload_verdict_data_cell :
  assert property (@(posedge clk) disable iff (!rst_n || !slot_history_valid_q)
      rx_xbar_payload != '0 |->
          $past(
      rx_slot_cell.present, SLOT_CYCLES
  ) && $past(
      rx_slot_cell.header_ok, SLOT_CYCLES
  ) && $past(
      rx_slot_cell.cell_type, SLOT_CYCLES
  ) == CELL_DATA)
  else $error("link_rx: payload verdict %0b without a data cell", rx_xbar_payload);

  // Cell events once a slot
  assert_events_at_phase_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      {rx_csr_events.cell_received, rx_csr_events.header_error, rx_csr_events.payload_error,
       rx_csr_events.pcs_error} != '0 |-> slot_phase == PHASE_FIRST)
  else $error("link_rx: events %0b at phase %0d", rx_csr_events, slot_phase);

  // Extra framing pulses follow the first without a gap
  assert_framing_pulses_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_csr_events.framing_error && slot_phase != PHASE_FIRST |-> $past(
      rx_csr_events.framing_error
  ))
  else $error("link_rx: framing pulse at phase %0d after a cycle without one", slot_phase);

  // Parallel CRC-16 equals the package function
  assert_header_crc_matches_package :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_enters |-> header_crc_good == header_crc_ok(
      entry_header
  ))
  else
    $error(
        "link_rx: CRC-16 verdict %0b, package says %0b on header %0h",
        header_crc_good,
        header_crc_ok(
            entry_header
        ),
        entry_header
    );

  // Cell entry and good header agree with the pins
  assert_cell_entry_from_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_boundary |-> cell_enters == pin_cell_enters)
  else $error("link_rx: cell_enters %0b, the pins say %0b", cell_enters, pin_cell_enters);

  assert_good_header_from_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_boundary |=> rx_fence_link.good_header == $past(
      pin_good_header
  ))
  else
    $error(
        "link_rx: good_header %0b disagrees with the header on the pins", rx_fence_link.good_header
    );

  // Three slots without a good header take the header down
  assert_header_lost_after_three :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_boundary && pin_slot_lost && lost_history_q == 2'b11 |=> rx_fence_link.header_lost)
  else $error("link_rx: three slots without a good header and no header_lost");

  // Fewer than three leave the header up
  assert_header_lost_not_before_three :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_boundary && pin_slot_lost && lost_history_q != 2'b11 |=> !rx_fence_link.header_lost)
  else $error("link_rx: header_lost before three slots without a good header");

  // A good header or a link loss ends the run
  assert_header_lost_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_boundary && !pin_slot_lost |=> !rx_fence_link.header_lost)
  else $error("link_rx: header_lost after a good header or with the link down");

  // PCS event from the flags of the words the slot cell delivered
  assert_pcs_event_from_delivered_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_phase == PHASE_FIRST |-> rx_csr_events.pcs_error == pcs_event_expected_q)
  else
    $error(
        "link_rx: pcs_error %0b, the words of the slot cell say %0b",
        rx_csr_events.pcs_error,
        pcs_event_expected_q
    );

  // A cell that entered its slot ends before the next boundary
  assert_presented_cell_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_boundary |-> !(frame_active_q && frame_presented_q))
  else $error("link_rx: a presented cell still receives words at the slot boundary");

endmodule

bind chx_link_rx chx_link_rx_checker u_checker (.*);
