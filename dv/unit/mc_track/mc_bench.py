"""Cycle driver and checker for the multicast tracker.

The bench plays link_rx, commit, fence and csr on the timeline of the interface specification: MC reports
held for their slot, MC grants strobed at phase 3, fence states shown from phase 1 and group writes in any
cycle. Cycle 0 is the cycle in which reset is released, and outputs are read in the cycle they are shown.
Every cycle the same inputs go to the reference model's cycle timing, and every output of the unit is
compared with the model's."""

import os
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from model.mc_model import PASS_DECIDED, PAST_SPAN_PROTO, McTrackCycles, McTrackModel

# The loop latency names answer slots in the model's grant history, which this unit never answers
MODEL_LATENCY = 8
CLOCK_PS = 2084  # nearest even period to 480 MHz; the clock needs equal halves
NCLASSES = 2
WINDOW = 4
SEQ_MOD = 256
AGE_W = 12
REPORT_W = 17
GRANT_W = 12
CELL_W = 21
FENCE_STATE_W = 2
DOWN, RESYNC, UP, DEGRADED = range(4)
SCHEDULED = (UP, DEGRADED)


def nports_from_env():
    return int(os.environ.get("CHX_NPORTS", "8"))


def lost_width(nports):
    return (9 * nports).bit_length()


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack_array(values, width):
    packed = 0
    for index, value in enumerate(values):
        packed |= (value & ((1 << width) - 1)) << (index * width)
    return packed


def mask_of(outputs):
    mask = 0
    for output in outputs:
        mask |= 1 << output
    return mask


def pack_report(valid, cls, seq, group):
    return (valid << 16) | (cls << 15) | ((seq % SEQ_MOD) << 7) | group


def pack_grant(valid, cls, window, seq):
    return (valid << 11) | (cls << 10) | (window << 8) | (seq % SEQ_MOD)


class Outputs:
    """The unit's outputs in one cycle, unpacked."""

    def __init__(self, dut, nports):
        self.nports = nports
        self.grantable_bits = dut.mc_sched_grantable.value.to_unsigned()
        self.window_bits = dut.mc_sched_window.value.to_unsigned()
        self.cell_bits = dut.mc_sched_cell.value.to_unsigned()
        self.released_bits = dut.mc_tx_released.value.to_unsigned()
        self.lost_bits = dut.mc_csr_lost.value.to_unsigned()
        self.conflict_bits = dut.mc_csr_conflict.value.to_unsigned()
        self.past_range_bits = dut.mc_csr_past_range.value.to_unsigned()

    def grantable(self, port, cls):
        """Output -> window index of every grantable copy of (input, class)."""
        result = {}
        for output in range(self.nports):
            index = (port * NCLASSES + cls) * self.nports + output
            if self.grantable_bits >> index & 1:
                result[output] = field(self.window_bits, index, 2)
        return result

    def cell(self, port, cls, window):
        """(active, seq, age) of one window entry."""
        value = field(self.cell_bits, (port * NCLASSES + cls) * WINDOW + window, CELL_W)
        return value >> 20, (value >> AGE_W) & 0xFF, value & ((1 << AGE_W) - 1)

    def released(self, port, cls):
        return field(self.released_bits, port * NCLASSES + cls, 8)

    def lost(self, port):
        return field(self.lost_bits, port, lost_width(self.nports))

    def conflict(self, port):
        return self.conflict_bits >> port & 1

    def past_range(self, port):
        return self.past_range_bits >> port & 1


