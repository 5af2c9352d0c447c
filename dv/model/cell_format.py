"""Cell format of the fabric links."""

import binascii
import zlib

CELL_BYTES = 256
WORD_BYTES = 64
CELL_WORDS = 4
WORD_MASK = (1 << (8 * WORD_BYTES)) - 1
HDR_BYTES = 16
HDR_FIELD_BYTES = 14
PAYLOAD_FIRST = 16
PAYLOAD_CRC = 252
PAYLOAD_DATA_BYTES = PAYLOAD_CRC - PAYLOAD_FIRST
ZERO_PAYLOAD = bytes(CELL_BYTES - HDR_BYTES)
STAMP_MOD = 256
COUNT_MOD = 1 << 16

CELL_IDLE = 0
CELL_DATA = 1
FENCE_DOWN, FENCE_RESYNC, FENCE_UP, FENCE_DEGRADED = range(4)

# Uplink header fields of H, as (low bit, width)
UP_FIELDS = {
    "reserved": (110, 2),
    "type": (108, 2),
    "dest": (103, 5),
    "cls": (102, 1),
    "stamp": (94, 8),
    "report_a": (63, 31),
    "report_b": (32, 31),
    "freed_1": (16, 16),
    "freed_0": (0, 16),
}

# Report A or B inside its 31-bit field
REPORT_FIELDS = {
    "valid": (30, 1),
    "port": (25, 5),
    "cls": (24, 1),
    "occupancy": (12, 12),
    "grant_count": (0, 12),
}

# Downlink header fields of H
DOWN_FIELDS = {
    "reserved": (92, 20),
    "type": (90, 2),
    "source": (85, 5),
    "cls": (84, 1),
    "mark_degraded": (83, 1),
    "mark_pcs_error": (82, 1),
    "mark_crc_error": (81, 1),
    "grant_valid": (80, 1),
    "grant_port": (75, 5),
    "grant_cls": (74, 1),
    "grant_stamp": (66, 8),
    "fence_state": (64, 2),
    "delivered_1": (48, 16),
    "delivered_0": (32, 16),
    "freed_1": (16, 16),
    "freed_0": (0, 16),
}


def pack_fields(table, values):
    """Value of the fields in `values` ({name: value}, others zero) placed by `table`; each is masked to its width."""
    packed = 0
    for name, value in values.items():
        low, width = table[name]
        packed |= (value & ((1 << width) - 1)) << low
    return packed


def unpack_fields(table, packed):
    """{name: value} of every field of `table` in `packed`."""
    return {name: (packed >> low) & ((1 << width) - 1) for name, (low, width) in table.items()}


def crc16(data):
    """CRC-16/CCITT-FALSE: polynomial 0x1021, initial value 0xFFFF, no reflection, no final XOR."""
    return binascii.crc_hqx(bytes(data), 0xFFFF)


def crc32(data):
    """CRC-32 as zlib computes it."""
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF


def header_bytes(fields):
    """The 16 header bytes of header value H: bytes 0 to 13, then the CRC-16 high byte and low byte."""
    head = fields.to_bytes(HDR_FIELD_BYTES, "little")
    return head + crc16(head).to_bytes(2, "big")


def header_value(cell):
    """(H, CRC-16 good) of the first 16 bytes of `cell`."""
    head = bytes(cell[:HDR_FIELD_BYTES])
    return int.from_bytes(head, "little"), crc16(head) == int.from_bytes(bytes(cell[HDR_FIELD_BYTES:HDR_BYTES]), "big")


def data_payload(data):
    """Bytes 16 to 255 of a data cell: the card's 236 data bytes and their CRC-32, least significant byte first."""
    assert len(data) == PAYLOAD_DATA_BYTES, f"{len(data)} data bytes, expected {PAYLOAD_DATA_BYTES}"
    return bytes(data) + crc32(data).to_bytes(4, "little")


def build_cell(fields, payload=ZERO_PAYLOAD):
    """The 256 bytes of a cell with header value H and the 240 bytes after the header (zero for an idle cell)."""
    assert len(payload) == CELL_BYTES - HDR_BYTES, f"{len(payload)} payload bytes"
    return header_bytes(fields) + bytes(payload)


def payload_crc_good(cell):
    """True when bytes 252 to 255 hold the CRC-32 of bytes 16 to 251."""
    return crc32(cell[PAYLOAD_FIRST:PAYLOAD_CRC]) == int.from_bytes(bytes(cell[PAYLOAD_CRC:CELL_BYTES]), "little")


def uplink_header_good(cell, pcs_word0):
    """Header check of the fate table: CRC-16 good, no PCS error on word 0, and type idle or data.
    The reserved bits are not checked."""
    fields, crc_ok = header_value(cell)
    return crc_ok and not pcs_word0 and unpack_fields(UP_FIELDS, fields)["type"] in (CELL_IDLE, CELL_DATA)


def cell_words(cell):
    """The four word values of 256 cell bytes, word 0 first."""
    return [int.from_bytes(cell[WORD_BYTES * k : WORD_BYTES * (k + 1)], "little") for k in range(CELL_WORDS)]


def words_to_cell(words):
    """The 256 cell bytes of four word values."""
    return b"".join((word & WORD_MASK).to_bytes(WORD_BYTES, "little") for word in words)


def flip_bit(cell, bit):
    """Copy of `cell` with bit `bit` (bit j of byte k is bit 8k + j) inverted."""
    data = bytearray(cell)
    data[bit // 8] ^= 1 << (bit % 8)
    return bytes(data)
