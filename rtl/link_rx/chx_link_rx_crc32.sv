// Payload CRC-32 check

module chx_link_rx_crc32
  import chx_pkg::*;
#(
    localparam int unsigned WORD_INDEX_W = $clog2(CELL_WORDS)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     cell_word_valid,
    input  logic  [WORD_INDEX_W-1:0] cell_word_index,
    input  word_t                    cell_word,
    output logic                     crc_check_done,
    output logic                     crc_check_mismatch
);

  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  typedef logic [CRC32_W-1:0][WORD_W-1:0] crc32_data_rows_t;
  typedef logic [CRC32_W-1:0][CRC32_W-1:0] crc32_state_rows_t;

  // zlib CRC-32 in its reflected register form
  localparam logic [CRC32_W-1:0] CRC32_POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [CRC32_W-1:0] CRC32_INIT = 32'hFFFF_FFFF;
  // Register value after a message followed by its own CRC, least significant byte first
  localparam logic [CRC32_W-1:0] CRC32_RESIDUE = 32'hDEBB_20E3;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned HEADER_BITS = PAYLOAD_FIRST_BYTE * BYTE_W;
  localparam word_index_t WORD_FIRST = '0;
  localparam word_index_t WORD_LAST = word_index_t'(CELL_WORDS - 1);

  // Advance the CRC register by one zero bit
  function automatic logic [CRC32_W-1:0] crc32_shift(input logic [CRC32_W-1:0] crc);
    logic [CRC32_W-1:0] shifted;
    shifted = crc >> 1;
    return crc[0] ? shifted ^ CRC32_POLY_REFLECTED : shifted;
  endfunction

  // Rows of the word-to-CRC matrix. Bytes go out in order, each LSB first, so word bit i
  // goes out at position i.
  function automatic crc32_data_rows_t crc32_data_rows();
    crc32_data_rows_t rows;
    logic [CRC32_W-1:0] column;
    column = CRC32_POLY_REFLECTED;
    for (int position = WORD_W - 1; position >= 0; position--) begin
      for (int crc_bit = 0; crc_bit < CRC32_W; crc_bit++) begin
        rows[crc_bit][position] = column[crc_bit];
      end
      column = crc32_shift(column);
    end
    return rows;
  endfunction

  // Rows of the register transition across one word of zero bits
  function automatic crc32_state_rows_t crc32_state_rows();
    crc32_state_rows_t rows;
    logic [CRC32_W-1:0] column;
    for (int state_bit = 0; state_bit < CRC32_W; state_bit++) begin
      column = '0;
      column[state_bit] = 1'b1;
      for (int unsigned position = 0; position < WORD_W; position++) begin
        column = crc32_shift(column);
      end
      for (int crc_bit = 0; crc_bit < CRC32_W; crc_bit++) begin
        rows[crc_bit][state_bit] = column[crc_bit];
      end
    end
    return rows;
  endfunction

  // Initial value carried across the payload bytes of word 0
  function automatic logic [CRC32_W-1:0] crc32_start();
    logic [CRC32_W-1:0] crc;
    crc = CRC32_INIT;
    for (int unsigned position = HEADER_BITS; position < WORD_W; position++) begin
      crc = crc32_shift(crc);
    end
    return crc;
  endfunction

  localparam crc32_data_rows_t CRC32_DATA_ROWS = crc32_data_rows();
  localparam crc32_state_rows_t CRC32_STATE_ROWS = crc32_state_rows();
  localparam logic [CRC32_W-1:0] CRC32_START = crc32_start();

  word_t                     covered_word;
  logic        [CRC32_W-1:0] word_term;
  logic        [CRC32_W-1:0] word_term_s1;
  word_index_t               word_index_s1;
  logic                      word_valid_s1;
  logic        [CRC32_W-1:0] state_carried;
  logic        [CRC32_W-1:0] state_next;
  logic        [CRC32_W-1:0] state_q;

  // Mask the header out of word 0
  always_comb begin
    covered_word = cell_word;
    if (cell_word_index == WORD_FIRST) begin
      covered_word[HEADER_BITS-1:0] = '0;
    end
  end

  // Word term
  always_comb begin
    for (int crc_bit = 0; crc_bit < CRC32_W; crc_bit++) begin
      word_term[crc_bit] = ^(covered_word & CRC32_DATA_ROWS[crc_bit]);
    end
  end

  // Word term register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s1 <= 1'b0;
    end else begin
      word_valid_s1 <= cell_word_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_word_valid) begin
      word_term_s1  <= word_term;
      word_index_s1 <= cell_word_index;
    end
  end

  // Register update
  always_comb begin
    for (int crc_bit = 0; crc_bit < CRC32_W; crc_bit++) begin
      state_carried[crc_bit] = ^(state_q & CRC32_STATE_ROWS[crc_bit]);
    end
    state_next = word_index_s1 == WORD_FIRST ? CRC32_START ^ word_term_s1 :
        state_carried ^ word_term_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CRC32_INIT;
    end else if (word_valid_s1) begin
      state_q <= state_next;
    end
  end

  // Check at the last word
  always_comb begin
    crc_check_done     = word_valid_s1 && word_index_s1 == WORD_LAST;
    crc_check_mismatch = state_next != CRC32_RESIDUE;
  end

endmodule
