// Header CRC-16 check

module chx_link_rx_crc16
  import chx_pkg::*;
(
    input  logic [HDR_W-1:0] header,
    output logic             header_crc_good
);

  localparam int unsigned BYTE_W = 8;
  typedef logic [CRC16_W-1:0][HDR_FIELD_W-1:0] crc16_rows_t;

  // Advance the CRC register by one zero bit
  function automatic logic [CRC16_W-1:0] crc16_shift(input logic [CRC16_W-1:0] crc);
    logic [CRC16_W-1:0] shifted;
    shifted = crc << 1;
    return crc[CRC16_W-1] ? shifted ^ CRC16_POLY : shifted;
  endfunction

  // Rows of the field-to-CRC matrix. The serial CRC takes byte 0 first and each byte MSB
  // first, so field bit 8b+j goes out at position 8b+7-j.
  function automatic crc16_rows_t crc16_rows();
    crc16_rows_t rows;
    logic [CRC16_W-1:0] column;
    rows   = '0;
    column = CRC16_POLY;
    for (int position = HDR_FIELD_W - 1; position >= 0; position--) begin
      for (int crc_bit = 0; crc_bit < CRC16_W; crc_bit++) begin
        rows[crc_bit][BYTE_W*(position/BYTE_W)+BYTE_W-1-(position%BYTE_W)] = column[crc_bit];
      end
      column = crc16_shift(column);
    end
    return rows;
  endfunction

  // Initial value carried across every field bit
  function automatic logic [CRC16_W-1:0] crc16_offset();
    logic [CRC16_W-1:0] crc;
    crc = CRC16_INIT;
    for (int unsigned position = 0; position < HDR_FIELD_W; position++) begin
      crc = crc16_shift(crc);
    end
    return crc;
  endfunction

  localparam crc16_rows_t CRC16_ROWS = crc16_rows();
  localparam logic [CRC16_W-1:0] CRC16_OFFSET = crc16_offset();

  logic [HDR_FIELD_W-1:0] header_fields;
  logic [    CRC16_W-1:0] header_crc_sent;
  logic [    CRC16_W-1:0] header_crc_computed;

  // Split the header
  always_comb begin
    header_fields   = header[HDR_FIELD_W-1:0];
    // High CRC byte travels in byte 14, low byte in byte 15
    header_crc_sent = {header[HDR_FIELD_W+:BYTE_W], header[HDR_FIELD_W+BYTE_W+:BYTE_W]};
  end

  // Parallel XOR form
  always_comb begin
    for (int crc_bit = 0; crc_bit < CRC16_W; crc_bit++) begin
      header_crc_computed[crc_bit] = CRC16_OFFSET[crc_bit] ^
          (^(header_fields & CRC16_ROWS[crc_bit]));
    end
    header_crc_good = header_crc_computed == header_crc_sent;
  end

endmodule
