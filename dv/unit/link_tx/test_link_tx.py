"""Unit tests of one transmit link against the reference model in dv/model/link_tx_model.py.

The bench drives the crossbar side with the timing that chx_xbar gives (word k of crossbar slot s in
cycle 4s+k+2, cell information held in 4s+5 to 4s+8), the grant strobe at phase 3, delivered counts
held in 4s+2 to 4s+5, and freed counts, fence state and loop latency that change at random cycles.
Every cycle it checks pcs_tx_valid and pcs_tx_sop, and every cell it compares byte for byte with the
model: header fields, CRC-16 (binascii.crc_hqx), payload of forwarded cells, zero payload of idle cells.

The top releases the link's reset one edge ahead of the rest of the block, so the bench runs one lead
cycle with the slot inputs still at their reset values before cycle 0. The link must send nothing in the
lead cycle, and pcs_tx_valid must be high from cycle 0 on.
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
from tb.packing import pack_cfg

CLOCK_PS = 2084  # 480 MHz rounded to an even picosecond count
SLOT_CYCLES = 4
SLOT_MOD = 1 << 16
FIRST_SOP_CYCLE = 3
RESET_CYCLES = 6
LEAD_CYCLES = 1  # cycles between the link's reset release and cycle 0 of the block
LOAD_CYCLE_OF_SLOT = 1  # cycle 4t+1 holds every input of the header of tx slot t
WATCHDOG_CYCLES = 4000
FENCE_STATES = 4
COUNT_MOD = 1 << 16
LATENCY_MIN = 2
LATENCY_MAX = 64


def random_cell(rng):
    return bytes(rng.getrandbits(8) for _ in range(256))


class LinkTxBench:
    """Clock, reset, stimulus and per-cycle checks of chx_link_tx."""

    def __init__(self, dut, seed, grant_rate=0.85, forward_rate=0.6, latency_change_rate=0.02):
        self.dut = dut
        self.rng = random.Random(seed)
        self.grant_rate = grant_rate
        self.forward_rate = forward_rate
        self.latency_change_rate = latency_change_rate
        self.latency_schedule = None
        self.slot_base = 0
        self.cells_checked = 0
        self.data_cells_checked = 0
        self.grants_checked = 0
        self.latencies_seen = set()
        self.quiet_words_checked = 0
        self.lead_cycles_checked = 0
        self._restart()

    def _restart(self):
        self.cycle = 0
        self.crossbar = {-2: self._idle_crossbar_slot(), -1: self._idle_crossbar_slot()}
        self.grant_of_slot = {}
        self.expected = {}
        self.received = {}
        self.grant_value = (0, 0, 0)
        self.delivered = (0, 0)
        self.latency = self.rng.randint(LATENCY_MIN, LATENCY_MAX)

    @staticmethod
    def _idle_crossbar_slot():
        return {"forwarded": False, "source": 0, "cls": 0, "marks": (0, 0, 0), "cell": bytes(256)}

    def _random_crossbar_slot(self):
        return {
            "forwarded": self.rng.random() < self.forward_rate,
            "source": self.rng.randrange(32),
            "cls": self.rng.randrange(2),
            "marks": tuple(self.rng.randrange(2) for _ in range(3)),
            "cell": random_cell(self.rng),
        }

    async def start(self):
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        await self.reset()

    async def reset(self, cycles=RESET_CYCLES):
        """Hold reset for `cycles`, checking that the link sends nothing, then release after a rising edge."""
        self.dut.rst_n.value = 0
        self._drive_reset_values()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            valid = int(self.dut.pcs_tx_valid.value)
            sop = int(self.dut.pcs_tx_sop.value)
            assert valid == 0 and sop == 0, f"in reset: pcs_tx_valid {valid} pcs_tx_sop {sop}, want 0 0"
            self._check_quiet_word("in reset")
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        for lead in range(LEAD_CYCLES):
            await FallingEdge(self.dut.clk)
            valid = int(self.dut.pcs_tx_valid.value)
            sop = int(self.dut.pcs_tx_sop.value)
            assert valid == 0 and sop == 0, (
                f"lead cycle {lead} after the link's reset: pcs_tx_valid {valid} pcs_tx_sop {sop}, want 0 0")
            self._check_quiet_word(f"lead cycle {lead} after the link's reset")
            self.lead_cycles_checked += 1
        self._restart()

    def _drive_reset_values(self):
        dut = self.dut
        dut.slot_phase.value = 0
        dut.slot_count.value = 0
        dut.cfg.value = pack_cfg({"loop_latency": LATENCY_MIN})
        dut.xbar_tx_word.value = 0
        dut.xbar_tx_forward.value = 0
        dut.xbar_tx_source.value = 0
        dut.xbar_tx_class.value = 0
        dut.xbar_tx_marks.value = 0
        dut.commit_tx_grant.value = 0
        dut.commit_grant_strobe.value = 0
        dut.credit_tx_delivered.value = 0
        dut.credit_tx_freed.value = 0
        dut.fence_tx_state.value = 0

    async def run(self, slots, plan=None):
        """Run `slots` slots; plan(slot) may override the random crossbar slot."""
        await self.run_cycles(slots * SLOT_CYCLES, plan)

    async def run_cycles(self, cycles, plan=None):
        """Run `cycles` cycles, checking and driving each."""
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self._check(self.cycle)
            self._drive(self.cycle, plan)
            self.cycle += 1
            if self.cycle % (100 * SLOT_CYCLES) == 0:
                self.dut._log.info(f"cycle {self.cycle}: {self.cells_checked} cells checked")

    def _drive(self, cycle, plan):
        dut = self.dut
        rng = self.rng
        phase = cycle % SLOT_CYCLES
        slot = cycle // SLOT_CYCLES
        dut.slot_phase.value = phase
        dut.slot_count.value = (self.slot_base + slot) % SLOT_MOD

        # Crossbar slot plan, made at its first cycle
        if phase == 0:
            self.crossbar[slot] = plan(slot) if plan else self._random_crossbar_slot()
            self.crossbar.pop(slot - 4, None)

        # Loop latency and the other configuration fields
        if self.latency_schedule is not None:
            self.latency = self.latency_schedule(cycle)
        elif rng.random() < self.latency_change_rate:
            self.latency = rng.randint(LATENCY_MIN, LATENCY_MAX)
        dut.cfg.value = pack_cfg({
            "loop_latency": self.latency,
            "eps_shift": rng.randrange(16),
            "voq_limit": rng.randrange(4096),
            "fence_on_degrade": rng.randrange(2),
        })

        # Crossbar word k of slot s in cycle 4s+k+2
        word_slot, word_index = divmod(cycle - 2, SLOT_CYCLES)
        dut.xbar_tx_word.value = cell_to_words(self.crossbar[word_slot]["cell"])[word_index]

        # Crossbar cell information of slot s in cycles 4s+5 to 4s+8
        info = self.crossbar[(cycle - 5) // SLOT_CYCLES]
        dut.xbar_tx_forward.value = int(info["forwarded"])
        dut.xbar_tx_source.value = info["source"]
        dut.xbar_tx_class.value = info["cls"]
        degraded, pcs_error, crc_error = info["marks"]
        dut.xbar_tx_marks.value = (degraded << 2) | (pcs_error << 1) | crc_error

        # Grant for tx slot t strobed in cycle 4t-1, held until the next strobe
        strobe = phase == SLOT_CYCLES - 1 and rng.random() < self.grant_rate
        if strobe:
            self.grant_value = (int(rng.random() < 0.8), rng.randrange(32), rng.randrange(2))
            valid, port, cls = self.grant_value
            self.grant_of_slot[slot + 1] = (port, cls) if valid else None
        elif phase == SLOT_CYCLES - 1:
            self.grant_of_slot[slot + 1] = None
        valid, port, cls = self.grant_value
        dut.commit_tx_grant.value = (valid << 6) | (port << 1) | cls
        dut.commit_grant_strobe.value = int(strobe)

        # Delivered counts of crossbar slot s in cycles 4s+2 to 4s+5
        if phase == 2:
            self.delivered = (rng.randrange(COUNT_MOD), rng.randrange(COUNT_MOD))
        dut.credit_tx_delivered.value = (self.delivered[1] << 16) | self.delivered[0]

        # Freed counts and fence state, live
        freed = (rng.randrange(COUNT_MOD), rng.randrange(COUNT_MOD))
        fence = rng.randrange(FENCE_STATES)
        dut.credit_tx_freed.value = (freed[1] << 16) | freed[0]
        dut.fence_tx_state.value = fence

        # Model inputs of tx slot t, all sampled in cycle 4t+1
        if phase == LOAD_CYCLE_OF_SLOT:
            source = self.crossbar[slot - 1]
            self.latencies_seen.add(self.latency)
            self.expected[slot] = TxSlot(
                slot=(self.slot_base + slot) % SLOT_MOD,
                loop_latency=self.latency,
                forwarded=source["forwarded"],
                source=source["source"],
                cls=source["cls"],
                marks=source["marks"],
                cell=source["cell"],
                grant=self.grant_of_slot.pop(slot, None),
                fence_state=fence,
                delivered=self.delivered,
                freed=freed,
            )

    def _check(self, cycle):
        dut = self.dut
        valid = int(dut.pcs_tx_valid.value)
        sop = int(dut.pcs_tx_sop.value)
        phase = cycle % SLOT_CYCLES
        assert valid == 1, f"cycle {cycle}: pcs_tx_valid {valid}, want 1 in every cycle out of reset"
        want_sop = int(cycle >= FIRST_SOP_CYCLE and phase == FIRST_SOP_CYCLE)
        assert sop == want_sop, f"cycle {cycle} phase {phase}: pcs_tx_sop {sop}, want {want_sop}"
        if cycle < FIRST_SOP_CYCLE:
            self._check_quiet_word(f"cycle {cycle}, before the first start-of-cell")
            return
        tx_slot, word_index = divmod(cycle - FIRST_SOP_CYCLE, SLOT_CYCLES)
        self.received.setdefault(tx_slot, []).append(dut.pcs_tx_data.value.to_unsigned())
        if word_index == SLOT_CYCLES - 1:
            self._compare(tx_slot, words_to_cell(self.received.pop(tx_slot)))

    def _check_quiet_word(self, where):
        data = self.dut.pcs_tx_data.value
        assert data.is_resolvable and data.to_unsigned() == 0, f"{where}: pcs_tx_data {data}, want zero"
        self.quiet_words_checked += 1

    def _compare(self, tx_slot, got_cell):
        tx = self.expected.pop(tx_slot)
        want_cell = expected_cell(tx)
        assert got_cell == want_cell, describe_mismatch(0, tx, got_cell, want_cell)
        self.cells_checked += 1
        self.data_cells_checked += int(tx.forwarded)
        self.grants_checked += int(tx.grant is not None)


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_PS, timeout_unit="ps")
async def random_traffic(dut):
    """Random data and idle cells, grants with missed strobes, counts, fence states and latencies."""
    bench = LinkTxBench(dut, seed=1)
    bench.slot_base = 0xFFC0
    await bench.start()
    await bench.run(400)
    dut._log.info(f"{bench.cells_checked} cells, {bench.data_cells_checked} data, {bench.grants_checked} grants")
    assert bench.data_cells_checked > 100 and bench.grants_checked > 200, "random traffic too thin"
    assert bench.cells_checked - bench.data_cells_checked > 100, "too few idle cells"


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_PS, timeout_unit="ps")
async def grant_stamp_per_latency(dut):
    """Grant in every slot; the stamp is (t + L) mod 256 for L = 2, 3, 8, 40, 63, 64 across the 16-bit wrap."""
    latencies = (2, 3, 8, 40, 63, 64)
    slots_per_latency = 40
    bench = LinkTxBench(dut, seed=2, grant_rate=1.0)
    bench.slot_base = SLOT_MOD - 100
    bench.latency_schedule = lambda cycle: latencies[min(cycle // (SLOT_CYCLES * slots_per_latency),
                                                         len(latencies) - 1)]
    await bench.start()
    await bench.run(slots_per_latency * len(latencies))
    assert bench.latencies_seen == set(latencies), f"latencies covered {sorted(bench.latencies_seen)}"
    assert bench.grants_checked > 150, f"only {bench.grants_checked} grants checked"


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_PS, timeout_unit="ps")
async def idle_cells_zero_payload(dut):
    """The crossbar carries nonzero words but forwards nothing: every cell is idle with a zero payload."""
    bench = LinkTxBench(dut, seed=3, forward_rate=0.0)
    await bench.start()
    await bench.run(100)
    assert bench.data_cells_checked == 0 and bench.cells_checked >= 99


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_PS, timeout_unit="ps")
async def reset_in_mid_traffic(dut):
    """Reset during a cell: outputs drop at once, and from the first cycle after reset the link sends
    an idle cell at cycle 3 followed by the cells of the new traffic."""
    bench = LinkTxBench(dut, seed=4, forward_rate=1.0)
    await bench.start()
    await bench.run_cycles(50 * SLOT_CYCLES + 2)
    await FallingEdge(dut.clk)
    await bench.reset(cycles=3)
    checked_before = bench.cells_checked
    await bench.run(50)
    assert bench.cells_checked - checked_before >= 49


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_PS, timeout_unit="ps")
async def words_zero_until_first_cell(dut):
    """Reset under data traffic at each phase of a slot, from a random initial state: pcs_tx_valid is low in
    reset and in the lead cycle and high from cycle 0, and pcs_tx_data is zero in reset, in the lead cycle and
    in cycles 0 to 2, so it never shows a word of the cell that the reset cut."""
    bench = LinkTxBench(dut, seed=5, forward_rate=1.0)
    await bench.start()
    for phase in range(SLOT_CYCLES):
        await bench.run_cycles(20 * SLOT_CYCLES + phase)
        await FallingEdge(dut.clk)
        await bench.reset(cycles=2 + phase)
        dut._log.info(f"reset at phase {phase}: {bench.quiet_words_checked} zero words checked so far")
    checked_before = bench.cells_checked
    await bench.run(20)
    assert bench.cells_checked - checked_before >= 19
    assert bench.quiet_words_checked >= 4 * 3 + 14, f"only {bench.quiet_words_checked} zero words checked"
    assert bench.lead_cycles_checked == 5 * LEAD_CYCLES, f"{bench.lead_cycles_checked} lead cycles checked"


def test_link_tx():
    from tb import runner

    here = Path(__file__).resolve().parent
    runner.run(
        name="d2_link_tx",
        toplevel="chx_link_tx",
        filelists=["rtl/common/common.f", "rtl/link_tx/link_tx.f", "rtl/link_tx/link_tx_checkers.f"],
        test_module="test_link_tx",
        module_dir=here,
    )
