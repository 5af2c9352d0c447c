"""Unit tests of the VOQ request tracker against the tracker reference model.

Every test compares every output of every port in every cycle with the model (track_bench.py). Each
directed test also checks the hand-computed estimates of its scenario against the model's updates."""

import random
from pathlib import Path

import cocotb
import pytest

from model.params import GRANT_EST_MAX
from track_bench import (FATE_EMPTY, FATE_FENCED, FATE_FENCED_SERVED, FATE_FORWARDED, FATE_HEADER_ERROR,
                         FATE_MISMATCH, PORT_LIMIT, SlotPlan, TrackBench, nports_from_env)

LOOP_SLOTS = 4
WATCHDOG_US = 400


class Card:
    """Line-card VOQs of every ingress port, answering grants LOOP_SLOTS after their tx slot."""

    def __init__(self, nports, rng):
        self.nports = nports
        self.random = rng
        self.occupancy = {}
        self.served = {}
        self.in_flight = []
        self.report_pointer = [0] * nports

    def voqs(self):
        return [(output, cls) for output in range(self.nports) for cls in range(2)]

    def occ(self, port, voq):
        return self.occupancy.get((port, voq), 0)

    def arrive(self, port, voq, cells=1):
        self.occupancy[(port, voq)] = self.occ(port, voq) + cells

    def grant(self, slot, port, voq):
        """Grant strobed in `slot`; tx slot slot+1 names answer slot slot+1+LOOP_SLOTS."""
        self.in_flight.append((slot + 1 + LOOP_SLOTS, port, voq))

    def answers(self, slot, header_error=0.0, mismatch=0.0):
        """Serve the grants whose answer slot is `slot`; returns port -> (output, class, fate)."""
        answers = {}
        for entry in [entry for entry in self.in_flight if entry[0] == slot]:
            self.in_flight.remove(entry)
            _, port, voq = entry
            fate = FATE_EMPTY
            if self.random.random() < mismatch:
                fate = FATE_MISMATCH
            elif self.occ(port, voq) > 0:
                self.occupancy[(port, voq)] -= 1
                self.served[(port, voq)] = (self.served.get((port, voq), 0) + 1) % 4096
                fate = FATE_HEADER_ERROR if self.random.random() < header_error else FATE_FORWARDED
            answers[port] = (voq[0], voq[1], fate)
        return answers

    def report(self, port, voq):
        return (voq[0], voq[1], self.occ(port, voq), self.served.get((port, voq), 0))

    def round_robin_report(self, port):
        voq = self.voqs()[self.report_pointer[port]]
        self.report_pointer[port] = (self.report_pointer[port] + 1) % len(self.voqs())
        return self.report(port, voq)

    def grants_pending(self):
        return len(self.in_flight)


def plans_from(table):
    """Turn {slot: SlotPlan} into a plan function with empty slots elsewhere."""
    return lambda slot: table.get(slot, SlotPlan())


def plan_at(table, slot):
    return table.setdefault(slot, SlotPlan())


def updates_of(bench, port, output, cls):
    """Estimates the model sent for one VOQ, in order."""
    return [update.estimate for (p, update) in bench.history if p == port and
            (update.output, update.cls) == (output, cls)]


