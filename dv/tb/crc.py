"""Cell format: CRCs, uplink and downlink header fields, cell building and parsing.

A cell is 256 bytes. Byte k sits in word k // 64, bits 8(k % 64)+7 .. 8(k % 64), so a cell held as
``bytes`` converts to a 2048-bit little-endian integer and word w is bytes 64w .. 64w+63.
Header fields are the 112-bit little-endian value H of bytes 0 to 13; bytes 14 and 15 hold the
CRC-16/CCITT-FALSE of bytes 0 to 13, high byte first (interface specification, Cell format).
"""

import binascii
import struct
import zlib
from dataclasses import dataclass

CELL_BYTES = 256
WORD_BYTES = 64
CELL_WORDS = 4
HDR_BYTES = 16
HDR_FIELD_BYTES = 14
PAYLOAD_FIRST = 16
PAYLOAD_CRC = 252
CELL_IDLE = 0
CELL_DATA = 1
TYPE_MASK = 3
UP_TYPE_LOW = 108
DOWN_TYPE_LOW = 90
OCC_MASK = 0xFFF
COUNT_MASK = 0xFFFF
STAMP_MASK = 0xFF

FENCE_DOWN = 0
FENCE_RESYNC = 1
FENCE_UP = 2
FENCE_DEGRADED = 3
FENCE_NAMES = {FENCE_DOWN: "DOWN", FENCE_RESYNC: "RESYNC", FENCE_UP: "UP", FENCE_DEGRADED: "DEGRADED"}

# Card data layout inside bytes 16 to 251: magic, source, destination, class, sequence, arrival slot,
# then a CRC-16 of those fields so a cell with a payload error can still be named when they are intact
PAYLOAD_MAGIC = 0xC3
_PAYLOAD_FMT = "<BBBBIQ"
_PAYLOAD_FIELDS = struct.calcsize(_PAYLOAD_FMT)
_PAYLOAD_META = _PAYLOAD_FIELDS + 2
_PAYLOAD_DATA = PAYLOAD_CRC - PAYLOAD_FIRST
ZERO_PAYLOAD = bytes(CELL_BYTES - HDR_BYTES)


def crc16(data):
    """CRC-16/CCITT-FALSE (polynomial 0x1021, init 0xFFFF, no reflection, no final XOR)."""
    return binascii.crc_hqx(bytes(data), 0xFFFF)


def crc32(data):
    """CRC-32 as zlib computes it."""
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF


def _field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


@dataclass
class Report:
    """One occupancy report: VOQ (port, cls), occupancy and cumulative grant count, both mod 4096."""

    valid: int = 0
    port: int = 0
    cls: int = 0
    occupancy: int = 0
    grant_count: int = 0

    def pack(self):
        """Return the 31-bit report field."""
        return (
            (self.valid & 1) << 30
            | (self.port & 0x1F) << 25
            | (self.cls & 1) << 24
            | (self.occupancy & OCC_MASK) << 12
            | (self.grant_count & OCC_MASK)
        )

    @classmethod
    def unpack(cls, value):
        """Decode a 31-bit report field."""
        return cls(
            valid=_field(value, 30, 1),
            port=_field(value, 25, 5),
            cls=_field(value, 24, 1),
            occupancy=_field(value, 12, 12),
            grant_count=_field(value, 0, 12),
        )


@dataclass
class UpHeader:
    """Uplink header (card to fabric), bit-exact per the interface specification's uplink table."""

    cell_type: int = CELL_IDLE
    dest: int = 0
    cls: int = 0
    stamp: int = 0
    report_a: Report = None
    report_b: Report = None
    freed: tuple = (0, 0)
    reserved: int = 0

    def pack(self):
        """Return H, the 112-bit field value."""
        report_a = self.report_a or Report()
        report_b = self.report_b or Report()
        return (
            (self.reserved & 3) << 110
            | (self.cell_type & 3) << 108
            | (self.dest & 0x1F) << 103
            | (self.cls & 1) << 102
            | (self.stamp & STAMP_MASK) << 94
            | report_a.pack() << 63
            | report_b.pack() << 32
            | (self.freed[1] & COUNT_MASK) << 16
            | (self.freed[0] & COUNT_MASK)
        )

    @classmethod
    def unpack(cls, value):
        """Decode H of an uplink header."""
        return cls(
            reserved=_field(value, 110, 2),
            cell_type=_field(value, 108, 2),
            dest=_field(value, 103, 5),
            cls=_field(value, 102, 1),
            stamp=_field(value, 94, 8),
            report_a=Report.unpack(_field(value, 63, 31)),
            report_b=Report.unpack(_field(value, 32, 31)),
            freed=(_field(value, 0, 16), _field(value, 16, 16)),
        )


