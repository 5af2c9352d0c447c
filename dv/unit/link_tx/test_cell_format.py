"""Cell format agreement between the reference model and the line card."""

import random

from model import cell_format
from tb import crc

HEADERS = 4000


def test_downlink_header_fields_agree():
    """Every downlink field that the line card reads sits where the model writes it."""
    rng = random.Random(31)
    for _ in range(HEADERS):
        value = rng.getrandbits(8 * cell_format.HDR_FIELD_BYTES)
        fields = cell_format.unpack_fields(cell_format.DOWN_FIELDS, value)
        card = crc.DownHeader.unpack(value)
        seen = (card.reserved, card.cell_type, card.source, card.cls, card.mark_degraded, card.mark_pcs_error,
                card.mark_crc_error, card.grant_valid, card.grant_port, card.grant_cls, card.grant_stamp,
                card.fence_state, *card.delivered, *card.freed)
        want = tuple(fields[name] for name in ("reserved", "type", "source", "cls", "mark_degraded", "mark_pcs_error",
                                               "mark_crc_error", "grant_valid", "grant_port", "grant_cls",
                                               "grant_stamp", "fence_state", "delivered_0", "delivered_1", "freed_0",
                                               "freed_1"))
        assert seen == want, f"H {value:#030x}: line card reads {seen}, model fields {want}"
        assert card.pack() == cell_format.pack_fields(cell_format.DOWN_FIELDS, fields) == value


def test_uplink_header_fields_agree():
    """Every uplink field and report that the line card writes sits where the model reads it."""
    rng = random.Random(32)
    for _ in range(HEADERS):
        value = rng.getrandbits(8 * cell_format.HDR_FIELD_BYTES)
        fields = cell_format.unpack_fields(cell_format.UP_FIELDS, value)
        card = crc.UpHeader.unpack(value)
        assert card.pack() == cell_format.pack_fields(cell_format.UP_FIELDS, fields) == value
        seen = (card.reserved, card.cell_type, card.dest, card.cls, card.stamp, *card.freed)
        want = tuple(fields[name] for name in ("reserved", "type", "dest", "cls", "stamp", "freed_0", "freed_1"))
        assert seen == want, f"H {value:#030x}: line card writes {seen}, model fields {want}"
        for report, name in ((card.report_a, "report_a"), (card.report_b, "report_b")):
            model_report = cell_format.unpack_fields(cell_format.REPORT_FIELDS, fields[name])
            assert (report.valid, report.port, report.cls, report.occupancy, report.grant_count) == tuple(
                model_report[key] for key in ("valid", "port", "cls", "occupancy", "grant_count")), f"{name} of {value:#x}"


def test_crcs_agree():
    """Header bytes, the CRC-16 check and the payload CRC-32 agree, and a flipped bit fails the CRC it hits."""
    rng = random.Random(33)
    for _ in range(HEADERS // 4):
        value = rng.getrandbits(8 * cell_format.HDR_FIELD_BYTES)
        payload = cell_format.data_payload(rng.randbytes(cell_format.PAYLOAD_DATA_BYTES))
        cell = cell_format.build_cell(value, payload)
        assert cell == crc.build_cell(value, payload)
        assert cell_format.header_value(cell) == crc.header_fields(cell) == (value, True)
        assert cell_format.payload_crc_good(cell) and crc.parse_payload(cell[crc.HDR_BYTES:]).crc_ok
        hit = cell_format.flip_bit(cell, rng.randrange(8 * cell_format.HDR_BYTES))
        assert not cell_format.header_value(hit)[1] and not crc.header_fields(hit)[1]
        hit = cell_format.flip_bit(cell, rng.randrange(8 * cell_format.HDR_BYTES, 8 * cell_format.CELL_BYTES))
        assert not cell_format.payload_crc_good(hit)