async def started_bench(dut, cfg=None, seed=1):
    bench = TrackBench(dut, cfg=cfg, seed=seed)
    bench.history = []
    original = bench._expect

    def recording_expect(cycle, port, update=None, reconcile=False, clamp=False, bad_port=False):
        if update is not None:
            bench.history.append((port, update))
        original(cycle, port, update, reconcile, clamp, bad_port)

    bench._expect = recording_expect
    await bench.start()
    return bench


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def grant_answer_report_sequence(dut):
    """Grants, forwarded answers and reports on one VOQ give the estimates Q - (G - C)."""
    bench = await started_bench(dut)
    table = {}
    plan_at(table, 1).reports_a[0] = (2, 0, 5, 0)
    plan_at(table, 2).grants[0] = (2, 0)
    plan_at(table, 3).grants[0] = (2, 0)
    plan_at(table, 5).reports_a[0] = (2, 0, 5, 0)
    plan_at(table, 3 + LOOP_SLOTS).answers[0] = (2, 0, FATE_FORWARDED)
    plan_at(table, 4 + LOOP_SLOTS).answers[0] = (2, 0, FATE_FORWARDED)
    plan_at(table, 10).reports_b[0] = (2, 0, 3, 2)
    await bench.run(14, plans_from(table))
    estimates = updates_of(bench, 0, 2, 0)
    assert estimates == [5, 4, 3, 3, 3, 3, 3], f"port 0 VOQ 2/0: model estimates {estimates}"
    assert bench.model.totals().reconciles == 0, f"unexpected reconciles {bench.model.totals().reconciles}"
    dut._log.info(f"checked {bench.checked_updates} updates")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def grant_to_update_latency(dut):
    """A grant strobed in cycle x is on track_weight_update in cycle x + 4, inside GRANT_EST_MAX = 6 with weight."""
    bench = await started_bench(dut)
    table = {}
    plan_at(table, 1).reports_a[5] = (7, 1, 9, 0)
    plan_at(table, 3).grants[5] = (7, 1)
    await bench.run(6, plans_from(table))
    strobe_cycle = 4 * 3 + 3
    cycles = [cycle for (cycle, port, got) in bench.observed if port == 5 and got == (7, 1, 8, 0)]
    # The weight unit registers the update one cycle later (its own test checks that), so x + 5 <= x + 6.
    assert cycles == [strobe_cycle + GRANT_EST_MAX - 2], (
        f"grant strobed in cycle {strobe_cycle}: update seen in cycles {cycles}, expected {strobe_cycle + 4}")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def write_off_on_empty_and_mismatch(dut):
    """An empty or mismatched answer slot writes the grant off and restores the estimate."""
    bench = await started_bench(dut)
    table = {}
    plan_at(table, 1).reports_a[1] = (4, 1, 5, 0)
    plan_at(table, 2).grants[1] = (4, 1)
    plan_at(table, 3).grants[1] = (4, 1)
    plan_at(table, 3 + LOOP_SLOTS).answers[1] = (4, 1, FATE_EMPTY)
    plan_at(table, 4 + LOOP_SLOTS).answers[1] = (4, 1, FATE_MISMATCH)
    plan_at(table, 10).reports_a[1] = (4, 1, 5, 0)
    await bench.run(13, plans_from(table))
    estimates = updates_of(bench, 1, 4, 1)
    assert estimates == [5, 4, 3, 4, 5, 5], f"port 1 VOQ 4/1: model estimates {estimates}"
    assert bench.model.totals().reconciles == 0, f"unexpected reconciles {bench.model.totals().reconciles}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fenced_served_keeps_grant(dut):
    """A fenced answer whose cell the card served keeps the grant charged; a plain fenced answer writes it off."""
    bench = await started_bench(dut)
    table = {}
    plan_at(table, 1).reports_a[2] = (3, 0, 5, 0)
    plan_at(table, 2).grants[2] = (3, 0)
    plan_at(table, 3).grants[2] = (3, 0)
    plan_at(table, 3 + LOOP_SLOTS).answers[2] = (3, 0, FATE_FENCED_SERVED)
    plan_at(table, 4 + LOOP_SLOTS).answers[2] = (3, 0, FATE_FENCED)
    await bench.run(12, plans_from(table))
    estimates = updates_of(bench, 2, 3, 0)
    assert estimates == [5, 4, 3, 3, 4], f"port 2 VOQ 3/0: model estimates {estimates}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reconcile_after_lost_grant_and_lost_report(dut):
    """A served cell read as a header error is repaired by the next report; a lost report needs no repair."""
    bench = await started_bench(dut)
    table = {}
    # Served cell misread: the card counts it, the fabric writes it off
    plan_at(table, 1).reports_a[0] = (1, 0, 5, 0)
    plan_at(table, 2).grants[0] = (1, 0)
    plan_at(table, 3 + LOOP_SLOTS).answers[0] = (1, 0, FATE_HEADER_ERROR)
    plan_at(table, 9).reports_a[0] = (1, 0, 4, 1)
    # Grant lost on the downlink: the card answers idle, no reconcile
    plan_at(table, 10).grants[0] = (1, 0)
    plan_at(table, 11 + LOOP_SLOTS).answers[0] = (1, 0, FATE_EMPTY)
    plan_at(table, 17).reports_a[0] = (1, 0, 4, 1)
    # Report lost: the card serves twice, the first report after it never arrives
    plan_at(table, 18).grants[0] = (1, 0)
    plan_at(table, 19).grants[0] = (1, 0)
    plan_at(table, 19 + LOOP_SLOTS).answers[0] = (1, 0, FATE_FORWARDED)
    plan_at(table, 20 + LOOP_SLOTS).answers[0] = (1, 0, FATE_FORWARDED)
    plan_at(table, 26).reports_b[0] = (1, 0, 2, 3)
    await bench.run(30, plans_from(table))
    estimates = updates_of(bench, 0, 1, 0)
    assert estimates == [5, 4, 5, 4, 3, 4, 4, 3, 2, 2, 2, 2], f"port 0 VOQ 1/0: model estimates {estimates}"
    assert bench.model.totals().reconciles == 1, f"model reconciles {bench.model.totals().reconciles}, expected 1"
    assert bench.checked_events == 1, f"reconcile events seen {bench.checked_events}, expected 1"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def occupancy_clamp(dut):
    """An occupancy above the VOQ limit is clamped, used and counted; one at the limit is not."""
    bench = await started_bench(dut, cfg={"voq_limit": 100})
    table = {}
    plan_at(table, 1).reports_a[2] = (0, 1, 150, 0)
    plan_at(table, 2).reports_a[2] = (0, 1, 100, 0)
    plan_at(table, 3).reports_b[2] = (0, 1, 101, 0)
    plan_at(table, 4).grants[2] = (0, 1)
    plan_at(table, 5).reports_a[2] = (0, 1, 4095, 0)
    await bench.run(8, plans_from(table))
    estimates = updates_of(bench, 2, 0, 1)
    assert estimates == [100, 100, 100, 99, 99], f"port 2 VOQ 0/1: model estimates {estimates}"
    got = bench.model.totals().occupancy_clamps
    assert got == 3, f"model clamps {got}, expected 3"
    assert bench.checked_events == 3, f"clamp events seen {bench.checked_events}, expected 3"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def config_apply_at_slot_boundary(dut):
    """An apply strobed in the last cycle of slot 8 reaches report B and the grant of slot 8, never report A.

    Report A of slot 8 is applied in the strobe cycle and takes the old values. Report B is applied in the
    first cycle after the load and takes the new ones."""
    bench = await started_bench(dut, cfg={"age_threshold": 100})
    table = {}
    # Age test: stamped in slot 1, age 7 at report A of slot 8 and 8 at its report B
    plan_at(table, 1).reports_a[1] = (3, 0, 5, 0)
    plan_at(table, 8).reports_a[1] = (3, 0, 5, 0)
    plan_at(table, 8).reports_b[1] = (3, 0, 5, 0)
    # Clamp: report A of slot 8 under the old limit, report B under the new one
    plan_at(table, 8).reports_a[2] = (4, 1, 50, 0)
    plan_at(table, 8).reports_b[2] = (5, 1, 50, 0)
    plan_at(table, 8).cfg.update({"age_threshold": 4, "voq_limit": 20})
    # Zero threshold: rises from zero on both sides of the boundary, then a grant
    plan_at(table, 11).reports_a[3] = (6, 0, 3, 0)
    plan_at(table, 11).reports_b[3] = (7, 0, 3, 0)
    plan_at(table, 11).grants[3] = (6, 0)
    plan_at(table, 11).cfg.update({"age_threshold": 0})
    await bench.run(15, plans_from(table))
    assert bench.applies == 3, f"apply strobes driven {bench.applies}, expected 3"

    def updates(port, output, cls):
        return [(update.estimate, int(update.boost)) for (p, update) in bench.history
                if p == port and (update.output, update.cls) == (output, cls)]

    dut._log.info("checking the hand-computed updates around each apply")
    assert updates(1, 3, 0) == [(5, 0), (5, 0), (5, 1)], f"port 1 VOQ 3/0: {updates(1, 3, 0)}"
    assert updates(2, 4, 1) == [(50, 0)], f"port 2 VOQ 4/1: {updates(2, 4, 1)}"
    assert updates(2, 5, 1) == [(20, 0)], f"port 2 VOQ 5/1: {updates(2, 5, 1)}"
    assert updates(3, 6, 0) == [(3, 0), (2, 1)], f"port 3 VOQ 6/0: {updates(3, 6, 0)}"
    assert updates(3, 7, 0) == [(3, 1)], f"port 3 VOQ 7/0: {updates(3, 7, 0)}"
    got = bench.model.totals().occupancy_clamps
    assert got == 1, f"model clamps {got}, expected 1"
    assert bench.checked_events == 1, f"clamp events seen {bench.checked_events}, expected 1"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def config_apply_reaches_every_port(dut):
    """Every port takes a new limit and threshold at report B of the strobe's slot, none at report A."""
    bench = await started_bench(dut)
    nports = bench.nports
    table = {}
    for port in range(nports):
        other = (port + 1) % nports
        # Clamp: report A under the old limit, report B under the new one
        plan_at(table, 8).reports_a[port] = (port, 1, 50, 0)
        plan_at(table, 8).reports_b[port] = (other, 1, 50, 0)
        # Zero threshold: rises from zero on both sides of the boundary
        plan_at(table, 11).reports_a[port] = (port, 0, 3, 0)
        plan_at(table, 11).reports_b[port] = (other, 0, 3, 0)
    plan_at(table, 8).cfg.update({"voq_limit": 20})
    plan_at(table, 11).cfg.update({"age_threshold": 0})
    await bench.run(15, plans_from(table))
    assert bench.applies == 2, f"apply strobes driven {bench.applies}, expected 2"

    def updates(port, output, cls):
        return [(update.estimate, int(update.boost)) for (p, update) in bench.history
                if p == port and (update.output, update.cls) == (output, cls)]

    dut._log.info(f"checking report A and report B of all {nports} ports around both applies")
    for port in range(nports):
        other = (port + 1) % nports
        assert updates(port, port, 1) == [(50, 0)], f"port {port} VOQ {port}/1: {updates(port, port, 1)}"
        assert updates(port, other, 1) == [(20, 0)], f"port {port} VOQ {other}/1: {updates(port, other, 1)}"
        assert updates(port, port, 0) == [(3, 0)], f"port {port} VOQ {port}/0: {updates(port, port, 0)}"
        assert updates(port, other, 0) == [(3, 1)], f"port {port} VOQ {other}/0: {updates(port, other, 0)}"
    got = bench.model.totals().occupancy_clamps
    assert got == nports, f"model clamps {got}, expected {nports}"
    assert bench.checked_events == nports, f"clamp events seen {bench.checked_events}, expected {nports}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def config_apply_back_to_back(dut):
    """Applies strobed in two consecutive slots: a staged set alone changes nothing, each strobe loads its own set.

    The second set is staged at the boundary right after the first strobe, so the copies must take the
    staged set of the strobe cycle and not the one that follows it."""
    bench = await started_bench(dut)
    table = {}
    # Limits 30 then 20, strobed in slots 6 and 7
    plan_at(table, 6).cfg.update({"voq_limit": 30})
    plan_at(table, 7).cfg.update({"voq_limit": 20})
    # Reset limit while the first set is only staged
    plan_at(table, 6).reports_a[0] = (1, 0, 50, 0)
    # First set from report B of slot 6 to report A of slot 7, the second strobe's cycle
    plan_at(table, 6).reports_b[0] = (2, 0, 50, 0)
    plan_at(table, 7).reports_a[0] = (3, 0, 50, 0)
    # Second set from report B of slot 7
    plan_at(table, 7).reports_b[0] = (4, 0, 50, 0)
    await bench.run(10, plans_from(table))
    assert bench.applies == 2, f"apply strobes driven {bench.applies}, expected 2"
    got = [updates_of(bench, 0, output, 0) for output in (1, 2, 3, 4)]
    assert got == [[50], [30], [30], [20]], f"port 0 estimates of VOQs 1/0 to 4/0: {got}"
    got = bench.model.totals().occupancy_clamps
    assert got == 3, f"model clamps {got}, expected 3"
    assert bench.checked_events == 3, f"clamp events seen {bench.checked_events}, expected 3"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def bad_report_port(dut):
    """A report naming a port at or above NPORTS is refused and counted; port NPORTS-1 is accepted."""
    bench = await started_bench(dut)
    nports = bench.nports
    table = {}
    plan_at(table, 1).reports_a[0] = (nports - 1, 1, 9, 0)
    bad_ports = list(range(nports, PORT_LIMIT))
    for index, bad in enumerate(bad_ports[:8]):
        plan_at(table, 2 + index).reports_a[0] = (bad, 0, 3, 0)
        plan_at(table, 2 + index).reports_b[0] = (bad, 1, 3, 0)
    await bench.run(12, plans_from(table))
    assert updates_of(bench, 0, nports - 1, 1) == [9], "boundary port report not accepted by the model"
    expected_bad = 2 * min(len(bad_ports), 8)
    got = bench.model.totals().bad_report_ports
    assert got == expected_bad, f"model bad ports {got}, expected {expected_bad}"
    assert bench.checked_events == expected_bad, f"bad-port events seen {bench.checked_events}"
    if not bad_ports:
        dut._log.info(f"NPORTS={nports}: the 5-bit port field holds no port at or above NPORTS")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def count_wrap_with_report_and_grant_in_one_slot(dut):
    """Answer, report A, report B and grant of one VOQ in one slot, back to back, as G and C wrap 4095 to 0."""
    bench = await started_bench(dut)
    table = {}
    voq = (5, 0)
    plan_at(table, 1).reports_a[3] = (*voq, 6, 4094)
    plan_at(table, 2).grants[3] = voq
    plan_at(table, 3 + LOOP_SLOTS).answers[3] = (*voq, FATE_FORWARDED)
    # Report with C = 4095 and a grant that wraps G to 0 in one slot
    plan_at(table, 8).reports_a[3] = (*voq, 5, 4095)
    plan_at(table, 8).grants[3] = voq
    # All four events of slot 9 + LOOP_SLOTS on the same record
    plan_at(table, 9 + LOOP_SLOTS).answers[3] = (*voq, FATE_FORWARDED)
    plan_at(table, 9 + LOOP_SLOTS).reports_a[3] = (*voq, 4, 0)
    plan_at(table, 9 + LOOP_SLOTS).reports_b[3] = (*voq, 4, 0)
    plan_at(table, 9 + LOOP_SLOTS).grants[3] = voq
    plan_at(table, 14 + LOOP_SLOTS).answers[3] = (*voq, FATE_FORWARDED)
    plan_at(table, 16 + LOOP_SLOTS).reports_b[3] = (*voq, 3, 1)
    await bench.run(24, plans_from(table))
    estimates = updates_of(bench, 3, *voq)
    assert estimates == [6, 5, 5, 5, 4, 4, 4, 4, 3, 3, 3], f"port 3 VOQ 5/0: model estimates {estimates}"
    # Only the first report reconciles, from the zero record to C = 4094
    assert bench.model.totals().reconciles == 1, f"model reconciles {bench.model.totals().reconciles}, expected 1"
    assert bench.checked_events == 1, f"reconcile events seen {bench.checked_events}, expected 1"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def age_and_boost(dut):
    """T is stamped when the estimate rises from zero and at a grant; boost follows now - T >= threshold."""
    threshold = 8
    bench = await started_bench(dut, cfg={"age_threshold": threshold})
    table = {}
    voq = (6, 1)
    plan_at(table, 1).reports_a[4] = (*voq, 0, 0)
    for slot in range(2, 30):
        plan_at(table, slot).reports_a[4] = (*voq, 3, 0)
    plan_at(table, 12).grants[4] = voq
    await bench.run(32, plans_from(table))
    boosts = [(update.estimate, int(update.boost)) for (port, update) in bench.history if port == 4]
    # Stamped at slot 2 (rise from zero), boosted from slot 10, re-stamped by the grant applied in slot 13
    first_boost = boosts.index((3, 1))
    assert first_boost == 1 + (10 - 2), f"first boost at update {first_boost}: {boosts}"
    grant_update = boosts[1 + (12 - 2) + 1]
    assert grant_update == (2, 0), f"grant update {grant_update} should clear the boost: {boosts}"
    assert boosts[-1] == (2, 1), f"boost not set again after the grant: {boosts}"
    dut._log.info("threshold zero boosts every nonzero estimate")
    table2 = {}
    start = bench.cycle // 4
    plan_at(table2, start).cfg["age_threshold"] = 0
    plan_at(table2, start + 1).reports_a[4] = (*voq, 7, 0)
    plan_at(table2, start + 2).grants[4] = voq
    await bench.run(5, plans_from(table2))
    assert [int(update.boost) for (port, update) in bench.history[-2:]] == [1, 1], "threshold zero must boost"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def report_round_and_fresh_after_resync(dut):
    """Round done needs every VOQ reported since resync start; unreported VOQs estimate zero."""
    bench = await started_bench(dut)
    nports = bench.nports
    voqs = [(output, cls) for output in range(nports) for cls in range(2)]
    port = 1
    table = {}
    # One full round, two VOQs a slot
    for index in range(nports):
        plan_at(table, 1 + index).reports_a[port] = (*voqs[2 * index], 4, 0)
        plan_at(table, 1 + index).reports_b[port] = (*voqs[2 * index + 1], 4, 0)
    base = 2 + nports
    plan_at(table, base).grants[port] = voqs[0]
    # Resync start while a grant is in flight
    plan_at(table, base + 2).resync[port] = 2
    plan_at(table, base + 3).grants[port] = voqs[0]
    plan_at(table, base + 1 + LOOP_SLOTS).answers[port] = (*voqs[0], FATE_FORWARDED)
    # Resync pulse in the cycle of a report: the report counts for the new round
    plan_at(table, base + 8).resync[port] = 3
    plan_at(table, base + 8).reports_a[port] = (*voqs[1], 6, 0)
    plan_at(table, base + 4 + LOOP_SLOTS).answers[port] = (*voqs[0], FATE_FORWARDED)
    second = base + 10
    for index in range(nports):
        plan_at(table, second + index).reports_a[port] = (*voqs[2 * index], 2, 2)
        plan_at(table, second + index).reports_b[port] = (*voqs[2 * index + 1], 6, 0)
    await bench.run(second + nports + 3, plans_from(table))
    estimates = updates_of(bench, port, *voqs[0])
    # 4 from the round, 3 after the grant, 0 while unreported since resync, then 2 - 0 after the second round
    assert estimates == [4, 3, 0, 0, 0, 2], f"port {port} VOQ {voqs[0]}: model estimates {estimates}"
    assert bench.model.round_done(port), "round not done at the end"
    assert updates_of(bench, port, *voqs[1])[1] == 6, "report in the resync cycle must be fresh"


