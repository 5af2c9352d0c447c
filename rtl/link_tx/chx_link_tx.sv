// Transmit link

module chx_link_tx
  import chx_pkg::*;
(
    input  logic                        clk,
    // The bound checker samples rst_n in its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  phase_t                      slot_phase,
    // The grant stamp keeps only the low STAMP_W bits of the slot count.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                       slot_count,
    /* verilator lint_on UNUSEDSIGNAL */
    // The link reads the loop latency only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                        cfg,
    // The header bytes of word 0 are rebuilt here, so the crossbar's copy is dropped.
    input  word_t                       xbar_tx_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        xbar_tx_forward,
    input  port_t                       xbar_tx_source,
    input  class_t                      xbar_tx_class,
    input  marks_t                      xbar_tx_marks,
    input  grant_t                      commit_tx_grant,
    input  logic                        commit_grant_strobe,
    input  credit_t      [NCLASSES-1:0] credit_tx_delivered,
    input  credit_t      [NCLASSES-1:0] credit_tx_freed,
    input  fence_state_e                fence_tx_state,
    output logic                        pcs_tx_valid,
    output logic                        pcs_tx_sop,
    output word_t                       pcs_tx_data
);

  // Slot phases
  localparam phase_t XBAR_WORD0_PHASE = 2'd2;
  localparam phase_t HEADER_LOAD_PHASE = 2'd1;
  localparam phase_t GRANT_STROBE_PHASE = 2'd3;
  localparam phase_t SOP_LOAD_PHASE = phase_t'(TX_PHASE - 1);
  localparam int unsigned BYTE_W = WORD_W / WORD_BYTES;

  typedef logic [PHASE_W-1:0] word_index_t;
  typedef logic [HDR_FIELD_W-1:0] header_fields_t;
  typedef header_fields_t [CRC16_W-1:0] crc_matrix_t;

  // CRC-16 as a parity matrix over the header fields
  // Each check bit is the parity of a fixed set of field bits. A reduction XOR per check bit
  // synthesizes to a balanced tree, where the bit-serial crc16_header maps to a chain of about 30
  // XOR gates that misses the cycle.
  function automatic crc_matrix_t crc16_matrix();
    crc_matrix_t matrix;
    logic [CRC16_W-1:0] column;
    for (int unsigned field_bit = 0; field_bit < HDR_FIELD_W; field_bit++) begin
      column = crc16_header(header_fields_t'(1) << field_bit) ^ crc16_header('0);
      for (int unsigned check_bit = 0; check_bit < CRC16_W; check_bit++) begin
        matrix[check_bit][field_bit] = column[check_bit];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CRC16_MATRIX = crc16_matrix();
  localparam logic [CRC16_W-1:0] CRC16_OF_ZERO = crc16_header('0);

  word_index_t buffer_index;
  logic [WORD_W-1:HDR_W] head_payload_q;
  word_t [CELL_WORDS-1:1] tail_word_q;
  logic grant_strobed_q;
  grant_field_t grant_field;
  down_hdr_t header_d;
  down_hdr_t header_q;
  logic [CRC16_W-1:0] header_crc;
  word_t payload_word;
  logic cell_started_q;
  word_t tx_word_d;

  // Buffer entry of the current word
  // The entry read for the output register is the one written in this cycle, so every word
  // leaves exactly one slot after it arrives and no entry is read after it is overwritten.
  always_comb begin
    buffer_index = word_index_t'(slot_phase - XBAR_WORD0_PHASE);
  end

  // One-cell buffer, payload of word 0
  always_ff @(posedge clk) begin
    if (buffer_index == '0) begin
      head_payload_q <= xbar_tx_word[WORD_W-1:HDR_W];
    end
  end

  // One-cell buffer, words 1 to 3
  always_ff @(posedge clk) begin
    for (int unsigned word = 1; word < CELL_WORDS; word++) begin
      if (buffer_index == word_index_t'(word)) begin
        tail_word_q[word] <= xbar_tx_word;
      end
    end
  end

  // Grant of this tx slot
  // commit holds its grant until the next strobe, so a slot without a strobe sends no grant
  // rather than repeating the last one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_strobed_q <= 1'b0;
    end else if (slot_phase == GRANT_STROBE_PHASE) begin
      grant_strobed_q <= commit_grant_strobe;
    end
  end

  always_comb begin
    grant_field = '0;
    if (grant_strobed_q && commit_tx_grant.valid) begin
      grant_field.valid = 1'b1;
      grant_field.port  = commit_tx_grant.port;
      grant_field.cls   = commit_tx_grant.cls;
      grant_field.stamp = slot_count[STAMP_W-1:0] + stamp_t'(cfg.loop_latency);
    end
  end

  // Header fields
  always_comb begin
    header_d = '0;
    header_d.cell_type = xbar_tx_forward ? CELL_DATA : CELL_IDLE;
    if (xbar_tx_forward) begin
      header_d.source = xbar_tx_source;
      header_d.cls    = xbar_tx_class;
      header_d.marks  = xbar_tx_marks;
    end
    header_d.grant       = grant_field;
    header_d.fence_state = fence_tx_state;
    header_d.delivered   = credit_tx_delivered;
    header_d.freed       = credit_tx_freed;
  end

  always_ff @(posedge clk) begin
    if (slot_phase == HEADER_LOAD_PHASE) begin
      header_q <= header_d;
    end
  end

  // Payload of the current word, zero in idle cells
  // header_q holds the cell type while all four words of the cell are loaded into pcs_tx_data.
  always_comb begin
    payload_word = '0;
    if (header_q.cell_type == CELL_DATA) begin
      if (buffer_index == '0) begin
        payload_word[WORD_W-1:HDR_W] = head_payload_q;
      end
      for (int unsigned word = 1; word < CELL_WORDS; word++) begin
        if (buffer_index == word_index_t'(word)) begin
          payload_word = tail_word_q[word];
        end
      end
    end
  end

  // Header CRC-16
  always_comb begin
    for (int unsigned check_bit = 0; check_bit < CRC16_W; check_bit++) begin
      header_crc[check_bit] = CRC16_OF_ZERO[check_bit] ^ (^(header_q & CRC16_MATRIX[check_bit]));
    end
  end

  // First cell after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_started_q <= 1'b0;
    end else if (slot_phase == SOP_LOAD_PHASE) begin
      cell_started_q <= 1'b1;
    end
  end

  // Header and CRC-16 into word 0, CRC high byte first
  // The words before the first start-of-cell after reset are sent as zero, because the buffer and
  // header_q are not reset and still hold the cell that was cut by the reset.
  always_comb begin
    tx_word_d = '0;
    if (cell_started_q || slot_phase == SOP_LOAD_PHASE) begin
      tx_word_d = payload_word;
      if (buffer_index == '0) begin
        tx_word_d[HDR_W-1:0] = {header_crc[BYTE_W-1:0], header_crc[CRC16_W-1:BYTE_W], header_q};
      end
    end
  end

  // PCS transmit registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcs_tx_data <= '0;
    end else begin
      pcs_tx_data <= tx_word_d;
    end
  end

  // Valid register
  // The top releases the transmit links one edge ahead of the rest of the block, so valid rises in
  // cycle 0 from a register and the reset tree stays off the valid pin.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcs_tx_valid <= 1'b0;
    end else if (!pcs_tx_valid) begin
      pcs_tx_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcs_tx_sop <= 1'b0;
    end else begin
      pcs_tx_sop <= slot_phase == SOP_LOAD_PHASE;
    end
  end

endmodule
