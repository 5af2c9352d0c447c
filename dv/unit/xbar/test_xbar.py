"""Unit tests of the crossbar with its transmit links, against the downlink model of the link_tx tests.

The bench drives the contract timeline: rx word k of crossbar slot s in cycle 4s+k, its payload verdict
in 4s+4 to 4s+7, the route of slot s in 4s-4 to 4s-1, the forward decision in 4s+1 to 4s+4, degraded
flags that change every cycle, the grant strobe at phase 3 and the counts. It compares every downlink
cell of every output, byte for byte, with the model: the routed cell's bytes 16 to 255 in tx slot s+1
and its restamped header, or an idle cell. Route patterns cover every input-output pair (all rotations)
and then random permutations and partial permutations with random forward bits.
"""

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model.cell_format import cell_words as cell_to_words
from model.cell_format import words_to_cell
from model.link_tx_model import TxSlot, describe_mismatch, expected_cell
from tb.packing import pack_array, unpack_array

CLOCK_PS = 2084  # 480 MHz rounded to an even picosecond count
SLOT_CYCLES = 4
SLOT_MOD = 1 << 16
FIRST_SOP_CYCLE = 3
RESET_CYCLES = 6
LOAD_PHASE = 1  # cycle 4t+1 holds every input of the header of tx slot t
WORD_BITS = 512
ROUTE_W = 7
GRANT_W = 7
PAYLOAD_VERDICT_W = 2
COUNTS_W = 32
FENCE_W = 2
COUNT_MOD = 1 << 16
LATENCY_MIN = 2
LATENCY_MAX = 64
WATCHDOG_CYCLES = 8000


def nports_from_env():
    return int(os.environ.get("CHX_NPORTS", "8"))


def pack_route(valid, source, cls):
    return (valid << 6) | (source << 1) | cls


def pack_grant(valid, port, cls):
    return (valid << 6) | (port << 1) | cls


class CrossbarSlot:
    """Stimulus of one crossbar slot: cells and verdicts per input, route and forward bit per output."""

    def __init__(self, nports, cells, verdicts, routes, forwards):
        self.nports = nports
        self.cells = cells  # per input, 256 bytes
        self.verdicts = verdicts  # per input, (crc_error, pcs_error)
        self.routes = routes  # per output, (valid, source, class)
        self.forwards = forwards  # per output


