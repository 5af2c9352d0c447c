"""Unit tests of chx_commit against the commit reference model

The bench plays weight and credit by their contract: a grant strobed in cycle x leaves the estimate in cycle
x + GRANT_EST_MAX, and credit_available reflects every grant strobed up to the previous cycle. Reports, credit
returns and the fence mask change in phase 3, with the matching. Boost flags change in every cycle, and the
model takes those of the delivery cycle."""

import copy
import os
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model.commit_model import CommitPipeline, boost_read_cycle, read_cycle, strobe_cycle, tx_slot_of
from model.params import CLASS_HI as HIGH
from model.params import CLASS_LO as LOW
from model.params import GRANT_EST_MAX, NCLASSES, OCC_W, PORT_W, SLOT_CYCLES, SLOT_MOD

NPORTS = int(os.environ.get("CHX_NPORTS", "8"))
OCC_MAX = (1 << OCC_W) - 1
GRANT_W = 7
SLOT_MASK = SLOT_MOD - 1
WATCHDOG_CYCLES = 100_000


def pack_fields(values, width):
    """Pack an [input][output][class] array into the flat packed-array value, element [0][0][0] lowest."""
    flat = values.reshape(-1).astype("<u8")
    bits = np.unpackbits(flat.view(np.uint8).reshape(-1, 8), axis=1, bitorder="little")[:, :width]
    return int.from_bytes(np.packbits(bits.reshape(-1), bitorder="little").tobytes(), "little")


