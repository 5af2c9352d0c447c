"""Transmit link reference model.

A forwarded cell keeps bytes 16 to 255 of its crossbar cell under a new header, and an idle cell has a
zero payload. The header of tx slot t carries the grant strobed for it with stamp (t + L) mod 256, and
the fence state, delivered and freed counts that the bench samples in cycle 4t + 1.
"""

from dataclasses import dataclass, field

try:
    from .cell_format import (CELL_BYTES, CELL_DATA, CELL_IDLE, DOWN_FIELDS, HDR_BYTES, HDR_FIELD_BYTES, STAMP_MOD,
                              ZERO_PAYLOAD, build_cell, header_value, pack_fields, unpack_fields)
except ImportError:
    from cell_format import (CELL_BYTES, CELL_DATA, CELL_IDLE, DOWN_FIELDS, HDR_BYTES, HDR_FIELD_BYTES, STAMP_MOD,
                             ZERO_PAYLOAD, build_cell, header_value, pack_fields, unpack_fields)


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


def expected_fields(tx):
    """Downlink header fields of the cell sent in tx slot tx.slot, by DOWN_FIELDS name."""
    fields = {
        "type": CELL_DATA if tx.forwarded else CELL_IDLE,
        "fence_state": tx.fence_state,
        "delivered_0": tx.delivered[0],
        "delivered_1": tx.delivered[1],
        "freed_0": tx.freed[0],
        "freed_1": tx.freed[1],
    }

    # Source, class and marks of a forwarded cell
    if tx.forwarded:
        fields["source"] = tx.source
        fields["cls"] = tx.cls
        fields["mark_degraded"], fields["mark_pcs_error"], fields["mark_crc_error"] = tx.marks

    # Grant with its answer stamp
    if tx.grant is not None:
        fields["grant_valid"] = 1
        fields["grant_port"], fields["grant_cls"] = tx.grant
        fields["grant_stamp"] = (tx.slot + tx.loop_latency) % STAMP_MOD
    return fields


def expected_cell(tx):
    """The 256 bytes on pcs_tx_data for tx slot tx.slot."""
    payload = tx.cell[HDR_BYTES:] if tx.forwarded else ZERO_PAYLOAD
    return build_cell(pack_fields(DOWN_FIELDS, expected_fields(tx)), payload)


def describe_mismatch(port, tx, got_cell, want_cell):
    """The differing header fields and first differing payload byte of two downlink cells."""
    lines = [f"port {port} tx slot {tx.slot}: downlink cell differs from the model"]
    got_fields = unpack_fields(DOWN_FIELDS, header_value(got_cell)[0])
    want_fields = unpack_fields(DOWN_FIELDS, header_value(want_cell)[0])
    for name, want in want_fields.items():
        if got_fields[name] != want:
            lines.append(f"  header {name}: got {got_fields[name]} want {want}")
    if got_cell[HDR_FIELD_BYTES:HDR_BYTES] != want_cell[HDR_FIELD_BYTES:HDR_BYTES]:
        lines.append(f"  header CRC-16: got {got_cell[HDR_FIELD_BYTES:HDR_BYTES].hex()} "
                     f"want {want_cell[HDR_FIELD_BYTES:HDR_BYTES].hex()}")
    for index in range(HDR_BYTES, CELL_BYTES):
        if got_cell[index] != want_cell[index]:
            lines.append(f"  payload byte {index}: got {got_cell[index]:#04x} want {want_cell[index]:#04x}"
                         f" (forwarded {tx.forwarded}, source {tx.source})")
            break
    return "\n".join(lines)
