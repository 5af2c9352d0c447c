// Receive link

module chx_link_rx
  import chx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  phase_t                     slot_phase,
    // Only the window thresholds of the shared configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       pcs_rx_valid,
    input  logic                       pcs_rx_sop,
    input  logic                       pcs_rx_error,
    input  logic                       pcs_rx_link_up,
    input  word_t                      pcs_rx_data,
    output word_t                      rx_xbar_word,
    output rx_payload_t                rx_xbar_payload,
    output rx_cell_t                   rx_slot_cell,
    output report_t                    rx_track_report_a,
    output report_t                    rx_track_report_b,
    output logic                       rx_credit_freed_valid,
    output credit_t     [NCLASSES-1:0] rx_credit_freed,
    output rx_link_t                   rx_fence_link,
    output rx_events_t                 rx_csr_events
);

  localparam int unsigned WORD_INDEX_W = $clog2(CELL_WORDS);
  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  localparam word_index_t WORD_FIRST = '0;
  localparam word_index_t WORD_LAST = word_index_t'(CELL_WORDS - 1);
  localparam phase_t PHASE_LAST = phase_t'(CELL_WORDS - 1);

  localparam int unsigned FRAMING_COUNT_W = $clog2(FRAMING_LOSS_SLOTS + 1);
  localparam int unsigned HDR_COUNT_W = $clog2(HDR_LOSS_SLOTS + 1);
  typedef logic [FRAMING_COUNT_W-1:0] framing_count_t;
  typedef logic [HDR_COUNT_W-1:0] hdr_count_t;
  localparam framing_count_t FRAMING_LOSS_COUNT = framing_count_t'(FRAMING_LOSS_SLOTS);

  // A framing error can end in every cycle of a slot
  localparam int unsigned FRAMING_EVENTS_W = $clog2(CELL_WORDS + 1);
  typedef logic [FRAMING_EVENTS_W-1:0] framing_events_t;
  localparam hdr_count_t HDR_LOSS_COUNT = hdr_count_t'(HDR_LOSS_SLOTS);

  // Pins
  logic pin_word;
  logic pin_sop;

  // Delineation
  logic frame_active_q;
  word_index_t frame_index_q;
  logic frame_pending_q;
  logic frame_presented_q;
  logic frame_header_pcs_q;
  logic frame_word;
  logic frame_cut;
  logic frame_framing_error;

  // Arrival register and one-cell buffer
  word_t arrival_word_q;
  logic arrival_in_cell_q;
  word_index_t arrival_index_q;
  logic arrival_pcs_q;
  word_t [CELL_WORDS-1:0] cell_buffer_q;

  // Slot boundary
  logic slot_boundary;
  logic cell_enters;
  logic header_bypass;
  logic [HDR_W-1:0] entry_header;
  // Reserved header bits are carried but never read
  /* verilator lint_off UNUSEDSIGNAL */
  up_hdr_t entry_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic header_crc_good;
  logic header_type_ok;
  logic header_ok;
  logic header_good;

  // Slot state
  logic slot_bypass_q;
  logic slot_header_pcs_q;
  logic slot_cut_q;
  word_index_t slot_cut_index_q;
  word_index_t load_index;
  logic load_word;
  logic load_bypass;

  // Payload checks
  logic payload_pcs_run_q;
  logic payload_pcs_done_q;
  logic crc_check_done;
  logic crc_check_mismatch;
  logic crc_mismatch_q;
  logic slot_crc_mismatch;
  logic slot_data_cell;
  rx_payload_t payload_verdict;

  // Link status
  logic sop_seen_q;
  framing_count_t missing_slots_q;
  framing_count_t missing_slots_next;
  hdr_count_t header_bad_run_q;
  hdr_count_t header_bad_run_next;
  logic window_degraded;
  logic window_bad;
  logic window_good;
  logic window_bad_seen_q;
  logic window_good_seen_q;

  // Events
  framing_events_t framing_seen_q;
  framing_events_t framing_slot_count;
  framing_events_t framing_backlog_q;
  rx_events_t slot_events;

  // Qualify the pins
  always_comb begin
    pin_word = pcs_rx_link_up && pcs_rx_valid;
    pin_sop  = pin_word && pcs_rx_sop;
  end

  // Classify the word on the pins
  always_comb begin
    frame_word          = frame_active_q && pin_word && !pcs_rx_sop;
    frame_cut           = frame_active_q && (!pin_word || pcs_rx_sop);
    // Losing link_up ends the cell without a framing error
    frame_framing_error = frame_cut && pcs_rx_link_up;
    slot_boundary       = slot_phase == PHASE_LAST;
    cell_enters         = slot_boundary && frame_pending_q && !frame_cut;
  end

  // Track the cell on the pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active_q <= 1'b0;
      frame_index_q  <= WORD_FIRST;
    end else if (pin_sop) begin
      frame_active_q <= 1'b1;
      frame_index_q  <= WORD_FIRST + 1'b1;
    end else if (frame_word) begin
      frame_active_q <= frame_index_q != WORD_LAST;
      frame_index_q  <= frame_index_q + 1'b1;
    end else if (frame_cut) begin
      frame_active_q <= 1'b0;
    end
  end

  // Cell waiting for its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pending_q    <= 1'b0;
      frame_presented_q  <= 1'b0;
      frame_header_pcs_q <= 1'b0;
    end else if (pin_sop) begin
      frame_pending_q    <= 1'b1;
      frame_presented_q  <= 1'b0;
      frame_header_pcs_q <= pcs_rx_error;
    end else if (cell_enters) begin
      frame_pending_q   <= 1'b0;
      frame_presented_q <= 1'b1;
    end else if (frame_cut) begin
      frame_pending_q <= 1'b0;
    end
  end

  // Register the arriving word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_in_cell_q <= 1'b0;
      arrival_index_q   <= WORD_FIRST;
      arrival_pcs_q     <= 1'b0;
    end else begin
      arrival_in_cell_q <= pin_sop || frame_word;
      arrival_index_q   <= pin_sop ? WORD_FIRST : frame_index_q;
      arrival_pcs_q     <= pcs_rx_error;
    end
  end

  always_ff @(posedge clk) begin
    if (pin_word) begin
      arrival_word_q <= pcs_rx_data;
    end
  end

  // Store each word by its index
  for (genvar word_index = 0; word_index < CELL_WORDS; word_index++) begin : g_buffer
    always_ff @(posedge clk) begin
      if (arrival_in_cell_q && arrival_index_q == word_index_t'(word_index)) begin
        cell_buffer_q[word_index] <= arrival_word_q;
      end
    end
  end

  // Header of the entering cell
  always_comb begin
    // At a boundary where a cell enters, the arrival register holds one of its words. Word 0
    // there means a cell at phase 2 whose header has not reached the buffer yet.
    header_bypass = arrival_index_q == WORD_FIRST;
    entry_header = header_bypass ? arrival_word_q[HDR_W-1:0] : cell_buffer_q[WORD_FIRST][HDR_W-1:0];
    entry_fields = up_hdr_t'(entry_header[HDR_FIELD_W-1:0]);
  end

  chx_link_rx_crc16 u_crc16 (
      .header         (entry_header),
      .header_crc_good(header_crc_good)
  );

  // Header check
  always_comb begin
    header_type_ok = entry_fields.cell_type == CELL_IDLE || entry_fields.cell_type == CELL_DATA;
    header_ok      = header_crc_good && !frame_header_pcs_q && header_type_ok;
    header_good    = cell_enters && header_ok;
  end

  // Slot cell and header fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_slot_cell          <= '0;
      rx_track_report_a     <= '0;
      rx_track_report_b     <= '0;
      rx_credit_freed_valid <= 1'b0;
      rx_credit_freed       <= '0;
    end else if (slot_boundary) begin
      rx_slot_cell          <= '0;
      rx_track_report_a     <= '0;
      rx_track_report_b     <= '0;
      rx_credit_freed_valid <= header_good;
      rx_credit_freed       <= '0;
      if (cell_enters) begin
        rx_slot_cell.present   <= 1'b1;
        rx_slot_cell.header_ok <= header_ok;
        rx_slot_cell.cell_type <= entry_fields.cell_type;
        rx_slot_cell.dest      <= entry_fields.dest;
        rx_slot_cell.cls       <= entry_fields.cls;
        rx_slot_cell.stamp     <= entry_fields.stamp;
      end
      if (header_good) begin
        rx_track_report_a <= entry_fields.report_a;
        rx_track_report_b <= entry_fields.report_b;
        rx_credit_freed   <= entry_fields.freed;
      end
    end
  end

  // Slot word source and PCS flag of word 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bypass_q     <= 1'b0;
      slot_header_pcs_q <= 1'b0;
    end else if (slot_boundary) begin
      slot_bypass_q     <= header_bypass;
      slot_header_pcs_q <= cell_enters && frame_header_pcs_q;
    end
  end

  // Words lost to a framing error after the cell entered its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cut_q       <= 1'b0;
      slot_cut_index_q <= WORD_FIRST;
    end else if (slot_boundary) begin
      slot_cut_q       <= 1'b0;
      slot_cut_index_q <= WORD_FIRST;
    end else if (frame_cut && frame_presented_q) begin
      slot_cut_q       <= 1'b1;
      slot_cut_index_q <= frame_index_q;
    end
  end

  // Select the word for the next cycle
  always_comb begin
    load_index = word_index_t'(slot_phase + 1'b1);
    if (slot_boundary) begin
      load_word   = cell_enters;
      load_bypass = header_bypass;
    end else begin
      load_word   = rx_slot_cell.present && !(slot_cut_q && load_index >= slot_cut_index_q);
      load_bypass = slot_bypass_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_xbar_word <= '0;
    end else if (!load_word) begin
      rx_xbar_word <= '0;
    end else if (load_bypass) begin
      rx_xbar_word <= arrival_word_q;
    end else begin
      rx_xbar_word <= cell_buffer_q[load_index];
    end
  end

  // CRC-32 over the words of each cell in arrival order
  chx_link_rx_crc32 u_crc32 (
      .clk               (clk),
      .rst_n             (rst_n),
      .cell_word_valid   (arrival_in_cell_q),
      .cell_word_index   (arrival_index_q),
      .cell_word         (arrival_word_q),
      .crc_check_done    (crc_check_done),
      .crc_check_mismatch(crc_check_mismatch)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_mismatch_q <= 1'b0;
    end else if (crc_check_done) begin
      crc_mismatch_q <= crc_check_mismatch;
    end
  end

  // PCS flags of words 1 to 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_pcs_run_q  <= 1'b0;
      payload_pcs_done_q <= 1'b0;
    end else if (arrival_in_cell_q) begin
      payload_pcs_run_q <= arrival_index_q != WORD_FIRST && (payload_pcs_run_q || arrival_pcs_q);
      // Take the flags at a late cut too, from the words before it. At phase 1 the next cell's word 0
      // clears the run before the slot ends, so the run cannot wait for the boundary.
      if (arrival_index_q == WORD_LAST || (frame_cut && frame_presented_q)) begin
        payload_pcs_done_q <= payload_pcs_run_q || arrival_pcs_q;
      end
    end
  end

  // Payload verdict of the slot cell
  always_comb begin
    // The last word of a cell at phase 2 is checked in the cycle of the slot boundary
    slot_crc_mismatch = crc_check_done ? crc_check_mismatch : crc_mismatch_q;
    slot_data_cell = rx_slot_cell.present && rx_slot_cell.header_ok &&
        rx_slot_cell.cell_type == CELL_DATA;
    payload_verdict.crc_error = slot_data_cell && (slot_cut_q || slot_crc_mismatch);
    payload_verdict.pcs_error = slot_data_cell && (slot_cut_q || payload_pcs_done_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_xbar_payload <= '0;
    end else if (slot_boundary) begin
      rx_xbar_payload <= payload_verdict;
    end
  end

  // Start-of-cell seen in the cycles that feed one slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sop_seen_q <= 1'b0;
    end else if (slot_boundary) begin
      sop_seen_q <= pin_sop;
    end else begin
      sop_seen_q <= sop_seen_q || pin_sop;
    end
  end

  // Consecutive slots without a start-of-cell
  always_comb begin
    if (!pcs_rx_link_up || sop_seen_q) begin
      missing_slots_next = '0;
    end else if (missing_slots_q == FRAMING_LOSS_COUNT) begin
      missing_slots_next = missing_slots_q;
    end else begin
      missing_slots_next = missing_slots_q + 1'b1;
    end
  end

  // Consecutive slots without a good header
  always_comb begin
    if (!pcs_rx_link_up || header_good) begin
      header_bad_run_next = '0;
    end else if (header_bad_run_q == HDR_LOSS_COUNT) begin
      header_bad_run_next = header_bad_run_q;
    end else begin
      header_bad_run_next = header_bad_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_slots_q  <= '0;
      header_bad_run_q <= '0;
    end else if (slot_boundary) begin
      missing_slots_q  <= missing_slots_next;
      header_bad_run_q <= header_bad_run_next;
    end
  end

  // Link status of the slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_fence_link <= '0;
    end else if (slot_boundary) begin
      rx_fence_link.link_up      <= pcs_rx_link_up;
      rx_fence_link.good_header  <= header_good;
      rx_fence_link.framing_lost <= pcs_rx_link_up && missing_slots_next == FRAMING_LOSS_COUNT;
      rx_fence_link.header_lost  <= header_bad_run_next == HDR_LOSS_COUNT;
      rx_fence_link.degraded     <= window_degraded;
      rx_fence_link.window_bad   <= window_bad_seen_q || window_bad;
      rx_fence_link.window_good  <= window_good_seen_q || window_good;
    end
  end

  // Hold the window-end pulses until the slot boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_bad_seen_q  <= 1'b0;
      window_good_seen_q <= 1'b0;
    end else if (slot_boundary) begin
      window_bad_seen_q  <= 1'b0;
      window_good_seen_q <= 1'b0;
    end else begin
      window_bad_seen_q  <= window_bad_seen_q || window_bad;
      window_good_seen_q <= window_good_seen_q || window_good;
    end
  end

  // Framing errors since the last slot boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_seen_q <= '0;
    end else if (slot_boundary) begin
      framing_seen_q <= '0;
    end else if (frame_framing_error) begin
      framing_seen_q <= framing_seen_q + 1'b1;
    end
  end

  always_comb begin
    framing_slot_count = framing_seen_q + framing_events_t'(frame_framing_error);
  end

  // Counter events of the slot cell
  always_comb begin
    slot_events.cell_received = rx_slot_cell.present;
    // A cell cut after its slot began is counted as a framing error only
    slot_events.header_error = rx_slot_cell.present && !rx_slot_cell.header_ok && !slot_cut_q;
    slot_events.framing_error = framing_slot_count != '0;
    slot_events.payload_error = payload_verdict.crc_error || payload_verdict.pcs_error;
    slot_events.pcs_error = rx_slot_cell.present && (slot_header_pcs_q || payload_pcs_done_q);
  end

  // Pulse the framing errors beyond the first at phases 1 to 3, one a cycle. A slot can end up to
  // four fragments, and every one must reach the counter and the window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_backlog_q <= '0;
    end else if (slot_boundary) begin
      framing_backlog_q <= framing_slot_count - framing_events_t'(slot_events.framing_error);
    end else if (framing_backlog_q != '0) begin
      framing_backlog_q <= framing_backlog_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_csr_events <= '0;
    end else if (slot_boundary) begin
      rx_csr_events <= slot_events;
    end else begin
      rx_csr_events <= '0;
      rx_csr_events.framing_error <= framing_backlog_q != '0;
    end
  end

  // Error window
  chx_link_rx_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .degrade_threshold(cfg.degrade_threshold),
      .clear_threshold(cfg.clear_threshold),
      .window_cell(rx_csr_events.cell_received || rx_csr_events.framing_error),
      .window_cell_errored(rx_csr_events.header_error || rx_csr_events.payload_error ||
                           rx_csr_events.framing_error),
      .window_degraded(window_degraded),
      .window_bad(window_bad),
      .window_good(window_good)
  );

endmodule
