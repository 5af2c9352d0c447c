"""Receive link reference model.

A cell whose word 0 is on the pins in cycle c enters slot ceil((c + 2) / 4) and word k leaves on
rx_xbar_word in cycle 4s + k. Cycle 0 is the first cycle out of reset, at phase 0.
"""

import bisect
from dataclasses import dataclass, field

try:
    from .cell_format import (CELL_DATA, CELL_WORDS, UP_FIELDS, WORD_BYTES, header_value, payload_crc_good,
                              unpack_fields, uplink_header_good, words_to_cell)
except ImportError:
    from cell_format import (CELL_DATA, CELL_WORDS, UP_FIELDS, WORD_BYTES, header_value, payload_crc_good,
                             unpack_fields, uplink_header_good, words_to_cell)

WINDOW_CELLS = 1024
HDR_LOSS_SLOTS = 3
FRAMING_LOSS_SLOTS = 2


class PinStream:
    """Per-cycle pin values of one receive port. Defaults: no word, link up."""

    def __init__(self, cycles, link_up=1):
        self.cycles = cycles
        self.valid = [0] * cycles
        self.sop = [0] * cycles
        self.error = [0] * cycles
        self.link_up = [link_up] * cycles
        self.data = [0] * cycles

    def put_cell(self, start, cell, pcs=(0, 0, 0, 0), words=CELL_WORDS):
        """Put the first `words` words of 256-byte `cell` on the pins from cycle `start`, SOP with word 0."""
        for k in range(words):
            cycle = start + k
            if cycle >= self.cycles:
                break
            self.valid[cycle] = 1
            self.sop[cycle] = 1 if k == 0 else 0
            self.error[cycle] = pcs[k]
            self.data[cycle] = int.from_bytes(cell[WORD_BYTES * k : WORD_BYTES * (k + 1)], "little")

    def set_link(self, first, last, value):
        for cycle in range(first, min(last, self.cycles)):
            self.link_up[cycle] = value


@dataclass
class ModelCell:
    start: int
    words: list = field(default_factory=list)
    pcs: list = field(default_factory=list)
    cut_cycle: int = None
    cut_index: int = None


@dataclass
class SlotExpect:
    """Expected slot-held outputs of one slot and the payload verdict it hands to the next."""

    cell: int = 0
    report_a: int = 0
    report_b: int = 0
    freed_valid: int = 0
    freed: int = 0
    link: int = 0
    words: tuple = (0, 0, 0, 0)
    payload: int = 0
    events: int = 0
    header_ok: int = 0
    header_error: int = 0
    payload_error: int = 0
    framing: int = 0


# Packed bit positions of the output structs
RX_CELL_PRESENT = 17
RX_CELL_HEADER_OK = 16
LINK_UP, LINK_GOOD_HEADER, LINK_FRAMING_LOST, LINK_HEADER_LOST, LINK_DEGRADED = 6, 5, 4, 3, 2
LINK_WINDOW_BAD, LINK_WINDOW_GOOD = 1, 0
EV_CELL, EV_HEADER, EV_FRAMING, EV_PAYLOAD, EV_PCS = 4, 3, 2, 1, 0
PAYLOAD_CRC_ERROR, PAYLOAD_PCS_ERROR = 1, 0


def pack_rx_cell(present, header_ok, fields):
    """rx_slot_cell of a slot: present, header_ok, then type, dest, class and stamp of uplink header value H."""
    if not present:
        return 0
    up = unpack_fields(UP_FIELDS, fields)
    return ((1 << RX_CELL_PRESENT) | (header_ok << RX_CELL_HEADER_OK) | (up["type"] << 14) | (up["dest"] << 9)
            | (up["cls"] << 8) | up["stamp"])


