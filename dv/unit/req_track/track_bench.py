"""Cycle driver and checker for the VOQ request tracker.

The bench plays slot_ctl, commit, link_rx and fence on the contract timeline: reports held for their
slot, the answer registered at 4s+1 with its strobe, the grant strobed at 4s+3 and held. It feeds the
same events to the tracker reference model in the cycles the contract applies them and compares every
output of every port in every cycle.

A configuration change is driven as csr drives it: the staged set changes at a slot boundary, the
apply strobe is raised in the last cycle of that slot, and the new values are live from the next slot."""

import os
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from model.slot_ctl_model import (FATE_EMPTY, FATE_FENCED, FATE_FENCED_SERVED, FATE_FORWARDED,  # noqa: F401
                                  FATE_HEADER_ERROR, FATE_MISMATCH, FATE_NONE, SERVED_FATES)
from model.tracker_model import ROUND_LATENCY, UPDATE_LATENCY, TrackerModel
from tb.packing import CFG_RESET, pack_array, pack_cfg

CLOCK_PS = 2084  # nearest even period to 480 MHz; the clock needs equal halves
PORT_W = 5
PORT_LIMIT = 1 << PORT_W
REPORT_W = 31
ANSWER_W = 10
GRANT_W = 7
UPDATE_W = 20
EVENTS_W = 3

ANSWER_PHASE = 2
REPORT_A_PHASE = 3
REPORT_B_PHASE = 0
GRANT_PHASE = 1

def nports_from_env():
    return int(os.environ.get("CHX_NPORTS", "8"))


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack_report(valid, output, cls, occupancy, grant_count):
    return (valid << 30) | (output << 25) | (cls << 24) | (occupancy << 12) | grant_count


def pack_answer(granted, output, cls, fate):
    return (granted << 9) | (output << 4) | (cls << 3) | fate


def pack_grant(valid, output, cls):
    return (valid << 6) | (output << 1) | cls


class SlotPlan:
    """Stimulus of one slot, per ingress port.

    answers: port -> (output, class, fate) for the answer of this slot (granted).
    reports_a, reports_b: port -> (output, class, occupancy, grant_count), valid reports.
    grants: port -> (output, class), strobed in phase 3 of this slot for the next tx slot.
    resync: port -> phase of the fence_resync_start pulse in this slot.
    cfg: configuration fields staged from phase 0 of this slot, loaded by the apply strobe in its phase 3
    and live from phase 0 of the next slot."""

    def __init__(self):
        self.answers = {}
        self.reports_a = {}
        self.reports_b = {}
        self.grants = {}
        self.resync = {}
        self.cfg = {}