@dataclass
class DownHeader:
    """Downlink header (fabric to card), bit-exact per the interface specification's downlink table."""

    cell_type: int = CELL_IDLE
    source: int = 0
    cls: int = 0
    mark_degraded: int = 0
    mark_pcs_error: int = 0
    mark_crc_error: int = 0
    grant_valid: int = 0
    grant_port: int = 0
    grant_cls: int = 0
    grant_stamp: int = 0
    fence_state: int = FENCE_DOWN
    delivered: tuple = (0, 0)
    freed: tuple = (0, 0)
    reserved: int = 0

    def pack(self):
        """Return H, the 112-bit field value."""
        return (
            (self.reserved & 0xFFFFF) << 92
            | (self.cell_type & 3) << 90
            | (self.source & 0x1F) << 85
            | (self.cls & 1) << 84
            | (self.mark_degraded & 1) << 83
            | (self.mark_pcs_error & 1) << 82
            | (self.mark_crc_error & 1) << 81
            | (self.grant_valid & 1) << 80
            | (self.grant_port & 0x1F) << 75
            | (self.grant_cls & 1) << 74
            | (self.grant_stamp & STAMP_MASK) << 66
            | (self.fence_state & 3) << 64
            | (self.delivered[1] & COUNT_MASK) << 48
            | (self.delivered[0] & COUNT_MASK) << 32
            | (self.freed[1] & COUNT_MASK) << 16
            | (self.freed[0] & COUNT_MASK)
        )

    @classmethod
    def unpack(cls, value):
        """Decode H of a downlink header."""
        return cls(
            reserved=_field(value, 92, 20),
            cell_type=_field(value, 90, 2),
            source=_field(value, 85, 5),
            cls=_field(value, 84, 1),
            mark_degraded=_field(value, 83, 1),
            mark_pcs_error=_field(value, 82, 1),
            mark_crc_error=_field(value, 81, 1),
            grant_valid=_field(value, 80, 1),
            grant_port=_field(value, 75, 5),
            grant_cls=_field(value, 74, 1),
            grant_stamp=_field(value, 66, 8),
            fence_state=_field(value, 64, 2),
            delivered=(_field(value, 32, 16), _field(value, 48, 16)),
            freed=(_field(value, 0, 16), _field(value, 16, 16)),
        )


def header_bytes(fields):
    """Return the 16 header bytes for the 112-bit field value: fields, then CRC-16 high byte, low byte."""
    body = fields.to_bytes(HDR_FIELD_BYTES, "little")
    crc = crc16(body)
    return body + bytes((crc >> 8, crc & 0xFF))


def header_fields(header):
    """Return (H, crc_ok) for 16 header bytes."""
    header = bytes(header[:HDR_BYTES])
    crc = crc16(header[:HDR_FIELD_BYTES])
    crc_ok = header[HDR_FIELD_BYTES] == crc >> 8 and header[HDR_FIELD_BYTES + 1] == crc & 0xFF
    return int.from_bytes(header[:HDR_FIELD_BYTES], "little"), crc_ok


@dataclass(frozen=True)
class CellData:
    """What the card's own data says about a data cell."""

    source: int
    dest: int
    cls: int
    seq: int
    arrival_slot: int
    meta_ok: bool
    crc_ok: bool


def build_payload(source, dest, cls, seq, arrival_slot):
    """Return bytes 16 to 255 of a data cell: card data with a sequence-seeded fill, then its CRC-32.

    (source, seq) names the cell uniquely; the fill makes every payload differ so a swapped or
    spliced payload fails the CRC-32."""
    fields = struct.pack(_PAYLOAD_FMT, PAYLOAD_MAGIC, source, dest, cls, seq & 0xFFFFFFFF, arrival_slot)
    meta = fields + crc16(fields).to_bytes(2, "little")
    fill_seed = (source << 40) ^ (dest << 32) ^ (cls << 31) ^ seq
    fill = fill_seed.to_bytes(8, "little") * ((_PAYLOAD_DATA - _PAYLOAD_META) // 8 + 1)
    data = meta + fill[: _PAYLOAD_DATA - _PAYLOAD_META]
    return data + crc32(data).to_bytes(4, "little")


def parse_payload(payload):
    """Decode bytes 16 to 255 of a data cell into CellData, checking the CRC-32."""
    payload = bytes(payload)
    data = payload[:_PAYLOAD_DATA]
    crc_ok = crc32(data) == int.from_bytes(payload[_PAYLOAD_DATA:], "little")
    magic, source, dest, cls, seq, arrival_slot = struct.unpack_from(_PAYLOAD_FMT, data)
    fields_crc = int.from_bytes(data[_PAYLOAD_FIELDS:_PAYLOAD_META], "little")
    meta_ok = magic == PAYLOAD_MAGIC and fields_crc == crc16(data[:_PAYLOAD_FIELDS])
    return CellData(source, dest, cls, seq, arrival_slot, meta_ok, crc_ok)


def build_cell(fields, payload=ZERO_PAYLOAD):
    """Return the 256 bytes of a cell from header field value H and 240 payload bytes."""
    return header_bytes(fields) + payload


def cell_words(cell):
    """Split 256 cell bytes into four 64-byte words."""
    return [cell[WORD_BYTES * w : WORD_BYTES * (w + 1)] for w in range(CELL_WORDS)]


def flip_bit(data, bit):
    """Return data with bit `bit` (bit j of byte bit // 8 is bit 8k+j) inverted."""
    data = bytearray(data)
    data[bit // 8] ^= 1 << (bit % 8)
    return bytes(data)
