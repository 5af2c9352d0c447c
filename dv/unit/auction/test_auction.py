"""Unit tests of chx_auction against the auction reference model.

Every matching is checked against run_matching on the snapshot that the context latched: the
snapshot itself (discount of the weights driven in the latch cycle by the other contexts'
assignments), epsilon, scheduled mask, the prices after each iteration, the delivered matching
(assignment, converged flag, epsilon, weight, context, delivery cycle) and the saturation pulses.
Converged matchings without a saturation must also meet the Lemma 2 bound W* - n*epsilon.
"""

import os
import random
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from scipy.optimize import linear_sum_assignment

from model import auction_model
from model.params import NCONTEXTS, NITER, PORT_W, PRICE_MAX, PRICE_W, SLOT_W, WEIGHT_MAX, WEIGHT_W
from tb.packing import unpack_array as unpack

SLOT_CYCLES = 4
FRAME_CYCLES = SLOT_CYCLES * NCONTEXTS
START_STAGGER = SLOT_CYCLES + 1
MATCHING_CYCLES = NITER * SLOT_CYCLES
PAIR_CELLS_W = 2
S1_COPY_ROWS = 4
CTX_W = 2
MATCH_WEIGHT_W = WEIGHT_W + PORT_W
CLOCK_NS = 2
RESET_CYCLES = 3

# match_info_t, most significant field first: valid, context_id, converged, epsilon, weight
INFO_WEIGHT_LSB = 0
INFO_EPSILON_LSB = INFO_WEIGHT_LSB + MATCH_WEIGHT_W
INFO_CONVERGED_LSB = INFO_EPSILON_LSB + WEIGHT_W
INFO_CONTEXT_LSB = INFO_CONVERGED_LSB + 1
INFO_VALID_LSB = INFO_CONTEXT_LSB + CTX_W


def field(value, lsb, width):
    """Return bits lsb+width-1..lsb of an integer."""
    return (value >> lsb) & ((1 << width) - 1)


def pack(elements, width):
    """Pack a flat list into an integer, element 0 in the least significant bits."""
    word = 0
    for index, element in enumerate(elements):
        word |= (int(element) & ((1 << width) - 1)) << (index * width)
    return word


def mask_bits(mask, nports):
    """Return the list of port indices set in a mask."""
    return [port for port in range(nports) if (mask >> port) & 1]


def lemma2_bound(snapshot, scheduled, epsilon, nports):
    """Return W* - n*epsilon over the scheduled ports, W* from linear_sum_assignment."""
    ports = mask_bits(scheduled, nports)
    if not ports:
        return 0
    matrix = np.array([[snapshot[i][j] for j in ports] for i in ports])
    rows, cols = linear_sum_assignment(matrix, maximize=True)
    return int(matrix[rows, cols].sum()) - len(ports) * epsilon


def iteration_saturations(snapshot, epsilon, scheduled, prices, pointer, nports):
    """Return the saturation count of each iteration, stepping the model's iteration function."""
    sched = set(auction_model.scheduled_ports(scheduled, nports))
    prices = list(prices)
    owner = [None] * nports
    assigned = [None] * nports
    minimum = min((prices[j] for j in sched), default=0)
    counts = []
    trace = []
    for iteration in range(NITER):
        counts.append(
            auction_model.run_iteration(snapshot, epsilon, sched, prices, owner, assigned, pointer % nports, nports)
        )
        if iteration == 0:
            prices[:] = [max(0, p - minimum) for p in prices]
        trace.append(list(prices))
    return counts, trace


