"""Line card model of one port, ingress and egress, per the interface specification's loop contract.

Ingress: VOQs per (output, class), index v = 2 * output + class. Bernoulli i.i.d. arrivals, at most one
cell a slot, drawn from a rate vector with a fixed-seed numpy Generator. The card answers each grant
exactly at its answer slot: a data cell of the granted VOQ with the grant's stamp, or an idle cell if the
VOQ is empty. Every uplink cell carries reports A and B and the freed counts.

Report coverage: report A walks the VOQs round-robin. On the 32-port build A walks v = 0 .. NPORTS-1
and B walks v = NPORTS .. 2 NPORTS-1; on other builds A walks all 2 NPORTS VOQs and B names the VOQ
with the oldest unreported change (lowest index on ties, never A's VOQ, invalid when nothing changed).
A report reflects the VOQ after the grant answered in the same cell, and its grant count is the
cumulative count of grants served with a data cell, mod 4096.

Egress: checks CRC-16 and CRC-32, the downlink header fields, duplicates and misroutes by
(source, sequence), and the delivered counts; holds cells in an egress buffer drained at
``drain_rate`` cells a slot. Freed count per class = last delivered count read from a good downlink
header minus the cells of that class held.

Any check that fails calls ``fail`` (raises AssertionError naming the slot, port and values).
"""

import math
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from tb import crc

GRANT_COUNT_MOD = 4096
OCC_MAX = 4095
LARGE_BUILD_PORTS = 32


@dataclass
class SentCell:
    """A data cell that left the card: answer slot it entered in, VOQ, sequence, stamp and grant tx slot."""

    slot: int
    source: int
    dest: int
    cls: int
    seq: int
    stamp: int
    grant_tx_slot: int


@dataclass
class Received:
    """A data cell read at egress: tx slot, source, class, sequence and the fabric's marks. A cell with a
    bad CRC-32 is keyed ("corrupt", tx slot); its seq is what word 0 says, or None if unreadable."""

    tx_slot: int
    source: int
    cls: int
    seq: int
    crc_ok: bool
    marks: tuple


@dataclass
class Grant:
    """A grant as the card read it: tx slot, answer slot, VOQ and stamp."""

    tx_slot: int
    answer_slot: int
    port: int
    cls: int
    stamp: int


@dataclass
class GrantAnswer:
    """How the card answered one grant: with a data cell (seq), idle (seq None, VOQ empty), deferred to a
    later slot, or displaced by a late answer. An unsolicited cell has a grant with tx_slot None."""

    grant: Grant
    seq: int = None
    late_by: int = 0
    deferred_to: int = None
    displaced: bool = False

    @property
    def empty(self):
        """The grant's answer slot carried an idle cell: the fabric counts an empty slot."""
        return self.seq is None and not self.displaced


@dataclass
class DownlinkRecord:
    """A readable downlink cell: type, source, class, marks (degraded, pcs, crc) and which words are zero."""

    cell_type: int
    source: int
    cls: int
    marks: tuple
    zero_words: tuple


@dataclass
class CardStats:
    """Running counts of one card."""

    arrivals: int = 0
    sent_data: int = 0
    sent_idle_granted: int = 0
    received_data: int = 0
    received_idle: int = 0
    downlink_unreadable: int = 0
    crc32_failures: int = 0
    report_drops: int = 0
    grants: int = 0
    per_source: dict = field(default_factory=dict)