class TrackBench:
    """Drives chx_req_track and checks it cycle by cycle against TrackerModel."""

    def __init__(self, dut, cfg=None, seed=1, log_every=0):
        self.dut = dut
        self.nports = nports_from_env()
        self.start_cfg = dict(cfg or {})
        self.cfg = dict(CFG_RESET)
        self.staged = dict(CFG_RESET)
        self._apply_slot = None
        self._loaded = None
        self.applies = 0
        self.model = TrackerModel(self.nports)
        self.random = random.Random(seed)
        self.log_every = log_every
        self.cycle = 0
        self.checked_updates = 0
        self.checked_events = 0
        self.last_update = {}
        self.observed = []
        self._expected = {}
        self._round_expected = {}
        self._plans = {}
        self._grant_pending = None
        self._report_b_pending = None

    async def start(self, reset_cycles=5):
        """Start the clock and hold reset with idle inputs."""
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        self.dut.rst_n.value = 0
        self._drive_idle()
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.clk)
        self._restart()

    async def reset(self, cycles=3):
        """Assert reset in mid-traffic; in-flight expectations are dropped with the unit's state."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self._drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self._check_reset_outputs()
        self._restart()

    def _restart(self):
        """Start from the reset configuration; the test's own configuration is applied in slot 0."""
        self.cycle = 0
        self.cfg = dict(CFG_RESET)
        self.staged = dict(CFG_RESET)
        self._apply_slot = None
        self._loaded = None
        self.model.reset()
        self._expected = {}
        self._round_expected = {}
        self._plans = {}
        self._grant_pending = None
        self._report_b_pending = None
        self.last_update = {}
        self._release = True

    def _drive_idle(self):
        dut = self.dut
        dut.cfg_staged.value = pack_cfg(CFG_RESET)
        dut.cfg_apply.value = 0
        dut.slot_phase.value = 0
        dut.slot_count.value = 0
        dut.rx_track_report_a.value = 0
        dut.rx_track_report_b.value = 0
        dut.slot_answer.value = 0
        dut.slot_answer_strobe.value = 0
        dut.commit_slot_grant.value = 0
        dut.commit_grant_strobe.value = 0
        dut.fence_resync_start.value = 0

    def _check_reset_outputs(self):
        updates = self.dut.track_weight_update.value.to_unsigned()
        events = self.dut.track_csr_events.value.to_unsigned()
        rounds = self.dut.track_fence_round_done.value.to_unsigned()
        assert updates == 0 and events == 0 and rounds == 0, (
            f"outputs not idle in reset: updates {updates:#x} events {events:#x} round_done {rounds:#x}")

    def _junk_report(self):
        return pack_report(0, self.random.randrange(PORT_LIMIT), self.random.randrange(2),
                           self.random.randrange(4096), self.random.randrange(4096))

    async def run(self, slots, plan_of_slot):
        """Run `slots` slots; plan_of_slot(slot) returns the SlotPlan of that slot."""
        await self.run_cycles(slots * 4, plan_of_slot)

    async def run_cycles(self, cycles, plan_of_slot):
        """Run `cycles` cycles, which need not end on a slot boundary."""
        first_slot = self.cycle // 4
        # Watchdog: the loop is bounded by the cycle count; a stalled simulator trips the test timeout.
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            if getattr(self, "_release", False):
                self.dut.rst_n.value = 1
                self._release = False
            cycle = self.cycle
            phase = cycle % 4
            slot = cycle // 4
            if phase == 0:
                self._plans[slot] = plan_of_slot(slot)
                self._plans.pop(slot - 3, None)
                self._slot_boundary(slot)
            self._check_outputs(cycle)
            self._drive(cycle, phase, slot)
            self._apply_model(cycle, phase, slot)
            if self.log_every and slot % self.log_every == 0 and phase == 0 and slot != first_slot:
                self.dut._log.info(f"slot {slot}: {self.checked_updates} updates checked")
            self.cycle += 1

    def _slot_boundary(self, slot):
        """Make the set loaded at this boundary live, then stage this slot's changes."""
        if self._loaded is not None:
            self.cfg = self._loaded
            self._loaded = None
            self.dut._log.info(f"slot {slot}: configuration live, age threshold {self.cfg['age_threshold']} "
                               f"VOQ limit {self.cfg['voq_limit']}")
        fields = dict(self.start_cfg) if slot == 0 else {}
        fields.update(self._plans[slot].cfg)
        if fields:
            self.staged.update(fields)
            self._apply_slot = slot
            self.dut._log.info(f"slot {slot}: configuration staged {fields}")

    def _drive(self, cycle, phase, slot):
        dut = self.dut
        plan = self._plans[slot]
        dut.cfg_staged.value = pack_cfg(self.staged)
        strobe = phase == 3 and self._apply_slot == slot
        dut.cfg_apply.value = int(strobe)
        if strobe:
            self._loaded = dict(self.staged)
            self.applies += 1
        dut.slot_phase.value = phase
        dut.slot_count.value = slot % 65536

        if phase == 0:
            reports_a = []
            reports_b = []
            for port in range(self.nports):
                report = plan.reports_a.get(port)
                reports_a.append(pack_report(1, *report) if report else self._junk_report())
                report = plan.reports_b.get(port)
                reports_b.append(pack_report(1, *report) if report else self._junk_report())
            dut.rx_track_report_a.value = pack_array(reports_a, REPORT_W)
            dut.rx_track_report_b.value = pack_array(reports_b, REPORT_W)

        if phase == 1:
            answers = []
            for port in range(self.nports):
                answer = plan.answers.get(port)
                if answer:
                    answers.append(pack_answer(1, *answer))
                else:
                    answers.append(pack_answer(0, self.random.randrange(PORT_LIMIT), self.random.randrange(2),
                                               self.random.choice([FATE_NONE, FATE_EMPTY])))
            dut.slot_answer.value = pack_array(answers, ANSWER_W)
        dut.slot_answer_strobe.value = int(phase == 1)

        if phase == 3:
            grants = []
            for port in range(self.nports):
                grant = plan.grants.get(port)
                if grant:
                    grants.append(pack_grant(1, *grant))
                else:
                    grants.append(pack_grant(0, self.random.randrange(PORT_LIMIT), self.random.randrange(2)))
            dut.commit_slot_grant.value = pack_array(grants, GRANT_W)
        dut.commit_grant_strobe.value = int(phase == 3)

        resync = 0
        for port, pulse_phase in plan.resync.items():
            if pulse_phase == phase:
                resync |= 1 << port
        dut.fence_resync_start.value = resync

    def _expect(self, cycle, port, update=None, reconcile=False, clamp=False, bad_port=False):
        self._expected.setdefault(cycle + UPDATE_LATENCY, {})[port] = (update, reconcile, clamp, bad_port)

    def _report(self, cycle, port, field, slot):
        outcome = self.model.report(port, *field, slot)
        update = self.model.update(port, field[0], field[1]) if outcome.accepted else None
        self._expect(cycle, port, update, outcome.reconcile, outcome.clamp, outcome.bad_port)

    def _apply_model(self, cycle, phase, slot):
        plan = self._plans[slot]
        model = self.model
        model.age_threshold = self.cfg["age_threshold"]
        model.voq_limit = self.cfg["voq_limit"]
        for port, pulse_phase in plan.resync.items():
            if pulse_phase == phase:
                model.resync(port)
        for port in range(self.nports):
            if phase == ANSWER_PHASE and port in plan.answers:
                output, cls, fate = plan.answers[port]
                assert model.record(port, output, cls).in_flight > 0, (
                    f"stimulus error: answer on port {port} VOQ {output}/{cls} with F = 0")
                model.answer(port, output, cls, forwarded=fate in SERVED_FATES, now=slot)
                self._expect(cycle, port, model.update(port, output, cls))
            elif phase == REPORT_A_PHASE and port in plan.reports_a:
                self._report(cycle, port, plan.reports_a[port], slot)
            elif phase == REPORT_B_PHASE and slot - 1 in self._plans and port in self._plans[slot - 1].reports_b:
                self._report(cycle, port, self._plans[slot - 1].reports_b[port], slot)
            elif phase == GRANT_PHASE and slot - 1 in self._plans and port in self._plans[slot - 1].grants:
                output, cls = self._plans[slot - 1].grants[port]
                model.grant(port, output, cls, slot)
                self._expect(cycle, port, model.update(port, output, cls))
        self._round_expected[cycle + ROUND_LATENCY] = [model.round_done(port) for port in range(self.nports)]

    def _check_outputs(self, cycle):
        dut = self.dut
        updates = dut.track_weight_update.value.to_unsigned()
        events = dut.track_csr_events.value.to_unsigned()
        rounds = dut.track_fence_round_done.value.to_unsigned()
        expected = self._expected.pop(cycle, {})
        round_expected = self._round_expected.pop(cycle, [False] * self.nports)
        slot, phase = divmod(cycle, 4)
        for port in range(self.nports):
            raw = field(updates, port, UPDATE_W)
            valid = raw >> 19
            got = None
            if valid:
                got_port = (raw >> 14) & 0x1F
                got = (got_port, (raw >> 13) & 1, (raw >> 1) & 0xFFF, raw & 1)
            update, reconcile, clamp, bad = expected.get(port, (None, False, False, False))
            want = None if update is None else (update.output, update.cls, update.estimate, int(update.boost))
            where = f"cycle {cycle} (slot {slot} phase {phase}) port {port}"
            assert got == want, f"{where}: track_weight_update {got} expected {want} (output, class, estimate, boost)"
            if got is not None:
                self.observed.append((cycle, port, got))
                self.checked_updates += 1
                self.last_update[(port, got[0], got[1])] = got[2]
            raw_events = field(events, port, EVENTS_W)
            got_events = ((raw_events >> 2) & 1, (raw_events >> 1) & 1, raw_events & 1)
            want_events = (int(reconcile), int(clamp), int(bad))
            assert got_events == want_events, (
                f"{where}: track_csr_events (reconcile, clamp, bad port) {got_events} expected {want_events}")
            if any(want_events):
                self.checked_events += 1
            got_round = (rounds >> port) & 1
            assert got_round == int(round_expected[port]), (
                f"{where}: track_fence_round_done {got_round} expected {int(round_expected[port])}")
