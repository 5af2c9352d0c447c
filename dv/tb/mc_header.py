"""Multicast header layouts."""

from dataclasses import dataclass

from tb import crc
from tb.crc import _field

CELL_MC = 2
SEQ_LOW_MASK = 0x1F
SEQ_MASK = 0xFF
GROUP_MASK = 0x7F


@dataclass
class McReport:
    """MC report of one unreleased cell: class, 8-bit sequence number and 7-bit group."""

    valid: int = 0
    cls: int = 0
    seq: int = 0
    group: int = 0

    def pack(self):
        """Return the 17-bit MC report field."""
        return (self.valid & 1) << 16 | (self.cls & 1) << 15 | (self.seq & SEQ_MASK) << 7 | (self.group & GROUP_MASK)

    @classmethod
    def unpack(cls, value):
        """Decode a 17-bit MC report field."""
        return cls(_field(value, 16, 1), _field(value, 15, 1), _field(value, 7, 8), _field(value, 0, 7))


@dataclass
class McUpHeader:
    """Uplink header with MC: type at 111:110, one MC report and the freed count of one class."""

    cell_type: int = crc.CELL_IDLE
    dest: int = 0
    cls: int = 0
    stamp: int = 0
    report_a: crc.Report = None
    report_b: crc.Report = None
    mc_report: McReport = None
    freed_cls: int = 0
    freed: int = 0

    def pack(self):
        """Return H, the 112-bit field value."""
        report_a = self.report_a or crc.Report()
        report_b = self.report_b or crc.Report()
        mc_report = self.mc_report or McReport()
        return (
            (self.cell_type & 3) << 110
            | (self.dest & 0x1F) << 105
            | (self.cls & 1) << 104
            | (self.stamp & crc.STAMP_MASK) << 96
            | report_a.pack() << 65
            | report_b.pack() << 34
            | mc_report.pack() << 17
            | (self.freed_cls & 1) << 16
            | (self.freed & crc.COUNT_MASK)
        )

    @classmethod
    def unpack(cls, value):
        """Decode H of an uplink header."""
        return cls(
            cell_type=_field(value, 110, 2),
            dest=_field(value, 105, 5),
            cls=_field(value, 104, 1),
            stamp=_field(value, 96, 8),
            report_a=crc.Report.unpack(_field(value, 65, 31)),
            report_b=crc.Report.unpack(_field(value, 34, 31)),
            mc_report=McReport.unpack(_field(value, 17, 17)),
            freed_cls=_field(value, 16, 1),
            freed=_field(value, 0, 16),
        )


@dataclass
class McDownHeader:
    """Downlink header with MC: bits 91:0 as for unicast, the MC grant's flag and high sequence bits,
    and the released counts per class."""

    base: crc.DownHeader = None
    grant_mc: int = 0
    grant_seq: int = 0
    released: tuple = (0, 0)

    def pack(self):
        """Return H, the 112-bit field value. An MC grant puts sequence bits 4:0 in the grant port field."""
        base = self.base or crc.DownHeader()
        low = crc.DownHeader(**{**base.__dict__, "reserved": 0})
        if self.grant_mc:
            low.grant_port = self.grant_seq & SEQ_LOW_MASK
        return (
            low.pack()
            | (self.released[1] & 0xFF) << 104
            | (self.released[0] & 0xFF) << 96
            | (self.grant_mc & 1) << 95
            | (self.grant_seq >> 5 & 7) << 92
        )

    @classmethod
    def unpack(cls, value):
        """Decode H of a downlink header."""
        base = crc.DownHeader.unpack(value & ((1 << 92) - 1))
        grant_mc = _field(value, 95, 1)
        grant_seq = _field(value, 92, 3) << 5 | base.grant_port if grant_mc else 0
        return cls(base, grant_mc, grant_seq, (_field(value, 96, 8), _field(value, 104, 8)))