class LineCard:
    """Line card of port `port` on an `nports` build.

    Constructor arguments: loop latency `latency` in slots (the card must know L to answer on time; set
    ``card.latency`` again after an apply), `seed` for the arrival generator, `error_rng` for report
    drops. Traffic: ``set_traffic(rates, first_slot, last_slot)``. Knobs: ``report_drop_rate``,
    ``drain_rate`` (cells per slot, math.inf drains at once), ``late_next`` (list of (delay, fault kind or
    None): the next grants of nonempty VOQs are answered `delay` slots late, the original slot idle),
    ``unsolicited`` ({slot: (output, class)}: a data cell sent in that slot without a grant, unless
    the slot is granted), ``report_override`` ({slot: (Report, Report)}), ``answering`` (False
    answers every grant idle), ``idle_answer_slots`` (grants answered idle in these slots), and
    ``downlink_log`` (a dict to fill with one DownlinkRecord per readable downlink cell, by tx slot).
    """

    def __init__(self, port, nports, latency, seed, error_rng, fail):
        self.port = port
        self.nports = nports
        self.nvoq = 2 * nports
        self.latency = latency
        self.arrival_rng = np.random.Generator(np.random.PCG64(seed))
        self.error_rng = error_rng
        self.fail = fail
        self.voq = [deque() for _ in range(self.nvoq)]
        self.grant_count = [0] * self.nvoq
        self.next_seq = 0
        self.grants = {}
        self.late_next = []
        self.late_pending = {}
        self.unsolicited = {}
        self.faults = {}
        self.report_override = {}
        self.report_drop_rate = 0.0
        self.report_drop_enabled = False
        self.answering = True
        self.idle_answer_slots = set()
        self.downlink_log = None
        self.drain_rate = math.inf
        self._drain_credit = 0.0
        self.egress = deque()
        self.held = [0, 0]
        self.last_delivered = None
        self.expected_delivered = None
        self.received = {}
        self.received_before = set()
        self.sent = {}
        self.answers = []
        self.fence_state = None
        self.fence_history = []
        self.grant_log = []
        self.stats = CardStats()
        self.occupancy = []
        self.occupancy_first_slot = None
        self.arrival_first_slot = 0
        self.arrival_voq = np.zeros(0, dtype=np.int64)
        self.large_build = nports == LARGE_BUILD_PORTS
        self.pointer_a = 0
        self.pointer_b = 0
        self.changed_at = [None] * self.nvoq
        self.last_reported = [None] * self.nvoq
        self.max_report_gap = [0] * self.nvoq
        self.report_log = []
        self.pending_header = None

    # Traffic

    def set_traffic(self, rates, first_slot, last_slot):
        """Draw arrivals for slots first_slot .. last_slot-1.

        `rates` has shape (nports, 2): probability per slot of a cell for (output, class); the sum is at
        most 1. The draws depend only on the seed and the slot count, so a rerun with the same seed
        offers the same cells. ``arrival_voq[s - first_slot]`` is the VOQ of slot s or -1."""
        rates = np.asarray(rates, dtype=float).reshape(self.nvoq)
        if rates.sum() > 1.0 + 1e-12:
            raise ValueError(f"port {self.port}: arrival rates sum to {rates.sum()}, above 1")
        draws = self.arrival_rng.random(last_slot - first_slot)
        voq = np.searchsorted(np.cumsum(rates), draws, side="right")
        self.arrival_voq = np.where(voq < self.nvoq, voq, -1)
        self.arrival_first_slot = first_slot

    def stop_traffic(self, slot):
        """Offer no cell from `slot` on."""
        index = max(0, slot - self.arrival_first_slot)
        self.arrival_voq = self.arrival_voq[:index]

    def _arrive(self, slot):
        index = slot - self.arrival_first_slot
        if index < 0 or index >= len(self.arrival_voq):
            return
        voq = int(self.arrival_voq[index])
        if voq < 0:
            return
        dest, cls = divmod(voq, 2)
        seq = self.next_seq
        self.next_seq += 1
        self.voq[voq].append((seq, slot))
        self.stats.arrivals += 1
        self._changed(voq, slot)

    def add_cells(self, dest, cls, count, slot):
        """Put `count` cells into VOQ (dest, cls) at once, outside the arrival process."""
        voq = 2 * dest + cls
        for _ in range(count):
            self.voq[voq].append((self.next_seq, slot))
            self.next_seq += 1
            self.stats.arrivals += 1
        self._changed(voq, slot)

    def _changed(self, voq, slot):
        if self.changed_at[voq] is None:
            self.changed_at[voq] = slot

    def occupancy_total(self):
        """Cells held in all VOQs."""
        return sum(len(queue) for queue in self.voq)

    # Uplink

    def build_cell(self, slot):
        """Return (cell bytes, cell type) for the cell that enters the crossbar in `slot`.

        Faults the card wants on this cell (a late answer's header error) are left in
        ``faults[slot]`` for the PCS."""
        self._arrive(slot)
        self._drain()
        grant = self.grants.pop(slot, None)
        late = self.late_pending.pop(slot, None)
        if late is not None:
            if grant is not None:
                self.answers.append(GrantAnswer(grant, None, displaced=True))
            grant, fault = late
            if fault is not None:
                self.faults.setdefault(slot, []).append(fault)
        elif grant is not None and self.late_next and self.voq[2 * grant.port + grant.cls]:
            delay, fault = self.late_next.pop(0)
            self.late_pending[slot + delay] = (grant, fault)
            self.answers.append(GrantAnswer(grant, None, deferred_to=slot + delay))
            grant = None
        cell_type = crc.CELL_IDLE
        dest = 0
        cls = 0
        stamp = 0
        payload = crc.ZERO_PAYLOAD
        if grant is None and slot in self.unsolicited:
            dest, cls = self.unsolicited.pop(slot)
            if not self.voq[2 * dest + cls]:
                self.add_cells(dest, cls, 1, slot)
            grant = Grant(None, slot, dest, cls, slot & crc.STAMP_MASK)
        if grant is not None:
            voq = 2 * grant.port + grant.cls
            if self.answering and slot not in self.idle_answer_slots and self.voq[voq]:
                seq, arrival_slot = self.voq[voq].popleft()
                if grant.tx_slot is not None:
                    self.grant_count[voq] = (self.grant_count[voq] + 1) % GRANT_COUNT_MOD
                self._changed(voq, slot)
                cell_type = crc.CELL_DATA
                dest = grant.port
                cls = grant.cls
                stamp = grant.stamp
                payload = crc.build_payload(self.port, dest, cls, seq, arrival_slot)
                self.sent[seq] = SentCell(slot, self.port, dest, cls, seq, stamp, grant.tx_slot)
                self.stats.sent_data += 1
                self.answers.append(GrantAnswer(grant, seq, slot - grant.answer_slot))
            else:
                self.stats.sent_idle_granted += 1
                self.answers.append(GrantAnswer(grant, None))
        report_a, report_b = self._reports(slot)
        self.report_log.append((slot, tuple((report.port, report.cls) for report in (report_a, report_b) if report.valid)))
        header = crc.UpHeader(
            cell_type=cell_type,
            dest=dest,
            cls=cls,
            stamp=stamp,
            report_a=report_a,
            report_b=report_b,
            freed=self.freed(),
        )
        self._sample(slot)
        return crc.build_cell(header.pack(), payload), cell_type

    def freed(self):
        """Freed counts (class 0, class 1): last delivered count read minus cells held, mod 65536."""
        if self.last_delivered is None:
            return (0, 0)
        return tuple((self.last_delivered[cls] - self.held[cls]) & crc.COUNT_MASK for cls in range(2))

    def _report(self, voq, slot):
        gap_from = self.last_reported[voq]
        if gap_from is not None:
            self.max_report_gap[voq] = max(self.max_report_gap[voq], slot - gap_from)
        self.last_reported[voq] = slot
        self.changed_at[voq] = None
        dropped = self.report_drop_enabled and self.error_rng.random() < self.report_drop_rate
        if dropped:
            self.stats.report_drops += 1
            return crc.Report()
        return crc.Report(
            valid=1,
            port=voq // 2,
            cls=voq % 2,
            occupancy=min(OCC_MAX, len(self.voq[voq])),
            grant_count=self.grant_count[voq],
        )

    def _reports(self, slot):
        if slot in self.report_override:
            return self.report_override.pop(slot)
        if self.large_build:
            half = self.nports
            voq_a = self.pointer_a
            voq_b = half + self.pointer_b
            self.pointer_a = (self.pointer_a + 1) % half
            self.pointer_b = (self.pointer_b + 1) % half
            return self._report(voq_a, slot), self._report(voq_b, slot)
        voq_a = self.pointer_a
        self.pointer_a = (self.pointer_a + 1) % self.nvoq
        report_a = self._report(voq_a, slot)
        candidates = [(changed, voq) for voq, changed in enumerate(self.changed_at) if changed is not None]
        if not candidates:
            return report_a, crc.Report()
        return report_a, self._report(min(candidates)[1], slot)

    def _sample(self, slot):
        if self.occupancy_first_slot is None:
            self.occupancy_first_slot = slot
        self.occupancy.append(self.occupancy_total())

    # Downlink

    def _drain(self):
        if math.isinf(self.drain_rate):
            count = len(self.egress)
        else:
            self._drain_credit = min(self._drain_credit + self.drain_rate, max(1.0, self.drain_rate))
            count = min(len(self.egress), int(self._drain_credit))
            self._drain_credit -= count
        for _ in range(count):
            self.held[self.egress.popleft()] -= 1

    def downlink_header(self, tx_slot, header):
        """Read the header word of the downlink cell of `tx_slot`: record its grant and fence state."""
        fields, crc_ok = crc.header_fields(header)
        self.pending_header = (tx_slot, fields, crc_ok)
        if not crc_ok:
            return
        down = crc.DownHeader.unpack(fields)
        if down.fence_state != self.fence_state:
            self.fence_history.append((tx_slot, down.fence_state))
            self.fence_state = down.fence_state
        if down.grant_valid:
            answer_slot = tx_slot + self.latency
            if down.grant_port >= self.nports:
                self.fail(f"tx slot {tx_slot} port {self.port}: grant names output {down.grant_port}")
            if down.grant_stamp != answer_slot & crc.STAMP_MASK:
                self.fail(
                    f"tx slot {tx_slot} port {self.port}: grant stamp {down.grant_stamp:#x}, "
                    f"expected {(answer_slot & crc.STAMP_MASK):#x} for L={self.latency}"
                )
            grant = Grant(tx_slot, answer_slot, down.grant_port, down.grant_cls, down.grant_stamp)
            self.grants[answer_slot] = grant
            self.grant_log.append(grant)
            self.stats.grants += 1

    def downlink_cell(self, tx_slot, cell):
        """Check the whole downlink cell of `tx_slot` (its header was passed to downlink_header)."""
        header_slot, fields, crc_ok = self.pending_header
        self.pending_header = None
        if header_slot != tx_slot:
            self.fail(f"tx slot {tx_slot} port {self.port}: downlink cell without its header word")
        if not crc_ok:
            self.stats.downlink_unreadable += 1
            self.expected_delivered = None
            return
        down = crc.DownHeader.unpack(fields)
        where = f"tx slot {tx_slot} port {self.port}"
        if self.downlink_log is not None:
            marks = (down.mark_degraded, down.mark_pcs_error, down.mark_crc_error)
            zero_words = tuple(not any(word) for word in crc.cell_words(cell))
            self.downlink_log[tx_slot] = DownlinkRecord(down.cell_type, down.source, down.cls, marks, zero_words)
        if down.reserved:
            self.fail(f"{where}: downlink reserved bits {down.reserved:#x}, expected 0")
        if down.cell_type == crc.CELL_DATA:
            self._receive_data(tx_slot, down, cell, where)
        elif down.cell_type == crc.CELL_IDLE:
            self.stats.received_idle += 1
            marks = (down.mark_degraded, down.mark_pcs_error, down.mark_crc_error)
            if down.source or down.cls or any(marks):
                self.fail(f"{where}: idle cell with source {down.source} class {down.cls} marks {marks}, expected 0")
            if cell[crc.HDR_BYTES :] != crc.ZERO_PAYLOAD:
                self.fail(f"{where}: idle cell with a nonzero payload")
        else:
            self.fail(f"{where}: downlink type {down.cell_type}, expected 0 or 1")
        self._check_delivered(down, where)
        self.last_delivered = down.delivered

    def _receive_data(self, tx_slot, down, cell, where):
        data = crc.parse_payload(cell[crc.HDR_BYTES :])
        marks = (down.mark_degraded, down.mark_pcs_error, down.mark_crc_error)
        self.stats.received_data += 1
        if not data.crc_ok:
            self.stats.crc32_failures += 1
            if not (down.mark_crc_error or down.mark_pcs_error):
                self.fail(f"{where}: CRC-32 fails on a cell from {down.source} with no error mark")
        elif down.mark_crc_error:
            self.fail(f"{where}: CRC error mark on a cell from {down.source} whose CRC-32 is good")
        if data.crc_ok:
            if data.dest != self.port:
                self.fail(f"{where}: misrouted cell source {data.source} seq {data.seq} for output {data.dest}")
            if data.source != down.source or data.cls != down.cls:
                self.fail(
                    f"{where}: header names source {down.source} class {down.cls}, "
                    f"payload source {data.source} class {data.cls} seq {data.seq}"
                )
            key = (data.source, data.seq)
            if key in self.received_before:
                self.fail(f"{where}: duplicate cell source {data.source} seq {data.seq}, delivered before a reset")
            if key in self.received:
                first = self.received[key]
                self.fail(f"{where}: duplicate cell source {data.source} seq {data.seq}, first at tx slot {first.tx_slot}")
            self.received[key] = Received(tx_slot, data.source, data.cls, data.seq, True, marks)
        else:
            # The card data in word 0 names a cell whose later words were hit
            named = data.meta_ok and data.source == down.source and data.dest == self.port
            seq = data.seq if named else None
            self.received[("corrupt", tx_slot)] = Received(tx_slot, down.source, down.cls, seq, False, marks)
        self.stats.per_source[down.source] = self.stats.per_source.get(down.source, 0) + 1
        self.egress.append(down.cls)
        self.held[down.cls] += 1

    def _check_delivered(self, down, where):
        if self.expected_delivered is not None:
            expected = list(self.expected_delivered)
            if down.cell_type == crc.CELL_DATA:
                expected[down.cls] = (expected[down.cls] + 1) & crc.COUNT_MASK
            if tuple(down.delivered) != tuple(expected):
                self.fail(f"{where}: delivered counts {down.delivered}, expected {tuple(expected)}")
        self.expected_delivered = tuple(down.delivered)

    def new_epoch(self):
        """Set aside sent and received cells and answers; keep the received keys for duplicate checks."""
        self.received_before.update(key for key in self.received if key[0] != "corrupt")
        self.received = {}
        self.sent = {}
        self.answers = []
        self.grant_log = []
        self.stats = CardStats()

    def fabric_reset(self):
        """Forget what the fabric told the card before a fabric reset: grants, delivered counts."""
        self.grants.clear()
        self.late_pending.clear()
        self.faults.clear()
        self.last_delivered = None
        self.expected_delivered = None
        self.pending_header = None
        self.fence_state = None