class Matching:
    """One matching a context started, with its expected results."""

    def __init__(self, context, start_cycle, snapshot, epsilon, scheduled, prices, pointer, nports):
        self.context = context
        self.start_cycle = start_cycle
        self.snapshot = snapshot
        self.epsilon = epsilon
        self.scheduled = scheduled
        self.pointer = pointer
        self.start_prices = list(prices)
        self.result = auction_model.run_matching(snapshot, epsilon, scheduled, prices, pointer, nports)
        self.saturations, trace = iteration_saturations(snapshot, epsilon, scheduled, prices, pointer, nports)
        for iteration in range(NITER):
            assert trace[iteration] == self.result["iterations"][iteration]["prices"], "iteration stepping differs"
        # Delivered at the first phase-3 cycle after the fourth write-back
        done = start_cycle + MATCHING_CYCLES
        self.deliver_cycle = done + (SLOT_CYCLES - 1 - done % SLOT_CYCLES) % SLOT_CYCLES

    def assignment_after(self, cycle):
        """Return the assignment the context's registers show in `cycle`, or None before the first write-back."""
        completed = min(NITER, (cycle - self.start_cycle) // SLOT_CYCLES)
        if completed <= 0:
            return None
        return self.result["iterations"][completed - 1]["assigned"]


class AuctionBench:
    """Drives the auction's inputs cycle by cycle and checks it against the model."""

    def __init__(self, dut, nports, stimulus, seed, preload=None):
        self.dut = dut
        self.nports = nports
        self.stimulus = stimulus
        self.preload = preload
        self.deposit = None
        self.rng = random.Random(seed)
        self.cycle = 0
        self.driven = {}
        self.prices = [[0] * nports for _ in range(NCONTEXTS)]
        self.started = [0] * NCONTEXTS
        self.current = [None] * NCONTEXTS
        self.previous = [None] * NCONTEXTS
        self.pending = []
        self.saturation_expected = {}
        self.checked = dict(matchings=0, converged=0, lemma2=0, discounted=0, renormalized=0, saturations=0)
        self.max_price = 0

    def fail(self, message):
        raise AssertionError(f"cycle {self.cycle} slot {self.cycle // SLOT_CYCLES} phase {self.cycle % SLOT_CYCLES}: {message}")

    async def reset(self, edges=RESET_CYCLES):
        """Hold reset over `edges` rising clock edges, then release it so that the next cycle is cycle 0.

        With no edge the reset is a pulse between two edges, so no flop without a reset is flushed."""
        dut = self.dut
        if edges == 0:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.drive_cycle(0)
        for _ in range(edges):
            await RisingEdge(dut.clk)
        if edges == 0:
            await Timer(CLOCK_NS / 4, unit="ns")
        else:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.cycle = 0
        self.driven = {}
        self.prices = [[0] * self.nports for _ in range(NCONTEXTS)]
        self.started = [0] * NCONTEXTS
        self.current = [None] * NCONTEXTS
        self.previous = [None] * NCONTEXTS
        self.pending = []
        self.saturation_expected = {}
        self.drive_cycle(0)

    def drive_cycle(self, cycle):
        """Drive slot counter, phase and the scheduler inputs of one cycle and remember them."""
        n = self.nports
        weights, pair_cells, epsilon, scheduled = self.stimulus(self, cycle)
        self.driven[cycle] = (weights, pair_cells, epsilon, scheduled)
        self.driven.pop(cycle - 2 * FRAME_CYCLES, None)
        dut = self.dut
        dut.slot_phase.value = cycle % SLOT_CYCLES
        dut.slot_count.value = (cycle // SLOT_CYCLES) % (1 << SLOT_W)
        dut.weight_matrix.value = pack([weights[i][j] for i in range(n) for j in range(n)], WEIGHT_W)
        dut.weight_pair_cells.value = pack([pair_cells[i][j] for i in range(n) for j in range(n)], PAIR_CELLS_W)
        dut.weight_epsilon.value = epsilon
        dut.fence_scheduled.value = scheduled

    def others(self, context, cycle):
        """Assignments the other contexts hold in `cycle`."""
        assignments = []
        for other in range(NCONTEXTS):
            if other == context:
                continue
            held = None
            if self.current[other] is not None:
                held = self.current[other].assignment_after(cycle)
                if held is None and self.previous[other] is not None:
                    held = self.previous[other].result["assigned"]
            assignments.append(held if held is not None else [None] * self.nports)
        return assignments

    def start(self, context, hook):
        """A context latched at the end of the previous cycle: check the snapshot and run the model."""
        n = self.nports
        latch_cycle = self.cycle - 1
        weights, pair_cells, epsilon, scheduled = self.driven[latch_cycle]
        others = self.others(context, latch_cycle)
        expected_snapshot = auction_model.discount(weights, pair_cells, others, n)
        if (latch_cycle + 1) % FRAME_CYCLES != (context * START_STAGGER) % FRAME_CYCLES:
            self.fail(f"context {context} started off its frame cycle")
        snapshot = [hook["snapshot"][(context * n + i) * n:(context * n + i + 1) * n] for i in range(n)]
        for i in range(n):
            for j in range(n):
                if snapshot[i][j] != expected_snapshot[i][j]:
                    self.fail(
                        f"context {context} snapshot input {i} output {j}: expected {expected_snapshot[i][j]}"
                        f" (weight {weights[i][j]}, pair cells {pair_cells[i][j]}, claimed by"
                        f" {sum(1 for held in others if held[i] == j)} other contexts), seen {snapshot[i][j]}"
                    )
                if expected_snapshot[i][j] != weights[i][j]:
                    self.checked["discounted"] += 1
        if hook["epsilon"][context] != epsilon:
            self.fail(f"context {context} epsilon: expected {epsilon}, seen {hook['epsilon'][context]}")
        if hook["scheduled"][context] != scheduled:
            self.fail(f"context {context} scheduled: expected {scheduled:#x}, seen {hook['scheduled'][context]:#x}")
        if hook["prices"][context] != self.prices[context]:
            self.fail(f"context {context} carried prices: expected {self.prices[context]}, seen {hook['prices'][context]}")
        if self.preload is not None:
            preloaded = self.preload(self, context)
            if preloaded is not None:
                # Deposit before the first iteration reads the prices in this cycle. Stage 1 reads
                # its own registered copies of the starting context's prices, with unscheduled
                # outputs at 2^18, so they take the preload as well.
                prices = [list(row) for row in hook["prices"]]
                prices[context] = list(preloaded)
                stage1 = [p if (scheduled >> j) & 1 else 1 << PRICE_W for j, p in enumerate(preloaded)]
                self.deposit = (
                    pack([p for row in prices for p in row], PRICE_W),
                    pack(stage1 * (n // S1_COPY_ROWS), PRICE_W + 1),
                )
                self.prices[context] = list(preloaded)
        matching = Matching(
            context, self.cycle, expected_snapshot, epsilon, scheduled, self.prices[context],
            self.started[context] % n, n,
        )
        if any(p > 0 for p in self.prices[context]) and min(
            (self.prices[context][j] for j in mask_bits(scheduled, n)), default=0
        ) > 0:
            self.checked["renormalized"] += 1
        self.started[context] += 1
        self.prices[context] = list(matching.result["prices"])
        self.previous[context] = self.current[context]
        self.current[context] = matching
        self.pending.append(matching)
        for iteration in range(NITER):
            self.saturation_expected[self.cycle + (iteration + 1) * SLOT_CYCLES] = matching.saturations[iteration]

    def check_prices(self, hook):
        """After every write-back the context's prices equal the model's iteration prices."""
        for context in range(NCONTEXTS):
            matching = self.current[context]
            if matching is None:
                continue
            elapsed = self.cycle - matching.start_cycle
            if elapsed <= 0 or elapsed % SLOT_CYCLES or elapsed > MATCHING_CYCLES:
                continue
            iteration = elapsed // SLOT_CYCLES
            expected = matching.result["iterations"][iteration - 1]["prices"]
            seen = hook["prices"][context]
            for port in range(self.nports):
                if seen[port] != expected[port]:
                    self.fail(
                        f"context {context} iteration {iteration} output {port} price: expected {expected[port]}, "
                        f"seen {seen[port]}"
                    )
            self.max_price = max(self.max_price, max(seen))

    def check_saturation(self):
        """The saturation pulse follows each write-back with a saturated winning bid."""
        seen = int(self.dut.auction_csr_price_saturated.value)
        expected = 1 if self.saturation_expected.pop(self.cycle, 0) else 0
        if seen != expected:
            self.fail(f"saturation pulse: expected {expected}, seen {seen}")
        self.checked["saturations"] += seen

    def check_delivery(self):
        """A delivered matching equals the model's, at its delivery cycle."""
        n = self.nports
        dut = self.dut
        info = int(dut.auction_commit_info.value)
        valid = field(info, INFO_VALID_LSB, 1)
        due = self.pending[0] if self.pending and self.pending[0].deliver_cycle == self.cycle else None
        if not valid:
            if due is not None:
                self.fail(f"matching of context {due.context} started in cycle {due.start_cycle} not delivered")
            return
        if due is None:
            self.fail("matching delivered with none due")
        self.pending.pop(0)
        result = due.result
        seen_context = field(info, INFO_CONTEXT_LSB, CTX_W)
        seen_converged = field(info, INFO_CONVERGED_LSB, 1)
        seen_epsilon = field(info, INFO_EPSILON_LSB, WEIGHT_W)
        seen_weight = field(info, INFO_WEIGHT_LSB, MATCH_WEIGHT_W)
        assigned_mask = int(dut.auction_commit_assigned.value)
        outputs = unpack(int(dut.auction_commit_output.value), n, PORT_W)
        label = f"context {due.context} matching of cycle {due.start_cycle}"
        if seen_context != due.context:
            self.fail(f"{label}: context expected {due.context}, seen {seen_context}")
        for i in range(n):
            expected = result["assigned"][i]
            seen = outputs[i] if (assigned_mask >> i) & 1 else None
            if seen != expected:
                self.fail(f"{label} input {i}: expected output {expected}, seen {seen} (model {result['assigned']})")
            if seen is None and outputs[i] != 0:
                self.fail(f"{label} input {i}: unassigned with output field {outputs[i]}")
        if seen_converged != int(result["converged"]):
            self.fail(f"{label}: converged expected {int(result['converged'])}, seen {seen_converged}")
        if seen_epsilon != due.epsilon:
            self.fail(f"{label}: epsilon expected {due.epsilon}, seen {seen_epsilon}")
        if seen_weight != result["weight"]:
            self.fail(f"{label}: weight expected {result['weight']}, seen {seen_weight}")

        # DR-1: converged means every scheduled input holds an output
        holds = all((assigned_mask >> i) & 1 for i in mask_bits(due.scheduled, n))
        if bool(seen_converged) != holds:
            self.fail(f"{label}: converged flag {seen_converged} with scheduled inputs holding outputs {holds}")

        # Lemma 2 on converged matchings whose prices never saturated
        if seen_converged:
            self.checked["converged"] += 1
            if sum(due.saturations) == 0:
                bound = lemma2_bound(due.snapshot, due.scheduled, due.epsilon, n)
                if seen_weight < bound:
                    self.fail(f"{label}: weight {seen_weight} below W* - n*eps = {bound}")
                self.checked["lemma2"] += 1
        self.checked["matchings"] += 1

    def read_hooks(self):
        """Read the context registers once."""
        n = self.nports
        auction = self.dut
        start = int(auction.ctx_start_q.value)
        return dict(
            start=start,
            snapshot=unpack(int(auction.ctx_snapshot_q.value), NCONTEXTS * n * n, WEIGHT_W) if start else None,
            epsilon=unpack(int(auction.ctx_epsilon_q.value), NCONTEXTS, WEIGHT_W),
            scheduled=unpack(int(auction.ctx_scheduled_q.value), NCONTEXTS, n),
            prices=[
                unpack(word, n, PRICE_W)
                for word in unpack(int(auction.ctx_price_q.value), NCONTEXTS, n * PRICE_W)
            ],
        )

    async def run(self, cycles):
        """Run `cycles` cycles, checking every cycle; the cycle bound is the watchdog."""
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            hook = self.read_hooks()
            if hook["start"] & (hook["start"] - 1):
                self.fail(f"several contexts started: {hook['start']:#x}")
            self.check_prices(hook)
            for context in range(NCONTEXTS):
                if (hook["start"] >> context) & 1:
                    self.start(context, hook)
            self.check_saturation()
            self.check_delivery()
            await FallingEdge(dut.clk)
            if self.deposit is not None:
                dut.ctx_price_q.value, dut.s1_price_q.value = self.deposit
                self.deposit = None
            self.drive_cycle(self.cycle)
        if self.pending and self.pending[0].deliver_cycle < self.cycle:
            self.fail("a matching was never delivered")

    def report(self, name):
        dut = self.dut
        dut._log.info(f"{name}: {self.cycle} cycles, checks {self.checked}, largest price {self.max_price}")
        if self.checked["matchings"] == 0:
            raise AssertionError(f"{name}: no matching was checked")


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())


def nports_of(dut):
    return len(dut.fence_scheduled)


def all_ports(n):
    return (1 << n) - 1


def random_matrix(rng, n, top):
    return [[rng.randint(0, top) for _ in range(n)] for _ in range(n)]


def full_cells(n):
    return [[3] * n for _ in range(n)]


async def run_bench(dut, stimulus, cycles, seed, name, expect=None, preload=None):
    start_clock(dut)
    bench = AuctionBench(dut, nports_of(dut), stimulus, seed, preload)
    await bench.reset()
    await bench.run(cycles)
    bench.report(name)
    for key, minimum in (expect or {}).items():
        if bench.checked[key] < minimum:
            raise AssertionError(f"{name}: only {bench.checked[key]} {key}, expected at least {minimum}")
    return bench


SLOTS = int(os.environ.get("CHX_AUCTION_SLOTS", "300"))

# Watchdog: a test that runs past twice its planned cycles fails
WATCHDOG_NS = 2 * (SLOTS + 100) * SLOT_CYCLES * CLOCK_NS


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_weights(dut):
    """Random weights, pair cells and epsilon every cycle, all ports scheduled: every matching equals the model."""

    def stimulus(bench, cycle):
        n, rng = bench.nports, bench.rng
        top = rng.choice([7, 255, WEIGHT_MAX])
        return random_matrix(rng, n, top), random_matrix(rng, n, 3), rng.choice([1, 1, 2, 16, 300]), all_ports(n)

    await run_bench(dut, stimulus, SLOTS * SLOT_CYCLES, 1, "random_weights",
                    dict(matchings=SLOTS - 8, converged=1, lemma2=1, discounted=1, renormalized=1))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def equal_weights(dut):
    """All weights equal: each input starts its tie order at its own offset from the pointer, and
    every matching equals the model's."""

    def stimulus(bench, cycle):
        n = bench.nports
        return [[100] * n for _ in range(n)], full_cells(n), 1, all_ports(n)

    await run_bench(dut, stimulus, SLOTS * SLOT_CYCLES, 2, "equal_weights", dict(matchings=SLOTS - 8))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def dominant_row(dut):
    """One row far heavier than the rest, held for several slots: carried prices follow the model."""

    def stimulus(bench, cycle):
        n, rng = bench.nports, bench.rng
        epoch = random.Random(cycle // (8 * SLOT_CYCLES))
        row = epoch.randrange(n)
        weights = [[rng.randint(0, 20) for _ in range(n)] for _ in range(n)]
        weights[row] = [epoch.randint(4000, WEIGHT_MAX) for _ in range(n)]
        return weights, full_cells(n), epoch.choice([1, 8, 64]), all_ports(n)

    # At 32 ports the carried prices stay too far apart for four iterations to seat every input, and
    # the model finds no converged matching either, so convergence is required of the 8-port build only
    expect = dict(matchings=SLOTS - 8)
    if nports_of(dut) <= 8:
        expect.update(converged=1)
    await run_bench(dut, stimulus, SLOTS * SLOT_CYCLES, 3, "dominant_row", expect)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def zero_rows(dut):
    """DR-1: zero rows still bid, and converged means every scheduled input holds an output."""

    def stimulus(bench, cycle):
        n, rng = bench.nports, bench.rng
        epoch = random.Random(1000 + cycle // (4 * SLOT_CYCLES))
        weights = [[0] * n for _ in range(n)]
        if epoch.random() < 0.5:
            # The design review's case: one nonzero row, w00 = 30 and w01 = 45, epsilon 1
            weights[0][0], weights[0][1] = 30, 45
            epsilon = 1
        else:
            for row in epoch.sample(range(n), epoch.randint(1, n - 1)):
                weights[row] = [rng.randint(0, 60) for _ in range(n)]
            epsilon = epoch.choice([1, 3])
        return weights, full_cells(n), epsilon, all_ports(n)

    # Four iterations rarely seat all 32 inputs, so convergence is required of the 8-port build only
    expect = dict(matchings=SLOTS - 8)
    if nports_of(dut) <= 8:
        expect.update(converged=1, lemma2=1)
    await run_bench(dut, stimulus, SLOTS * SLOT_CYCLES, 4, "zero_rows", expect)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def fenced_ports(dut):
    """DR-5/DR-8: scheduled sets change (empty, lone port, subsets); unscheduled prices floor at zero."""

    def stimulus(bench, cycle):
        n, rng = bench.nports, bench.rng
        epoch = random.Random(2000 + cycle // (6 * SLOT_CYCLES))
        kind = epoch.randrange(4)
        if kind == 0:
            scheduled = 1 << epoch.randrange(n)
        elif kind == 1:
            scheduled = 0 if epoch.random() < 0.3 else all_ports(n)
        else:
            scheduled = epoch.randrange(1 << n)
        weights = random_matrix(rng, n, epoch.choice([50, 2000]))
        for port in range(n):
            if not (scheduled >> port) & 1:
                for other in range(n):
                    weights[port][other] = 0
                    weights[other][port] = 0
        return weights, full_cells(n), epoch.choice([1, 5, 400]), scheduled

    bench = await run_bench(dut, stimulus, SLOTS * SLOT_CYCLES, 5, "fenced_ports",
                            dict(matchings=SLOTS - 8, renormalized=1))
    if bench.max_price > PRICE_MAX // 2:
        raise AssertionError(f"fenced_ports: price {bench.max_price} suggests a wrapped renormalization")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def snapshot_discount(dut):
    """DR-12: weights held for many slots with one or two cells per pair; pairs claimed by other contexts weigh zero."""

    def stimulus(bench, cycle):
        n = bench.nports
        epoch = random.Random(3000 + cycle // (16 * SLOT_CYCLES))
        weights = random_matrix(epoch, n, 500)
        cells = [[epoch.choice([0, 1, 1, 2, 3]) for _ in range(n)] for _ in range(n)]
        return weights, cells, 2, all_ports(n)

    await run_bench(dut, stimulus, SLOTS * SLOT_CYCLES, 6, "snapshot_discount",
                    dict(matchings=SLOTS - 8, discounted=SLOTS))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def price_stress(dut):
    """Largest epsilon with extreme weights and shrinking scheduled sets: prices and saturation pulses match."""

    def stimulus(bench, cycle):
        n, rng = bench.nports, bench.rng
        epoch = random.Random(4000 + cycle // (3 * SLOT_CYCLES))
        weights = [[rng.choice([0, WEIGHT_MAX]) for _ in range(n)] for _ in range(n)]
        scheduled = epoch.randrange(1, 1 << n) if epoch.random() < 0.5 else all_ports(n)
        return weights, full_cells(n), WEIGHT_MAX, scheduled

    await run_bench(dut, stimulus, SLOTS * SLOT_CYCLES, 7, "price_stress", dict(matchings=SLOTS - 8))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def price_saturation(dut):
    """Prices preloaded near 2^18 - 1 saturate in the first iteration: saturated prices, the pulses and renormalization match.

    Bids never reach the saturation limit from the ports alone (prices stay below about 50,000 in
    price_stress), so every fourth matching starts from prices written into ctx_price_q."""

    def stimulus(bench, cycle):
        n, rng = bench.nports, bench.rng
        weights = random_matrix(rng, n, WEIGHT_MAX)
        scheduled = rng.randrange(1, 1 << n) if rng.random() < 0.3 else all_ports(n)
        return weights, full_cells(n), rng.choice([1, 100, WEIGHT_MAX]), scheduled

    def preload(bench, context):
        if bench.rng.random() < 0.25:
            return [bench.rng.randint(PRICE_MAX - 2000, PRICE_MAX) for _ in range(bench.nports)]
        return None

    await run_bench(dut, stimulus, SLOTS * SLOT_CYCLES, 9, "price_saturation",
                    dict(matchings=SLOTS - 8, saturations=SLOTS // 30), preload)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reset_mid_run(dut):
    """A reset in mid-matching clears prices, pointers and assignments; the first matchings after it match the model."""

    def stimulus(bench, cycle):
        n, rng = bench.nports, bench.rng
        return random_matrix(rng, n, 300), random_matrix(rng, n, 3), 4, all_ports(n)

    start_clock(dut)
    bench = AuctionBench(dut, nports_of(dut), stimulus, 8)
    await bench.reset()
    await bench.run(37 * SLOT_CYCLES + 2)
    await bench.reset()
    await bench.run(60 * SLOT_CYCLES)
    bench.report("reset_mid_run")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reset_between_edges(dut):
    """A reset pulse between two clock edges in mid-matching, which flushes no stage, clears every stage flag;
    the checker finds no stage value written back or flagged without a valid, and the matchings match the model."""

    def stimulus(bench, cycle):
        n, rng = bench.nports, bench.rng
        return random_matrix(rng, n, 300), random_matrix(rng, n, 3), 4, all_ports(n)

    start_clock(dut)
    bench = AuctionBench(dut, nports_of(dut), stimulus, 10)
    await bench.reset()
    for cut in (37 * SLOT_CYCLES + 2, 23 * SLOT_CYCLES + 1, 41 * SLOT_CYCLES + 3):
        await bench.run(cut)
        dut._log.info("reset_between_edges: reset pulse at cycle %d", bench.cycle)
        await bench.reset(edges=0)
    await bench.run(60 * SLOT_CYCLES)
    bench.report("reset_between_edges")


def run_auction(nports, slots):
    """Build chx_auction at `nports` ports with its checkers and run every test above for `slots` slots."""
    from tb import runner

    repo = Path(__file__).resolve().parents[3]
    runner.run(
        name=f"auction_{nports}p",
        toplevel="chx_auction",
        filelists=[
            repo / "rtl/common/common.f",
            repo / "rtl/auction/auction.f",
            repo / "rtl/auction/auction_checkers.f",
        ],
        test_module="test_auction",
        module_dir=Path(__file__).resolve().parent,
        parameters={"NPORTS": nports},
        extra_env={"CHX_AUCTION_SLOTS": str(slots)},
    )


def test_auction():
    """The 8-port build, 300 slots a test."""
    run_auction(8, int(os.environ.get("CHX_AUCTION_SLOTS", "300")))


@pytest.mark.long
def test_auction_32p():
    """The 32-port build, 60 slots a test; its build alone takes several minutes."""
    run_auction(32, 60)
