"""Reference model of the downlink cell that one port sends in one tx slot.

Written from the interface specification (Downlink header, Timing at the pins): a forwarded cell keeps
bytes 16 to 255 of its crossbar cell and gets a restamped header; an idle cell has a zero payload and a
control-only header. Every header carries the grant strobed for the slot, stamped (t + L) mod 256,
the delivered and freed counts, the fence state and CRC-16/CCITT-FALSE (binascii.crc_hqx in tb.crc).
"""

from dataclasses import dataclass, field

from tb.packing import pack_array, pack_cfg, unpack_array  # noqa: F401 (tests take them from here)
from tb.crc import CELL_BYTES, CELL_DATA, CELL_IDLE, CELL_WORDS, HDR_BYTES, WORD_BYTES, DownHeader, build_cell

STAMP_MOD = 256
WORD_BITS = WORD_BYTES * 8
WORD_MASK = (1 << WORD_BITS) - 1
ZERO_PAYLOAD = bytes(CELL_BYTES - HDR_BYTES)

def cell_to_words(cell):
    """Split 256 cell bytes into four 512-bit word values."""
    return [int.from_bytes(cell[WORD_BYTES * word : WORD_BYTES * (word + 1)], "little") for word in range(CELL_WORDS)]


def words_to_cell(words):
    """Join four 512-bit word values into 256 cell bytes."""
    return b"".join((word & WORD_MASK).to_bytes(WORD_BYTES, "little") for word in words)


@dataclass
class TxSlot:
    """Everything that decides the downlink cell of one port in tx slot `slot`."""

    slot: int
    loop_latency: int
    forwarded: bool = False
    source: int = 0
    cls: int = 0
    marks: tuple = (0, 0, 0)  # degraded, pcs_error, crc_error
    cell: bytes = bytes(CELL_BYTES)  # the crossbar cell; its header bytes are replaced
    grant: tuple = None  # (port, class) when the card is granted for this slot
    fence_state: int = 0
    delivered: tuple = (0, 0)
    freed: tuple = (0, 0)
    notes: dict = field(default_factory=dict)


def expected_header(tx):
    """DownHeader of the cell sent in tx slot tx.slot."""
    header = DownHeader(
        cell_type=CELL_DATA if tx.forwarded else CELL_IDLE,
        fence_state=tx.fence_state,
        delivered=tx.delivered,
        freed=tx.freed,
    )
    if tx.forwarded:
        header.source = tx.source
        header.cls = tx.cls
        header.mark_degraded, header.mark_pcs_error, header.mark_crc_error = tx.marks
    if tx.grant is not None:
        header.grant_valid = 1
        header.grant_port, header.grant_cls = tx.grant
        header.grant_stamp = (tx.slot + tx.loop_latency) % STAMP_MOD
    return header


def expected_cell(tx):
    """The 256 bytes on pcs_tx_data for tx slot tx.slot."""
    payload = tx.cell[HDR_BYTES:] if tx.forwarded else ZERO_PAYLOAD
    return build_cell(expected_header(tx).pack(), payload)


def describe_mismatch(port, tx, got_cell, want_cell):
    """A readable account of the first differing header field or payload byte."""
    lines = [f"port {port} tx slot {tx.slot}: downlink cell differs from the model"]
    got_header = DownHeader.unpack(int.from_bytes(got_cell[:14], "little"))
    want_header = DownHeader.unpack(int.from_bytes(want_cell[:14], "little"))
    for name in want_header.__dataclass_fields__:
        if getattr(got_header, name) != getattr(want_header, name):
            lines.append(f"  header {name}: got {getattr(got_header, name)} want {getattr(want_header, name)}")
    if got_cell[14:16] != want_cell[14:16]:
        lines.append(f"  header CRC-16: got {got_cell[14:16].hex()} want {want_cell[14:16].hex()}")
    for index in range(HDR_BYTES, CELL_BYTES):
        if got_cell[index] != want_cell[index]:
            lines.append(f"  payload byte {index}: got {got_cell[index]:#04x} want {want_cell[index]:#04x}"
                         f" (forwarded {tx.forwarded}, source {tx.source})")
            break
    return "\n".join(lines)