class XbarBench:
    """Clock, reset, stimulus and per-cycle checks of the crossbar with its transmit links."""

    def __init__(self, dut, seed, nports):
        self.dut = dut
        self.nports = nports
        self.rng = random.Random(seed)
        self.grant_rate = 0.85
        self.slot_base = self.rng.randrange(SLOT_MOD)
        self.cells_checked = 0
        self.data_cells_checked = 0
        self.pairs_forwarded = set()
        self.marks_seen = set()
        self._restart()

    def _restart(self):
        self.cycle = 0
        # Routes are invalid until the first load after reset, so slot 0 forwards nothing
        idle = self._idle_slot()
        self.crossbar = {-2: idle, -1: idle, 0: self.random_slot("none")}
        self.degraded_at_load = {}
        self.grant_of_slot = {}
        self.grant_values = [(0, 0, 0)] * self.nports
        self.delivered = [(0, 0)] * self.nports
        self.latency = self.rng.randint(LATENCY_MIN, LATENCY_MAX)
        self.expected = {}
        self.received = {}

    def _idle_slot(self):
        n = self.nports
        return CrossbarSlot(n, [bytes(256)] * n, [(0, 0)] * n, [(0, 0, 0)] * n, [0] * n)

    def random_slot(self, pattern):
        """A crossbar slot with routes from `pattern`: ('rotate', r), 'permutation', 'partial' or 'none'."""
        n = self.nports
        rng = self.rng
        cells = [rng.randbytes(256) for _ in range(n)]
        verdicts = [(rng.randrange(2), rng.randrange(2)) for _ in range(n)]
        if isinstance(pattern, tuple):
            sources = [(output + pattern[1]) % n for output in range(n)]
            valid = [1] * n
            forwards = [1] * n
        else:
            sources = list(range(n))
            rng.shuffle(sources)
            if pattern == "permutation":
                valid = [1] * n
            elif pattern == "partial":
                valid = [int(rng.random() < 0.5) for _ in range(n)]
            else:
                valid = [0] * n
            forwards = [int(rng.random() < 0.7) for _ in range(n)]
        routes = [(valid[output], sources[output], rng.randrange(2)) for output in range(n)]
        return CrossbarSlot(n, cells, verdicts, routes, forwards)

    async def start(self):
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        await self.reset()

    async def reset(self, cycles=RESET_CYCLES):
        """Hold reset for `cycles`, checking that no port sends, then release after a rising edge."""
        self.dut.rst_n.value = 0
        self._drive_reset_values()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            valid = self.dut.pcs_tx_valid.value.to_unsigned()
            sop = self.dut.pcs_tx_sop.value.to_unsigned()
            assert valid == 0 and sop == 0, f"in reset: pcs_tx_valid {valid:#x} pcs_tx_sop {sop:#x}, want 0"
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self._restart()

    def _drive_reset_values(self):
        dut = self.dut
        for signal in (dut.slot_phase, dut.slot_count, dut.rx_xbar_word, dut.rx_xbar_payload, dut.slot_xbar_route,
                       dut.slot_xbar_forward, dut.fence_xbar_degraded, dut.commit_tx_grant, dut.commit_grant_strobe,
                       dut.credit_tx_delivered, dut.credit_tx_freed, dut.fence_tx_state):
            signal.value = 0
        dut.loop_latency.value = LATENCY_MIN

    async def run(self, patterns):
        """Run one crossbar slot per pattern, then two partial-permutation slots so the last cells leave."""
        first_slot = self.cycle // SLOT_CYCLES
        patterns = list(patterns) + ["partial"] * 2
        for _ in range(len(patterns) * SLOT_CYCLES):
            await FallingEdge(self.dut.clk)
            self._check(self.cycle)
            slot = self.cycle // SLOT_CYCLES
            if self.cycle % SLOT_CYCLES == 0:
                self.crossbar[slot + 1] = self.random_slot(patterns[slot - first_slot])
                self.crossbar.pop(slot - 4, None)
            self._drive(self.cycle)
            self.cycle += 1
            if self.cycle % (50 * SLOT_CYCLES) == 0:
                self.dut._log.info(f"cycle {self.cycle}: {self.cells_checked} cells checked,"
                                   f" {len(self.pairs_forwarded)} input-output pairs forwarded")

    def _drive(self, cycle):
        dut = self.dut
        rng = self.rng
        n = self.nports
        phase = cycle % SLOT_CYCLES
        slot = cycle // SLOT_CYCLES
        dut.slot_phase.value = phase
        dut.slot_count.value = (self.slot_base + slot) % SLOT_MOD

        # Loop latency, changing at random cycles
        if rng.random() < 0.02:
            self.latency = rng.randint(LATENCY_MIN, LATENCY_MAX)
        dut.loop_latency.value = self.latency

        # Cells of slot s, word k in cycle 4s+k
        current = self.crossbar[slot]
        dut.rx_xbar_word.value = pack_array([cell_to_words(cell)[phase] for cell in current.cells], WORD_BITS)

        # Payload verdicts of slot s in cycles 4s+4 to 4s+7
        previous = self.crossbar[slot - 1]
        dut.rx_xbar_payload.value = pack_array([(crc << 1) | pcs for crc, pcs in previous.verdicts],
                                               PAYLOAD_VERDICT_W)

        # Routes of slot s+1 in slot s
        following = self.crossbar[slot + 1]
        dut.slot_xbar_route.value = pack_array([pack_route(*route) for route in following.routes], ROUTE_W)

        # Forward decisions of slot s in cycles 4s+1 to 4s+4
        forward_slot = self.crossbar[(cycle - 1) // SLOT_CYCLES]
        dut.slot_xbar_forward.value = pack_array(forward_slot.forwards, 1)

        # Degraded flags, live; the model takes them in cycle 4s+4 with the end of the forward decision
        degraded = [rng.randrange(2) for _ in range(n)]
        dut.fence_xbar_degraded.value = pack_array(degraded, 1)
        if phase == 0:
            self.degraded_at_load[slot] = degraded

        # Grants for tx slot t strobed in cycle 4t-1
        strobe = phase == SLOT_CYCLES - 1 and rng.random() < self.grant_rate
        if strobe:
            self.grant_values = [(int(rng.random() < 0.8), rng.randrange(n), rng.randrange(2)) for _ in range(n)]
            self.grant_of_slot[slot + 1] = [(port, cls) if valid else None for valid, port, cls in self.grant_values]
        elif phase == SLOT_CYCLES - 1:
            self.grant_of_slot[slot + 1] = [None] * n
        dut.commit_tx_grant.value = pack_array([pack_grant(*grant) for grant in self.grant_values], GRANT_W)
        dut.commit_grant_strobe.value = int(strobe)

        # Delivered counts of slot s in cycles 4s+2 to 4s+5; freed counts and fence state live
        if phase == 2:
            self.delivered = [(rng.randrange(COUNT_MOD), rng.randrange(COUNT_MOD)) for _ in range(n)]
        freed = [(rng.randrange(COUNT_MOD), rng.randrange(COUNT_MOD)) for _ in range(n)]
        fence = [rng.randrange(4) for _ in range(n)]
        dut.credit_tx_delivered.value = pack_array([(c1 << 16) | c0 for c0, c1 in self.delivered], COUNTS_W)
        dut.credit_tx_freed.value = pack_array([(c1 << 16) | c0 for c0, c1 in freed], COUNTS_W)
        dut.fence_tx_state.value = pack_array(fence, FENCE_W)

        # Model inputs of tx slot t = s+1, all known in cycle 4t+1
        if phase == LOAD_PHASE:
            self.expected[slot] = self._expected_slot(slot, freed, fence)

    def _expected_slot(self, tx_slot, freed, fence):
        crossbar_slot = self.crossbar[tx_slot - 1]
        degraded = self.degraded_at_load.pop(tx_slot, [0] * self.nports)
        grants = self.grant_of_slot.pop(tx_slot, [None] * self.nports)
        expected = []
        for output in range(self.nports):
            valid, source, cls = crossbar_slot.routes[output]
            forwarded = bool(valid and crossbar_slot.forwards[output])
            crc_error, pcs_error = crossbar_slot.verdicts[source]
            expected.append(TxSlot(
                slot=(self.slot_base + tx_slot) % SLOT_MOD,
                loop_latency=self.latency,
                forwarded=forwarded,
                source=source,
                cls=cls,
                marks=(degraded[source], pcs_error, crc_error),
                cell=crossbar_slot.cells[source],
                grant=grants[output],
                fence_state=fence[output],
                delivered=self.delivered[output],
                freed=freed[output],
            ))
        return expected

    def _check(self, cycle):
        dut = self.dut
        n = self.nports
        all_ports = (1 << n) - 1
        phase = cycle % SLOT_CYCLES
        valid = dut.pcs_tx_valid.value.to_unsigned()
        sop = dut.pcs_tx_sop.value.to_unsigned()
        # The harness releases the links with the crossbar, an edge later than the top does, so their
        # registered valid rises in cycle 1 here
        want_valid = all_ports if cycle >= 1 else 0
        assert valid == want_valid, f"cycle {cycle}: pcs_tx_valid {valid:#x}, want {want_valid:#x}"
        want_sop = all_ports if cycle >= FIRST_SOP_CYCLE and phase == FIRST_SOP_CYCLE else 0
        assert sop == want_sop, f"cycle {cycle} phase {phase}: pcs_tx_sop {sop:#x}, want {want_sop:#x}"
        if cycle < FIRST_SOP_CYCLE:
            return
        tx_slot, word_index = divmod(cycle - FIRST_SOP_CYCLE, SLOT_CYCLES)
        words = unpack_array(dut.pcs_tx_data.value.to_unsigned(), n, WORD_BITS)
        self.received.setdefault(tx_slot, []).append(words)
        if word_index == SLOT_CYCLES - 1:
            self._compare(tx_slot, self.received.pop(tx_slot))

    def _compare(self, tx_slot, words_by_cycle):
        expected = self.expected.pop(tx_slot)
        for output in range(self.nports):
            got_cell = words_to_cell([words[output] for words in words_by_cycle])
            tx = expected[output]
            want_cell = expected_cell(tx)
            assert got_cell == want_cell, describe_mismatch(output, tx, got_cell, want_cell)
            self.cells_checked += 1
            if tx.forwarded:
                self.data_cells_checked += 1
                self.pairs_forwarded.add((tx.source, output))
                self.marks_seen.add(tx.marks)


def rotations(nports):
    return [("rotate", shift) for shift in range(nports)]


def random_patterns(rng, count):
    return [rng.choice(["permutation", "partial"]) for _ in range(count)]


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_PS, timeout_unit="ps")
async def every_pair_then_random(dut):
    """All N rotations (every input-output pair), then random permutations and partial permutations."""
    nports = nports_from_env()
    bench = XbarBench(dut, seed=11, nports=nports)
    random_slots = 600 if nports <= 8 else 200
    patterns = rotations(nports) + random_patterns(bench.rng, random_slots)
    await bench.start()
    await bench.run(patterns)
    pairs = nports * nports
    assert len(bench.pairs_forwarded) == pairs, f"forwarded {len(bench.pairs_forwarded)} of {pairs} pairs"
    assert len(bench.marks_seen) == 8, f"restamp mark combinations seen {sorted(bench.marks_seen)}"
    dut._log.info(f"{bench.cells_checked} cells checked, {bench.data_cells_checked} forwarded")


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_PS, timeout_unit="ps")
async def reset_in_mid_traffic(dut):
    """Reset in the middle of a slot: every port stops at once, then sends an idle cell in tx slot 0 and
    the new traffic after it."""
    nports = nports_from_env()
    bench = XbarBench(dut, seed=12, nports=nports)
    await bench.start()
    await bench.run(random_patterns(bench.rng, 20))
    await FallingEdge(dut.clk)
    await bench.reset(cycles=3)
    before = bench.cells_checked
    await bench.run(random_patterns(bench.rng, 20))
    assert bench.cells_checked - before >= 19 * nports, "too few cells after reset"


def test_xbar():
    from tb import runner

    here = Path(__file__).resolve().parent
    for nports in (8, 32):
        runner.run(
            name=f"d2_xbar_{nports}p",
            toplevel="chx_xbar_tx_harness",
            filelists=["rtl/common/common.f", "rtl/xbar/xbar.f", "rtl/xbar/xbar_checkers.f", "rtl/link_tx/link_tx.f",
                       "rtl/link_tx/link_tx_checkers.f"],
            extra_sources=[here / "chx_xbar_tx_harness.sv"],
            test_module="test_xbar",
            module_dir=here,
            parameters={"NPORTS": nports},
            extra_env={"CHX_NPORTS": str(nports)},
        )