class LinkRxModel:
    """Expected outputs of chx_link_rx for a pin stream and a configuration."""

    def __init__(self, stream, degrade_threshold=64, clear_threshold=8):
        self.stream = stream
        self.degrade_threshold = degrade_threshold
        self.clear_threshold = clear_threshold
        self.cells = []
        self.framing_cycles = []
        self.link_cut_cycles = []
        self._delineate()
        self.slots = stream.cycles // 4 + 2
        self.presented = {}
        for cell in self.cells:
            slot = (cell.start + 5) // 4
            entered = cell.cut_cycle is None or cell.cut_cycle >= 4 * slot
            if entered and slot < self.slots:
                self.presented[slot] = cell
        self.expect = [SlotExpect() for _ in range(self.slots)]
        self._slot_outputs()

    def _delineate(self):
        s = self.stream
        current = None
        for c in range(s.cycles):
            word = s.valid[c] and s.link_up[c]
            sop = word and s.sop[c]
            if current is not None and (not word or sop):
                current.cut_cycle = c
                current.cut_index = len(current.words)
                if s.link_up[c]:
                    self.framing_cycles.append(c)
                else:
                    self.link_cut_cycles.append(c)
                current = None
            if sop:
                current = ModelCell(start=c, words=[s.data[c]], pcs=[s.error[c]])
                self.cells.append(current)
            elif current is not None and word:
                current.words.append(s.data[c])
                current.pcs.append(s.error[c])
                if len(current.words) == CELL_WORDS:
                    current = None
        # A cell still open at the end of the stream may only be one whose slot lies beyond it
        if current is not None:
            assert 4 * ((current.start + 5) // 4) >= s.cycles, f"stream ends inside the cell of cycle {current.start}"
            self.cells.remove(current)

    def _link_up_at(self, cycle):
        return self.stream.link_up[cycle] if 0 <= cycle < self.stream.cycles else 0

    def _sop_in(self, first, last):
        s = self.stream
        return any(s.valid[c] and s.sop[c] and s.link_up[c] for c in range(max(first, 0), min(last + 1, s.cycles)))

    def _slot_outputs(self):
        framing_per_slot = {}
        for c in self.framing_cycles:
            framing_per_slot[c // 4] = framing_per_slot.get(c // 4, 0) + 1
        # Cell outputs, payload verdicts and events per slot; slot 0 holds reset values
        for s in range(self.slots):
            e = self.expect[s]
            cell = self.presented.get(s)
            payload = 0
            pcs_event = 0
            if cell is not None:
                head = cell.words[0].to_bytes(WORD_BYTES, "little")
                fields, _ = header_value(head)
                e.header_ok = int(uplink_header_good(head, cell.pcs[0]))
                e.cell = pack_rx_cell(1, e.header_ok, fields)
                up = unpack_fields(UP_FIELDS, fields)
                if e.header_ok:
                    e.report_a = up["report_a"]
                    e.report_b = up["report_b"]
                    e.freed_valid = 1
                    e.freed = (up["freed_1"] << 16) | up["freed_0"]
                truncated = cell.cut_cycle is not None
                limit = cell.cut_index if truncated else CELL_WORDS
                e.words = tuple(cell.words[k] if k < limit else 0 for k in range(CELL_WORDS))
                if e.header_ok and up["type"] == CELL_DATA:
                    if truncated:
                        payload = (1 << PAYLOAD_CRC_ERROR) | (1 << PAYLOAD_PCS_ERROR)
                    else:
                        cell_bytes = words_to_cell(cell.words)
                        crc_error = int(not payload_crc_good(cell_bytes))
                        pcs_error = int(any(cell.pcs[1:]))
                        payload = (crc_error << PAYLOAD_CRC_ERROR) | (pcs_error << PAYLOAD_PCS_ERROR)
                # PCS_ERRORS counts a cell with a PCS flag at the pins on any word it delivered, a cell cut late
                # included; the marks the fabric adds to a late cell are not such flags
                pcs_event = int(any(cell.pcs))
            e.payload = payload
            present = int(cell is not None)
            e.framing = framing_per_slot.get(s, 0)
            # A cell cut after its slot began counts as a framing error, never as a header error
            e.header_error = int(present and not e.header_ok and cell.cut_cycle is None)
            e.payload_error = int(payload != 0)
            e.events = (
                (present << EV_CELL)
                | (e.header_error << EV_HEADER)
                | (int(e.framing > 0) << EV_FRAMING)
                | (e.payload_error << EV_PAYLOAD)
                | (pcs_event << EV_PCS)
            )
        # Event pulses: the slot's events at phase 0 of the next slot, then one framing pulse a cycle for
        # each framing error beyond the first
        self.pulses = []
        for s in range(self.slots - 1):
            e = self.expect[s]
            if e.events:
                self.pulses.append((4 * (s + 1), e.events))
            for extra in range(1, e.framing):
                self.pulses.append((4 * (s + 1) + extra, 1 << EV_FRAMING))
        # Error window over the event pulses, with the flag after each pulse
        self.window_ends = []
        self.window_verdicts = {}
        self.degraded_steps = []
        degraded = 0
        window_cells = 0
        window_errors = 0
        for cycle, events in self.pulses:
            if events & ((1 << EV_CELL) | (1 << EV_FRAMING)):
                window_cells += 1
                window_errors += int(bool(events & ((1 << EV_HEADER) | (1 << EV_PAYLOAD) | (1 << EV_FRAMING))))
                if window_cells == WINDOW_CELLS:
                    bad = window_errors >= self.degrade_threshold
                    good = not bad and window_errors <= self.clear_threshold
                    if bad:
                        degraded = 1
                    elif good:
                        degraded = 0
                    # A window that ends in cycle c reaches the link status of slot ceil((c + 2) / 4)
                    verdict_slot = (cycle + 5) // 4
                    verdict = self.window_verdicts.get(verdict_slot, (0, 0))
                    self.window_verdicts[verdict_slot] = (verdict[0] | int(bad), verdict[1] | int(good))
                    self.window_ends.append((cycle // 4 - 1, window_errors, degraded))
                    window_cells = 0
                    window_errors = 0
            self.degraded_steps.append((cycle, degraded))
        self.degraded_cycles = [cycle for cycle, _ in self.degraded_steps]
        # Link status loaded at each boundary 4s - 1 for slot s
        missing = 0
        header_run = 0
        for s in range(1, self.slots):
            e = self.expect[s]
            boundary = 4 * s - 1
            link_up = self._link_up_at(boundary)
            sop_seen = self._sop_in(boundary - 4, boundary - 1)
            missing = 0 if (not link_up or sop_seen) else min(FRAMING_LOSS_SLOTS, missing + 1)
            # Count every slot without an entered cell as a lost header, discarded or never started
            if not link_up:
                header_run = 0
            elif s in self.presented and e.header_ok:
                header_run = 0
            else:
                header_run = min(HDR_LOSS_SLOTS, header_run + 1)
            # The degraded flag at the boundary follows the window pulses of earlier cycles
            degraded = self._degraded_before(boundary)
            e.link = (
                (link_up << LINK_UP)
                | (e.freed_valid << LINK_GOOD_HEADER)
                | (int(bool(link_up and missing == FRAMING_LOSS_SLOTS)) << LINK_FRAMING_LOST)
                | (int(header_run == HDR_LOSS_SLOTS) << LINK_HEADER_LOST)
                | (degraded << LINK_DEGRADED)
                | (self.window_verdicts.get(s, (0, 0))[0] << LINK_WINDOW_BAD)
                | (self.window_verdicts.get(s, (0, 0))[1] << LINK_WINDOW_GOOD)
            )

    def _degraded_before(self, cycle):
        index = bisect.bisect_left(self.degraded_cycles, cycle)
        return self.degraded_steps[index - 1][1] if index else 0

    def expected_at(self, cycle):
        """Expected outputs in `cycle`: dict of signal name to integer value."""
        slot, phase = divmod(cycle, 4)
        e = self.expect[slot]
        previous = self.expect[slot - 1] if slot > 0 else SlotExpect()
        return {
            "rx_xbar_word": e.words[phase],
            "rx_slot_cell": e.cell,
            "rx_track_report_a": e.report_a,
            "rx_track_report_b": e.report_b,
            "rx_credit_freed_valid": e.freed_valid,
            "rx_credit_freed": e.freed,
            "rx_fence_link": e.link,
            "rx_xbar_payload": previous.payload,
            "rx_csr_events": self._events_at(slot, phase, previous),
        }

    def _events_at(self, slot, phase, previous):
        if slot == 0:
            return 0
        if phase == 0:
            return previous.events
        return (1 << EV_FRAMING) if previous.framing > phase else 0