class CommitBench:
    def __init__(self, dut, seed, estimate_delay=GRANT_EST_MAX, limit=4, exact=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CommitPipeline(NPORTS)
        self.estimate_delay = estimate_delay
        self.exact = exact
        self.remaining = [[[0] * NCLASSES for _ in range(NPORTS)] for _ in range(NPORTS)]
        self.added = [[[0] * NCLASSES for _ in range(NPORTS)] for _ in range(NPORTS)]
        self.granted = [[[0] * NCLASSES for _ in range(NPORTS)] for _ in range(NPORTS)]
        self.unreflected = []
        self.outstanding = [[0] * NCLASSES for _ in range(NPORTS)]
        self.limit = [[limit] * NCLASSES for _ in range(NPORTS)]
        self.scheduled = [1] * NPORTS
        self.boost = [[[0] * NCLASSES for _ in range(NPORTS)] for _ in range(NPORTS)]
        self.boost_history = {}
        self.delivered = None
        self.last_matching = None
        self.cycle = 0
        self.strobes = 0
        self.grant_log = []
        self.phase3_hook = None
        self.fence_hook = None
        self.cycle_hook = None
        # Decide each matching again on the boost flags of the cycles around the capture and count the choices
        # that differ, to show that the stimulus tells those cycles apart
        self.probe_boost = False
        self.boost_sensitive = {"early": 0, "late": 0}
        # Credit shows whether two grants fit once commit has a matching in flight past its read cycle
        try:
            self.credit_two_port = dut.credit_available_two
        except AttributeError:
            self.credit_two_port = None
        self.last_estimate = None
        self.last_boost = None

    async def start(self, clock=True):
        """Reset the unit; the clock is started by the first bench of a test only."""
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.slot_phase.value = 0
        dut.slot_count.value = 0
        dut.auction_commit_info.value = 0
        dut.auction_commit_assigned.value = 0
        dut.auction_commit_output.value = 0
        dut.weight_estimate.value = 0
        dut.weight_boost.value = 0
        dut.credit_available.value = 0
        if self.credit_two_port is not None:
            self.credit_two_port.value = 0
        dut.fence_scheduled.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.cycle = 0
        await self.drive_inputs(None)

    # Inputs ---------------------------------------------------------------------------------------------

    def estimate_view(self):
        """Estimates [input][output][class] that weight shows: the cells left plus the grants it does not yet hold."""
        view = np.array(self.remaining, dtype=np.int64)
        for _, grants in self.unreflected:
            for i, grant in enumerate(grants):
                if grant is not None:
                    view[i, grant[0], grant[1]] += 1
        return np.minimum(view, OCC_MAX)

    def boost_value(self):
        return pack_fields(np.array(self.boost, dtype=np.int64), 1)

    def credit_ok(self, needed=1):
        return [[int(self.outstanding[o][c] + needed <= self.limit[o][c]) for c in range(NCLASSES)]
                for o in range(NPORTS)]

    async def drive_inputs(self, strobed_grants):
        """Write the inputs of the current cycle; `strobed_grants` are the grants strobed in it."""
        dut = self.dut
        phase = self.cycle % SLOT_CYCLES
        slot = self.cycle // SLOT_CYCLES
        dut.slot_phase.value = phase
        dut.slot_count.value = slot & SLOT_MASK

        self.unreflected = [(when, grants) for when, grants in self.unreflected if when > self.cycle]
        matching = None
        if phase == 3 and self.phase3_hook is not None:
            matching = self.phase3_hook(self, slot)
        if phase == 1 and self.fence_hook is not None:
            self.fence_hook(self, slot)
        if matching is not None:
            self.last_matching = matching[:2]
        if self.cycle_hook is not None:
            self.cycle_hook(self, self.cycle)

        dut.credit_available.value = pack_fields(np.array(self.credit_ok(), dtype=np.int64), 1)
        if self.credit_two_port is not None:
            self.credit_two_port.value = pack_fields(np.array(self.credit_ok(2), dtype=np.int64), 1)
        dut.fence_scheduled.value = sum(bit << p for p, bit in enumerate(self.scheduled))
        boost = self.boost_value()
        if boost != self.last_boost:
            dut.weight_boost.value = boost
            self.last_boost = boost
        self.boost_history[self.cycle] = copy.deepcopy(self.boost)
        self.boost_history.pop(self.cycle - 2 * SLOT_CYCLES, None)

        if strobed_grants is not None:
            for i, grant in enumerate(strobed_grants):
                if grant is not None:
                    o, c = grant
                    self.remaining[i][o][c] -= 1
                    self.granted[i][o][c] += 1
                    self.outstanding[o][c] += 1
            self.unreflected.append((self.cycle + self.estimate_delay, strobed_grants))

        view = self.estimate_view()
        estimate = pack_fields(view, OCC_W)
        if estimate != self.last_estimate:
            dut.weight_estimate.value = estimate
            self.last_estimate = estimate

        # Let the model decide the matching of the last cycle on this cycle's inputs, and mask the next strobe
        if self.delivered is not None:
            delivered_slot, assigned, output, info = self.delivered
            matched = [output[i] if assigned[i] else None for i in range(NPORTS)]
            credit_two = self.credit_ok(2) if self.credit_two_port is not None else None
            boost = self.boost_history[boost_read_cycle(delivered_slot)]
            if self.probe_boost:
                self.probe_boost_cycles(delivered_slot, matched, view.tolist(), boost, credit_two)
            self.model.decide(delivered_slot, matched, view.tolist(), boost, self.credit_ok(), self.scheduled,
                              info=(info, assigned, output, [list(row) for row in self.limit]),
                              credit_available_two=credit_two)
            self.delivered = None
        self.model.mask(self.cycle, self.scheduled)

        if matching is None:
            dut.auction_commit_info.value = 0
            return
        assigned, output, info = matching
        dut.auction_commit_info.value = info
        dut.auction_commit_assigned.value = sum(bit << i for i, bit in enumerate(assigned))
        dut.auction_commit_output.value = sum(o << (i * PORT_W) for i, o in enumerate(output))
        self.delivered = (slot, assigned, output, info)

    def probe_boost_cycles(self, slot, matched, view, boost, credit_two):
        """Count the matchings whose grants would differ on the boost flags of the cycle before or after the
        delivery cycle."""
        want = self.trial_grants(slot, matched, view, boost, credit_two)
        for label, cycle in (("early", boost_read_cycle(slot) - 1), ("late", read_cycle(slot))):
            other = self.boost_history.get(cycle)
            if other is not None and other != boost:
                self.boost_sensitive[label] += self.trial_grants(slot, matched, view, other, credit_two) != want

    def trial_grants(self, slot, matched, view, boost, credit_two):
        trial = copy.deepcopy(self.model)
        tx_slot = trial.decide(slot, matched, view, boost, self.credit_ok(), self.scheduled,
                               credit_available_two=credit_two)
        return trial.strobed(tx_slot)["outcome"]["grants"]

    # Outputs --------------------------------------------------------------------------------------------

    def read_grants(self):
        value = int(self.dut.commit_grant.value.to_unsigned())
        grants = []
        for i in range(NPORTS):
            field = (value >> (i * GRANT_W)) & ((1 << GRANT_W) - 1)
            grants.append(((field >> 1) & 0x1F, field & 1) if field >> 6 else None)
        return grants

    def check_strobe(self, tx_slot):
        dut = self.dut
        grants = self.read_grants()
        dropped = int(dut.commit_csr_dropped_edge.value.to_unsigned())
        matching_pulse = int(dut.commit_csr_matching.value)
        converged_pulse = int(dut.commit_csr_converged.value)
        trace_valid = int(dut.trace_valid.value)
        assert self.cycle % SLOT_CYCLES == SLOT_CYCLES - 1, f"cycle {self.cycle}: grant strobe outside phase 3"
        expected = self.model.strobed(tx_slot & SLOT_MASK)
        if expected is None:
            assert all(g is None for g in grants), f"tx slot {tx_slot}: grants {grants} without a matching"
            assert dropped == 0 and not matching_pulse and not trace_valid, (
                f"tx slot {tx_slot}: pulses without a matching (dropped {dropped:b}, matching {matching_pulse})")
            return grants
        assert self.cycle == strobe_cycle(expected["slot"]), (
            f"cycle {self.cycle}: strobe of the matching of slot {expected['slot']}, due in cycle "
            f"{strobe_cycle(expected['slot'])}")
        want_grants = expected["outcome"]["grants"]
        want_dropped = expected["outcome"]["dropped"]
        info, assigned, output, _ = expected["info"]
        if self.exact:
            for i in range(NPORTS):
                assert grants[i] == want_grants[i], (
                    f"tx slot {tx_slot} input {i}: grant {grants[i]}, model {want_grants[i]} "
                    f"(matching {'-' if not assigned[i] else output[i]}, all grants {grants}, model {want_grants})")
            want_mask = sum(1 << i for i, bit in enumerate(want_dropped) if bit)
            assert dropped == want_mask, f"tx slot {tx_slot}: dropped edges {dropped:08b}, model {want_mask:08b}"
        converged = (info >> 31) & 1
        assert matching_pulse == 1 and trace_valid == 1, f"tx slot {tx_slot}: matching pulse or trace missing"
        assert converged_pulse == converged, f"tx slot {tx_slot}: converged pulse {converged_pulse}, info {converged}"
        assert int(dut.trace_slot.value.to_unsigned()) == tx_slot, (
            f"tx slot {tx_slot}: trace slot {int(dut.trace_slot.value.to_unsigned())}")
        assert int(dut.trace_info.value.to_unsigned()) == info, f"tx slot {tx_slot}: trace info differs"
        trace_assigned = int(dut.trace_match_valid.value.to_unsigned())
        trace_output = int(dut.trace_match_output.value.to_unsigned())
        for i in range(NPORTS):
            assert (trace_assigned >> i) & 1 == assigned[i], f"tx slot {tx_slot} input {i}: trace match valid"
            if assigned[i]:
                got = (trace_output >> (i * PORT_W)) & 0x1F
                assert got == output[i], f"tx slot {tx_slot} input {i}: trace output {got}, matching {output[i]}"
        return grants

    async def run_cycles(self, count):
        dut = self.dut
        for _ in range(count):
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError(f"watchdog: test still running after {WATCHDOG_CYCLES} cycles")
            strobed = None
            tx_slot = (self.cycle // SLOT_CYCLES + 1) & SLOT_MASK
            if int(dut.commit_grant_strobe.value):
                strobed = self.check_strobe(tx_slot)
                self.strobes += 1
                self.grant_log.append((tx_slot, strobed))
                decision = self.model.strobed(tx_slot)
                self.check_safety(strobed, self.limit if decision is None else decision["info"][3])
            else:
                due = self.model.strobed(tx_slot)
                assert due is None or strobe_cycle(due["slot"]) != self.cycle, (
                    f"cycle {self.cycle}: no grant strobe for the matching of slot {due['slot']}")
            await FallingEdge(dut.clk)
            await self.drive_inputs(strobed)

    async def run_slots(self, count):
        await self.run_cycles(count * SLOT_CYCLES)

    def check_safety(self, grants, limit):
        """Invariants that hold whatever the estimate delay: a partial permutation within cells and credit."""
        outputs = [g[0] for g in grants if g is not None]
        assert len(outputs) == len(set(outputs)), f"cycle {self.cycle}: output granted twice: {grants}"
        for i, grant in enumerate(grants):
            if grant is None:
                continue
            o, c = grant
            assert self.granted[i][o][c] + 1 <= self.added[i][o][c], (
                f"cycle {self.cycle} input {i} output {o} class {c}: grant {self.granted[i][o][c] + 1} of a VOQ "
                f"that received {self.added[i][o][c]} cells")
            assert self.outstanding[o][c] < limit[o][c], (
                f"cycle {self.cycle} output {o} class {c}: grant with {self.outstanding[o][c]} outstanding, "
                f"limit {limit[o][c]} when commit read the credit")
            assert self.scheduled[i] and self.scheduled[o], f"cycle {self.cycle}: grant {i}->{o} to a fenced port"

    def add_cells(self, i, o, c, count):
        self.remaining[i][o][c] += count
        self.added[i][o][c] += count


def info_word(slot, rng):
    converged = rng.randrange(2)
    epsilon = rng.randrange(1, 1 << 13)
    weight = rng.randrange(1 << 18)
    return (1 << 34) | ((slot % 4) << 32) | (converged << 31) | (epsilon << 18) | weight


def random_phase3(bench, slot):
    """Reports, credit returns, fence changes, and a matching biased toward VOQs with cells."""
    rng = bench.rng
    for i in range(NPORTS):
        if rng.random() < 0.35:
            bench.add_cells(i, rng.randrange(NPORTS), rng.randrange(NCLASSES), rng.randint(1, 2))
    for o in range(NPORTS):
        for c in range(NCLASSES):
            if bench.outstanding[o][c] and rng.random() < 0.5:
                bench.outstanding[o][c] -= rng.randint(1, bench.outstanding[o][c])
    if rng.random() < 0.05:
        port = rng.randrange(NPORTS)
        bench.scheduled[port] ^= 1
    if rng.random() < 0.05:
        return None
    free_outputs = list(range(NPORTS))
    rng.shuffle(free_outputs)
    assigned = [0] * NPORTS
    output = [0] * NPORTS
    inputs = list(range(NPORTS))
    rng.shuffle(inputs)
    for i in inputs:
        if not free_outputs or rng.random() < 0.15:
            continue
        with_cells = [o for o in free_outputs if any(bench.remaining[i][o])]
        o = rng.choice(with_cells) if with_cells and rng.random() < 0.7 else rng.choice(free_outputs)
        free_outputs.remove(o)
        assigned[i] = 1
        output[i] = o
    return assigned, output, info_word(slot, rng)


def random_boost(bench, cycle):
    """Toggle a random boost flag in every cycle, and half the time a flag of an edge of the last matching, one
    with cells in both classes where there is one, so that a flag read a cycle early or late changes a class
    choice."""
    rng = bench.rng
    i, o, c = rng.randrange(NPORTS), rng.randrange(NPORTS), rng.randrange(NCLASSES)
    bench.boost[i][o][c] ^= 1
    if bench.last_matching is None or rng.random() < 0.5:
        return
    assigned, output = bench.last_matching
    edges = [i for i in range(NPORTS) if assigned[i]]
    both = [i for i in edges if all(bench.remaining[i][output[i]])]
    edges = both or edges
    if edges:
        i = rng.choice(edges)
        bench.boost[i][output[i]][rng.randrange(NCLASSES)] ^= 1


@cocotb.test()
async def random_matchings(dut):
    """Compares every grant set, dropped edge, pulse and trace field with the model for 2,000 slots (600 on
    the 32-port build) of random matchings, reports, credit returns, boost flags and fence changes. The boost
    flags change in every cycle, and in some slots the model's grants must differ on the flags of the cycle
    before and of the cycle after the capture."""
    bench = CommitBench(dut, seed=3)
    bench.phase3_hook = random_phase3
    bench.cycle_hook = random_boost
    bench.probe_boost = True
    await bench.start()
    block_slots = 500 if NPORTS <= 8 else 150
    for block in range(4):
        await bench.run_slots(block_slots)
        granted = sum(g is not None for _, grants in bench.grant_log for g in grants)
        dut._log.info("random_matchings: slot %d, %d strobes, %d grants", (block + 1) * block_slots, bench.strobes,
                      granted)
    assert bench.strobes >= 4 * block_slots - 5, f"only {bench.strobes} grant strobes in {4 * block_slots} slots"
    dut._log.info("random_matchings: matchings whose grants depend on the boost cycle: %s", bench.boost_sensitive)
    assert min(bench.boost_sensitive.values()) > 0, (
        f"the stimulus did not tell the boost capture cycle from its neighbours: {bench.boost_sensitive}")


def steady_fence_phase3(bench, slot):
    """Random traffic as random_phase3 with the scheduled set left to the fence hook."""
    scheduled = list(bench.scheduled)
    matching = random_phase3(bench, slot)
    bench.scheduled = scheduled
    return matching


def fence_phase1(bench, slot):
    """Take a port out of the scheduled set, or put one back, in the second cycle of a slot, where the fence
    shows a new state."""
    if bench.rng.random() < 0.25:
        port = bench.rng.randrange(NPORTS)
        bench.scheduled[port] ^= 1


@cocotb.test()
async def fence_change_before_strobe(dut):
    """The scheduled set changes in the second cycle of a slot, as the fence shows it, so it can change after a
    matching's edge check and before its grants are strobed. Grants and dropped edges match the model, which
    masks the grant set again with the scheduled set of the cycle before the strobe, for 600 slots (200 on the
    32-port build)."""
    bench = CommitBench(dut, seed=17)
    bench.phase3_hook = steady_fence_phase3
    bench.cycle_hook = random_boost
    bench.fence_hook = fence_phase1
    await bench.start()
    await bench.run_slots(600 if NPORTS <= 8 else 200)
    dut._log.info("fence_change_before_strobe: %d strobes, %d grants removed by the second mask", bench.strobes,
                  bench.model.masked_off)
    assert bench.model.masked_off > 0, "no grant met a scheduled-set change before its strobe"


def single_cell_phase3(bench, slot):
    """VOQs (0,0,high) and (1,1,low) hold one cell, (2,2,high) two; every matching picks them again."""
    if slot == 2:
        bench.add_cells(0, 0, HIGH, 1)
        bench.add_cells(1, 1, LOW, 1)
        bench.add_cells(2, 2, HIGH, 2)
    if slot == 40:
        bench.add_cells(0, 0, HIGH, 1)
    assigned = [1, 1, 1] + [0] * (NPORTS - 3)
    output = [0, 1, 2] + [0] * (NPORTS - 3)
    return assigned, output, info_word(slot, bench.rng)


@cocotb.test()
async def scoreboard_single_cell(dut):
    """DR-4: consecutive matchings that all pick a VOQ holding one cell grant it once; a VOQ with two cells
    is granted twice; a cell reported later is granted once more. The estimate includes a grant exactly
    GRANT_EST_MAX cycles after its strobe."""
    bench = CommitBench(dut, seed=5, limit=64)
    bench.phase3_hook = single_cell_phase3
    await bench.start()
    await bench.run_slots(80)
    per_voq = {}
    for _, grants in bench.grant_log:
        for i, grant in enumerate(grants):
            if grant is not None:
                per_voq[(i, grant[0], grant[1])] = per_voq.get((i, grant[0], grant[1]), 0) + 1
    want = {(0, 0, HIGH): 2, (1, 1, LOW): 1, (2, 2, HIGH): 2}
    assert per_voq == want, f"grants per VOQ {per_voq}, expected {want}"


@cocotb.test()
async def scoreboard_early_estimate(dut):
    """The estimate may include a grant before GRANT_EST_MAX cycles: grants then never exceed the cells
    of a VOQ, on random traffic, for estimate delays of 1 to 5 cycles (invariants only, no exact compare)."""
    for delay in range(1, GRANT_EST_MAX):
        bench = CommitBench(dut, seed=100 + delay, estimate_delay=delay, exact=False)
        bench.phase3_hook = random_phase3
        bench.cycle_hook = random_boost
        await bench.start(clock=delay == 1)
        await bench.run_slots(300)
        dut._log.info("scoreboard_early_estimate: delay %d, %d strobes checked", delay, bench.strobes)


def class_phase3(bench, slot):
    """Input 0 matched to output 0 every slot, with the class situation of the slot set by the schedule."""
    plan = bench.class_plan.get(slot)
    if plan is not None:
        plan(bench)
    return [1] + [0] * (NPORTS - 1), [0] * NPORTS, info_word(slot, bench.rng)


@cocotb.test()
async def class_choice_with_boost(dut):
    """Class choice: high before low, a boosted class first, the other class when one has no cells or no
    credit, and a dropped edge when neither is eligible."""
    bench = CommitBench(dut, seed=7, limit=100)

    def fill(b):
        b.add_cells(0, 0, HIGH, 50)
        b.add_cells(0, 0, LOW, 50)

    def boost_low(b):
        b.boost[0][0][LOW] = 1

    def boost_both(b):
        b.boost[0][0][HIGH] = 1

    def no_low_credit(b):
        b.boost[0][0] = [0, 1]
        b.limit[0][LOW] = 0

    def no_credit(b):
        b.limit[0][HIGH] = 0

    def restore(b):
        b.limit[0] = [100, 100]
        b.boost[0][0] = [0, 0]

    bench.class_plan = {2: fill, 10: boost_low, 18: boost_both, 26: no_low_credit, 34: no_credit, 42: restore}
    bench.phase3_hook = class_phase3
    await bench.start()
    await bench.run_slots(50)
    by_slot = dict(bench.grant_log)
    expected = {8: (0, HIGH), 16: (0, LOW), 24: (0, HIGH), 32: (0, HIGH), 40: None, 48: (0, HIGH)}
    for tx_slot, want in expected.items():
        got = by_slot[tx_slot][0]
        assert got == want, f"tx slot {tx_slot} input 0: grant {got}, expected {want}"


def boost_capture_phase3(bench, slot):
    """Input 0 matched to output 0 every slot; input 1 and output 1 are left to the fill."""
    if slot == 2:
        for port in range(2):
            bench.add_cells(port, port, HIGH, 50)
            bench.add_cells(port, port, LOW, 50)
    return [1] + [0] * (NPORTS - 1), [0] * NPORTS, info_word(slot, bench.rng)


def boost_pulse(cycle):
    """Return a cycle hook that boosts the low class of pairs (0, 0) and (1, 1) in `cycle` only."""

    def hook(bench, now):
        for port in range(2):
            bench.boost[port][port][LOW] = int(now == cycle)

    return hook


@cocotb.test()
async def boost_read_at_capture(dut):
    """Commit takes the boost flags of the delivery cycle 4m + 3, the other inputs of 4m + 4. Pairs (0, 0), a
    matching edge, and (1, 1), a fill pair, hold cells of both classes with credit. A low-class boost set in
    4m + 3 alone, as when the grant of slot m - 1 clears it at 4m + 4, gives the low class in tx slot m + 3.
    A boost in 4m + 4 alone or in 4m + 2 alone gives the high class in every tx slot."""
    pulses = {"delivery cycle": (10, 3), "cycle after": (10, 4), "cycle before": (10, 2)}
    for label, (slot, phase) in pulses.items():
        bench = CommitBench(dut, seed=21, limit=200)
        bench.phase3_hook = boost_capture_phase3
        bench.cycle_hook = boost_pulse(SLOT_CYCLES * slot + phase)
        await bench.start(clock=label == "delivery cycle")
        await bench.run_slots(20)
        low_slot = tx_slot_of(slot) if label == "delivery cycle" else None
        by_slot = dict(bench.grant_log)
        for tx_slot in range(tx_slot_of(4), tx_slot_of(16)):
            want = LOW if tx_slot == low_slot else HIGH
            got = by_slot[tx_slot][:2]
            assert got == [(0, want), (1, want)], (
                f"boost in the {label} (cycle {SLOT_CYCLES * slot + phase}): tx slot {tx_slot} grants {got}, "
                f"expected class {want} on pairs (0, 0) and (1, 1)")
        dut._log.info("boost_read_at_capture: boost in the %s, low class granted in tx slot %s", label, low_slot)


def saturated_phase3(bench, slot):
    """Every VOQ has cells and credit; the auction hands over empty matchings, so the fill does all the work."""
    if slot == 1:
        for i in range(NPORTS):
            for o in range(NPORTS):
                bench.add_cells(i, o, HIGH, 4000)
    for o in range(NPORTS):
        bench.outstanding[o][HIGH] = 0
    return [0] * NPORTS, [0] * NPORTS, info_word(slot, bench.rng)


@cocotb.test()
async def fill_fairness(dut):
    """Fill alone under saturation: grants match the model slot by slot, the pointers desynchronize to a full
    permutation within NPORTS slots, and then every input gets every output once each NPORTS slots."""
    bench = CommitBench(dut, seed=9, limit=100)
    bench.phase3_hook = saturated_phase3
    await bench.start()
    await bench.run_slots(20 * NPORTS)
    log = [(slot, grants) for slot, grants in bench.grant_log if slot >= tx_slot_of(2 * NPORTS + 1)]
    for slot, grants in log:
        count = sum(g is not None for g in grants)
        assert count == NPORTS, f"tx slot {slot}: {count} fill grants under saturation, expected {NPORTS}"
    window = log[:NPORTS * 8]
    for i in range(NPORTS):
        served = [0] * NPORTS
        for _, grants in window:
            served[grants[i][0]] += 1
        assert served == [8] * NPORTS, f"input {i}: outputs served {served} over {len(window)} slots"


def two_by_two_phase3(bench, slot):
    """Inputs 0 and 1 both hold cells for outputs 0 and 1; no matching edges."""
    if slot == 1:
        for i in range(2):
            for o in range(2):
                bench.add_cells(i, o, HIGH, 100)
    return [0] * NPORTS, [0] * NPORTS, info_word(slot, bench.rng)


@cocotb.test()
async def fill_pointer_rules(dut):
    """Pointer rules on a 2x2 case: the first fill pairs 0-0 in iteration 1 and 1-1 in iteration 2, only the
    first pair moves pointers, so the next fill pairs 0-1 and 1-0, and the pattern alternates."""
    bench = CommitBench(dut, seed=13, limit=100)
    bench.phase3_hook = two_by_two_phase3
    await bench.start()
    await bench.run_slots(12)
    grants = [grants[:2] for slot, grants in bench.grant_log if slot >= tx_slot_of(1)][:6]
    expected = [[(0, 0), (1, 0)], [(1, 0), (0, 0)]] * 3
    assert grants == expected, f"2x2 fill grants {grants}, expected {expected}"


def test_commit():
    from tb import runner

    # The 32-port build runs the exact-compare tests that do not depend on the port count's square.
    for nports, cases in ((8, None), (32, ["random_matchings", "scoreboard_single_cell", "class_choice_with_boost",
                                           "boost_read_at_capture", "fill_pointer_rules",
                                           "fence_change_before_strobe"])):
        runner.run(name=f"commit_{nports}p", toplevel="chx_commit",
                   filelists=["rtl/common/common.f", "rtl/commit/commit.f", "rtl/commit/commit_checkers.f"],
                   test_module="test_commit", module_dir=Path(__file__).resolve().parent, testcase=cases,
                   parameters={"NPORTS": nports}, extra_env={"CHX_NPORTS": str(nports)})