def random_plan(card, nports, rng, slots_busy, drop=0.1, header_error=0.03, mismatch=0.02,
                bad_port=0.02, resync_every=150):
    """Random traffic: arrivals, grants to random VOQs, answers, reports with drops and errors, resyncs."""

    def plan(slot):
        result = SlotPlan()
        busy = slot < slots_busy
        result.answers = card.answers(slot, header_error if busy else 0.0, mismatch if busy else 0.0)
        for port in range(nports):
            if busy and rng.random() < 0.35:
                card.arrive(port, rng.choice(card.voqs()), rng.randrange(1, 4))
            report_a = card.round_robin_report(port)
            report_b = card.report(port, rng.choice(card.voqs()))
            if busy and rng.random() < bad_port and nports < PORT_LIMIT:
                report_b = (rng.randrange(nports, PORT_LIMIT), rng.randrange(2), rng.randrange(4096),
                            rng.randrange(4096))
            if not busy or rng.random() >= drop:
                result.reports_a[port] = report_a
            if not busy or rng.random() >= drop:
                result.reports_b[port] = report_b
            if busy and rng.random() < 0.6:
                voq = rng.choice(card.voqs())
                result.grants[port] = voq
                card.grant(slot, port, voq)
            if busy and resync_every and rng.randrange(resync_every * nports) == 0:
                result.resync[port] = rng.randrange(4)
        return result

    return plan