class McBench:
    """Drives chx_mc_track cycle by cycle and keeps the outputs of every cycle."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.nports = nports_from_env()
        self.random = random.Random(seed)
        self.cycle = 0
        self.fence = [DOWN] * self.nports
        self._fence_next = {}
        self._group_writes = deque()
        self._reports = {}
        self._grants = {}
        self.now = None
        self.lost_total = [0] * self.nports
        self.conflicts = [0] * self.nports
        self.past_ranges = [0] * self.nports
        self.listeners = []
        self._release = False
        self.model = None
        self.checked_cycles = 0
        self._held_reports = [None] * self.nports

    # Stimulus, taken at the first cycle that can carry it
    def write_group(self, group, outputs):
        self._group_writes.append((group, mask_of(outputs)))

    def set_fence(self, port, state):
        """The fence shows the new state from the next phase-1 cycle."""
        self._fence_next[port] = state

    def report(self, port, cls, seq, group):
        """MC report of the uplink cell of the next slot that starts."""
        self._reports[port] = (cls, seq, group)

    def grant(self, port, cls, window, seq, outputs):
        """MC grant strobed at the next phase 3."""
        self._grants[port] = (cls, window, seq, mask_of(outputs))

    # Time
    @property
    def phase(self):
        return self.cycle % 4

    @property
    def slot(self):
        return self.cycle // 4

    async def start(self, reset_cycles=4):
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        await self.reset(reset_cycles)

    async def reset(self, cycles=3):
        """Assert reset at a falling edge and release it at a later one, which starts cycle 0."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self._drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self._check_reset_outputs()
        self.cycle = 0
        self.fence = [DOWN] * self.nports
        self._fence_next = {}
        self._group_writes.clear()
        self._reports = {}
        self._grants = {}
        self._held_reports = [None] * self.nports
        self._release = True
        self.model = McTrackCycles(McTrackModel(self.nports, latency=MODEL_LATENCY, past_span=PAST_SPAN_PROTO,
                                                pass_rule=PASS_DECIDED, learn_in_down=False, strict=True))

    def _drive_idle(self):
        dut = self.dut
        dut.slot_phase.value = 0
        dut.fence_state.value = 0
        dut.rx_mc_report.value = 0
        dut.commit_mc_grant.value = 0
        dut.commit_mc_grant_outputs.value = 0
        dut.commit_mc_grant_strobe.value = 0
        dut.csr_mc_group_write.value = 0
        dut.csr_mc_group_index.value = 0
        dut.csr_mc_group_outputs.value = 0

    def _check_reset_outputs(self):
        outputs = Outputs(self.dut, self.nports)
        busy = (outputs.grantable_bits | outputs.released_bits | outputs.lost_bits | outputs.conflict_bits
                | outputs.past_range_bits)
        assert busy == 0, "outputs not at their reset values while in reset"
        for port in range(self.nports):
            for cls in range(NCLASSES):
                for window in range(WINDOW):
                    cell = outputs.cell(port, cls, window)
                    assert cell == (0, window, 0), f"input {port} class {cls} entry {window} in reset: {cell}"

    async def cycles(self, count):
        for _ in range(count):
            await self._step()

    async def slots(self, count):
        await self.cycles(4 * count)

    async def to_phase(self, phase):
        """Run until the current cycle has the given phase (the step into it is done)."""
        while self.now is None or self.phase != phase:
            await self._step()

    async def _step(self):
        """Advance to the next cycle: read its outputs, then drive its inputs."""
        await FallingEdge(self.dut.clk)
        if self._release:
            self.dut.rst_n.value = 1
            self._release = False
            self.now = None
        else:
            self.cycle += 1
        self.now = Outputs(self.dut, self.nports)
        for port in range(self.nports):
            self.lost_total[port] += self.now.lost(port)
            self.conflicts[port] += self.now.conflict(port)
            self.past_ranges[port] += self.now.past_range(port)
        grants, group_write = self._drive()
        expected = self.model.clock(list(self.fence), self._held_reports, grants, group_write)
        self._compare(expected)
        for listener in self.listeners:
            listener(self)

    def _compare(self, expected):
        """Compare every output of this cycle with the model's."""
        now = self.now
        where = f"cycle {self.cycle} (slot {self.slot} phase {self.phase})"
        for port in range(self.nports):
            for cls in range(NCLASSES):
                model_grantable = {output: expected.window[port][cls][output] for output in range(self.nports)
                                   if expected.grantable[port][cls][output]}
                assert now.grantable(port, cls) == model_grantable, (
                    f"{where} input {port} class {cls}: grantable {now.grantable(port, cls)}, model {model_grantable}")
                for window in range(WINDOW):
                    got = now.cell(port, cls, window)
                    active, seq, age = expected.cells[port][cls][window]
                    assert got == (int(active), seq, age), (
                        f"{where} input {port} class {cls} entry {window}: (active, seq, age) {got}, "
                        f"model {(int(active), seq, age)}")
                assert now.released(port, cls) == expected.released[port][cls], (
                    f"{where} input {port} class {cls}: released {now.released(port, cls)}, "
                    f"model {expected.released[port][cls]}")
            assert now.lost(port) == expected.lost[port], (
                f"{where} input {port}: lost {now.lost(port)}, model {expected.lost[port]}")
            assert now.conflict(port) == int(expected.conflict[port]), (
                f"{where} input {port}: conflict {now.conflict(port)}, model {int(expected.conflict[port])}")
            assert now.past_range(port) == int(expected.past_range[port]), (
                f"{where} input {port}: past range {now.past_range(port)}, model {int(expected.past_range[port])}")
        self.checked_cycles += 1

    def _drive(self):
        dut = self.dut
        rng = self.random
        nports = self.nports
        dut.slot_phase.value = self.phase

        if self.phase == 1 and self._fence_next:
            for port, state in self._fence_next.items():
                self.fence[port] = state
            self._fence_next = {}
        dut.fence_state.value = pack_array(self.fence, FENCE_STATE_W)

        if self.phase == 0:
            reports = []
            for port in range(nports):
                if port in self._reports:
                    cls, seq, group = self._reports.pop(port)
                    self._held_reports[port] = (cls, seq % SEQ_MOD, group, None)
                    reports.append(pack_report(1, cls, seq, group))
                else:
                    self._held_reports[port] = None
                    reports.append(pack_report(0, rng.randrange(2), rng.randrange(SEQ_MOD), rng.randrange(128)))
            dut.rx_mc_report.value = pack_array(reports, REPORT_W)

        # Grants outside phase 3 carry junk with the strobe low
        strobe = self.phase == 3 and bool(self._grants)
        grants = []
        outputs = []
        model_grants = [None] * nports if strobe else None
        for port in range(nports):
            if strobe and port in self._grants:
                cls, window, seq, mask = self._grants.pop(port)
                grants.append(pack_grant(1, cls, window, seq))
                outputs.append(mask)
                model_grants[port] = (cls, seq % SEQ_MOD, mask)
            else:
                grants.append(pack_grant(int(not strobe and rng.random() < 0.5), rng.randrange(2), rng.randrange(4),
                                         rng.randrange(SEQ_MOD)))
                outputs.append(rng.randrange(1 << nports))
        dut.commit_mc_grant.value = pack_array(grants, GRANT_W)
        dut.commit_mc_grant_outputs.value = pack_array(outputs, nports)
        dut.commit_mc_grant_strobe.value = int(strobe)

        group_write = None
        if self._group_writes:
            group_write = self._group_writes.popleft()
            dut.csr_mc_group_write.value = 1
            dut.csr_mc_group_index.value = group_write[0]
            dut.csr_mc_group_outputs.value = group_write[1]
        else:
            dut.csr_mc_group_write.value = 0
            dut.csr_mc_group_index.value = rng.randrange(128)
            dut.csr_mc_group_outputs.value = rng.randrange(1 << nports)
        return model_grants, group_write