async def random_run(dut, bench, seed, busy_slots):
    nports = bench.nports

    rng = random.Random(seed)
    card = Card(nports, rng)
    quiet_slots = LOOP_SLOTS + 2 + 2 * nports + 4
    await bench.run(busy_slots + quiet_slots, random_plan(card, nports, rng, busy_slots))
    assert card.grants_pending() == 0, f"{card.grants_pending()} grants still in flight at the end"
    limit = bench.cfg["voq_limit"]
    for port in range(nports):
        for voq in card.voqs():
            truth = min(card.occ(port, voq), limit)
            got = bench.last_update.get((port, *voq))
            assert got == truth, f"port {port} VOQ {voq}: last estimate {got}, card holds {truth} (limit {limit})"
    return card


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def random_traffic(dut):
    """Random grants, answers with write-offs and misreads, dropped and bad reports, clamps and resyncs."""
    limit = 12 if nports_from_env() <= 8 else 4
    bench = await started_bench(dut, cfg={"voq_limit": limit, "age_threshold": 20}, seed=7)
    busy_slots = 1500 if bench.nports <= 8 else 300
    await random_run(dut, bench, seed=11, busy_slots=busy_slots)
    model = bench.model
    totals = model.totals()
    dut._log.info(f"checked {bench.checked_updates} updates, reconciles {totals.reconciles}, clamps "
                  f"{totals.occupancy_clamps}, bad ports {totals.bad_report_ports}")
    assert totals.reconciles > 0 and totals.occupancy_clamps > 0, "random traffic did not reach reconcile and clamp"
    assert any(update.boost for (_, update) in bench.history), "random traffic never boosted a VOQ"


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def reset_in_mid_traffic(dut):
    """A reset in mid-traffic forgets every record although the register file keeps its contents."""
    bench = await started_bench(dut, cfg={"voq_limit": 12}, seed=3)

    rng = random.Random(5)
    card = Card(bench.nports, rng)
    await bench.run(200, random_plan(card, bench.nports, rng, 200, resync_every=0))
    await bench.run_cycles(rng.randrange(1, 4), random_plan(card, bench.nports, rng, 200, resync_every=0))
    await bench.reset(cycles=3)
    # The first event after reset is report A of slot 0 on a record written before the reset
    table = {}
    written = [key for key in card.served if card.served[key] > 0][0]
    port, voq = written
    plan_at(table, 0).reports_a[port] = (*voq, 3, 0)
    plan_at(table, 1).grants[port] = voq
    plan_at(table, 2 + LOOP_SLOTS).answers[port] = (*voq, FATE_EMPTY)
    await bench.run(4 + LOOP_SLOTS, plans_from(table))
    estimates = updates_of(bench, port, *voq)[-3:]
    assert estimates == [3, 2, 3], f"port {port} VOQ {voq} after reset: model estimates {estimates}"
    assert bench.model.totals().reconciles == 0, "a report after reset reconciled against stale state"
    await random_run(dut, bench, seed=9, busy_slots=300 if bench.nports <= 8 else 100)


@pytest.mark.parametrize(("nports", "register_file"), [(8, "generic"), (32, "generic"), (32, "asap7")])
def test_req_track(nports, register_file):
    """Every case on each build; the ASAP7 row reads the register-file wrapper and macro models that ship."""
    from tb import runner
    runner.run(
        name=f"req_track_{nports}p" + ("_asap7" if register_file == "asap7" else ""),
        toplevel="chx_req_track",
        filelists=["rtl/common/common.f", "rtl/req_track/req_track.f", "rtl/req_track/req_track_checkers.f"],
        test_module="test_req_track",
        module_dir=Path(__file__).resolve().parent,
        parameters={"NPORTS": nports},
        extra_env={"CHX_NPORTS": str(nports)},
        asap7_register_file=register_file == "asap7",
    )
