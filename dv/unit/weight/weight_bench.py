"""Cycle driver and checker for the weight unit.

Every cycle the bench drives the estimate updates, credit, scheduled mask and configuration that a
stimulus function returns, and compares every output with the weight reference model at the unit's latencies.
A configuration change goes through the register block's apply sequence: the requested set is staged at
the next slot boundary, cfg_apply is asserted in the last cycle of that slot, and the live set loads the
staged one at the end of that cycle."""

import os

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from model.weight_model import MASK_LATENCY, WEIGHT_LATENCY, WeightRegisters, epsilon_latency, epsilon_of_peak
from tb.packing import CFG_RESET, pack_cfg
from tb.packing import unpack_array as unpack

CLOCK_PS = 2084  # nearest even period to 480 MHz; the clock needs equal halves
WEIGHT_W = 13
OCC_W = 12
UPDATE_W = 20
PAIR_CELLS_W = 2
SLOT_CYCLES = 4
HELD_FIELDS = ("hi_shift", "boost_add")

def nports_from_env():
    return int(os.environ.get("CHX_NPORTS", "8"))


class Inputs:
    """Inputs of one cycle."""

    def __init__(self, nports, cfg):
        self.updates = {}
        self.credit = [[True, True] for _ in range(nports)]
        self.scheduled = [True] * nports
        self.cfg = dict(cfg)
        self.staged = dict(cfg)
        self.apply = False
        # Row copies the unit holds in this cycle, loaded from the staged set by the last strobe
        self.held = {name: cfg[name] for name in HELD_FIELDS}

    def copy(self):
        other = Inputs(len(self.scheduled), self.cfg)
        other.credit = [list(pair) for pair in self.credit]
        other.scheduled = list(self.scheduled)
        other.staged = dict(self.staged)
        other.apply = self.apply
        other.held = dict(self.held)
        return other


class WeightBench:
    """Drives chx_weight and checks it cycle by cycle against WeightRegisters."""

    def __init__(self, dut, log_every=0):
        self.dut = dut
        self.nports = nports_from_env()
        self.model = WeightRegisters(self.nports)
        self.log_every = log_every
        self.inputs = Inputs(self.nports, CFG_RESET)
        self.cycle = 0
        self.checked_cycles = 0
        self._history = {}
        self._states = {}
        self._weights = {}
        self._release = False
        self._requested = None
        self._staged_waiting = False
        self.apply_cycles = []

    async def start(self, reset_cycles=5):
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        self.dut.rst_n.value = 0
        self._drive(Inputs(self.nports, CFG_RESET))
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.clk)
        self._restart()

    async def reset(self, cycles=3):
        """Assert reset in mid-traffic and check the outputs it forces."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        # Return the live and staged sets to their reset values, as the register block does in the same reset
        self._reset_cfg()
        self._drive(self.inputs)
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self._check_reset_values("in reset")
        self._restart()

    def _reset_cfg(self):
        self.inputs.cfg = dict(CFG_RESET)
        self.inputs.staged = dict(CFG_RESET)
        self.inputs.apply = False
        self.inputs.held = {name: CFG_RESET[name] for name in HELD_FIELDS}
        self._requested = None
        self._staged_waiting = False

    def request_apply(self, fields):
        """Write fields into the shadow set and request an apply, as an APB write of APPLY would."""
        shadow = dict(self._requested if self._requested is not None else self.inputs.staged)
        shadow.update(fields)
        self._requested = shadow

    async def apply(self, fields, stimulus=None):
        """Apply fields through the staging sequence; return the cycle in which cfg_apply is asserted."""
        self.request_apply(fields)
        count = len(self.apply_cycles)
        while len(self.apply_cycles) == count:
            await self.run(1, stimulus)
        return self.apply_cycles[-1]

    def _csr_step(self, cycle):
        """Step the staging sequence of the register block for `cycle`."""
        inputs = self.inputs
        # The live set and the row copies load the staged set at the end of the strobe cycle
        if inputs.apply:
            inputs.cfg = dict(inputs.staged)
            inputs.held = {name: inputs.staged[name] for name in HELD_FIELDS}
        inputs.apply = False
        if cycle % SLOT_CYCLES == 0 and self._requested is not None:
            inputs.staged = self._requested
            self._requested = None
            self._staged_waiting = True
        elif cycle % SLOT_CYCLES == SLOT_CYCLES - 1 and self._staged_waiting:
            inputs.apply = True
            self._staged_waiting = False
            self.apply_cycles.append(cycle)

    def _restart(self):
        self.cycle = 0
        self.model.reset()
        self._history = {}
        self._states = {}
        self._weights = {}
        self._release = True

    async def run(self, cycles, stimulus=None):
        """Run `cycles` cycles; stimulus(bench, cycle) edits bench.inputs (persistent) and sets updates."""
        # Watchdog: the loop is bounded by the cycle count; a stalled simulator trips the test timeout.
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            if self._release:
                self.dut.rst_n.value = 1
                self._release = False
            cycle = self.cycle
            self.inputs.updates = {}
            if stimulus:
                stimulus(self, cycle)
            self._check(cycle)
            self._csr_step(cycle)
            self._drive(self.inputs)
            self._history[cycle] = self.inputs.copy()
            self._states[cycle] = self.model.snapshot()
            self.model.apply(self.inputs.updates, self.inputs.held["hi_shift"], cycle)
            for old in [key for key in self._history if key < cycle - 16]:
                del self._history[old]
                del self._states[old]
                self._weights.pop(old, None)
            if self.log_every and cycle and cycle % self.log_every == 0:
                self.dut._log.info(f"cycle {cycle}: {self.checked_cycles} cycles checked")
            self.cycle += 1

    def _drive(self, inputs):
        dut = self.dut
        updates = 0
        for row, (output, cls, estimate, boost) in inputs.updates.items():
            value = (1 << 19) | (output << 14) | (cls << 13) | (estimate << 1) | int(boost)
            updates |= value << (row * UPDATE_W)
        dut.track_weight_update.value = updates
        credit = 0
        for output, pair in enumerate(inputs.credit):
            credit |= (int(pair[0]) | (int(pair[1]) << 1)) << (2 * output)
        dut.credit_available.value = credit
        dut.fence_scheduled.value = sum(int(bit) << port for port, bit in enumerate(inputs.scheduled))
        dut.cfg.value = pack_cfg(inputs.cfg)
        dut.cfg_staged.value = pack_cfg(inputs.staged)
        dut.cfg_apply.value = int(inputs.apply)

    def read_outputs(self):
        dut = self.dut
        n = self.nports
        weights = unpack(dut.weight_matrix.value.to_unsigned(), n * n, WEIGHT_W)
        cells = unpack(dut.weight_pair_cells.value.to_unsigned(), n * n, PAIR_CELLS_W)
        estimates = unpack(dut.weight_estimate.value.to_unsigned(), n * n * 2, OCC_W)
        boosts = unpack(dut.weight_boost.value.to_unsigned(), n * n * 2, 1)
        return weights, cells, estimates, boosts, dut.weight_epsilon.value.to_unsigned()

    def _check_reset_values(self, where):
        weights, cells, estimates, boosts, eps = self.read_outputs()
        assert not any(weights) and not any(cells), f"{where}: weights or pair cells not zero"
        assert not any(estimates) and not any(boosts), f"{where}: estimates or boosts not zero"
        assert eps == 1, f"{where}: epsilon {eps}, expected 1"

    def expected_weights(self, cycle):
        """Weight matrix and pair cells expected in `cycle`, or None before the pipeline holds known values."""
        source = cycle - WEIGHT_LATENCY
        mask = cycle - MASK_LATENCY
        if source not in self._history:
            return None
        inputs = self._history[source]
        masked = self._history[mask]
        boost_add = inputs.held["boost_add"]
        weights = WeightRegisters.matrix(self._states[source], inputs.credit, boost_add, masked.scheduled)
        return weights, WeightRegisters.cells(self._states[source], inputs.credit)

    def _check(self, cycle):
        n = self.nports
        weights, cells, estimates, boosts, eps = self.read_outputs()
        if cycle == 0:
            self._check_reset_values("cycle 0 after reset")
            self._weights[cycle] = [0] * (n * n)
            return

        want_estimates, want_boosts, _ = self.model.snapshot()
        if estimates != want_estimates or boosts != want_boosts:
            for index in range(n * n * 2):
                pair, cls = divmod(index, 2)
                row, output = divmod(pair, n)
                got = (estimates[index], boosts[index])
                want = (want_estimates[index], want_boosts[index])
                assert got == want, (f"cycle {cycle} input {row} output {output} class {cls}: "
                                     f"estimate, boost {got} expected {want}")

        expected = self.expected_weights(cycle)
        if expected is not None:
            want_weights, want_cells = expected
            if weights != want_weights or cells != want_cells:
                for index in range(n * n):
                    row, output = divmod(index, n)
                    assert weights[index] == want_weights[index], (
                        f"cycle {cycle} pair {row},{output}: weight {weights[index]} expected {want_weights[index]}")
                    assert cells[index] == want_cells[index], (
                        f"cycle {cycle} pair {row},{output}: pair cells {cells[index]} expected {want_cells[index]}")
            self._weights[cycle] = want_weights

        source = cycle - epsilon_latency(n)
        if source in self._weights and cycle - 1 in self._history:
            cfg = self._history[cycle - 1].cfg
            want_eps = epsilon_of_peak(max(self._weights[source]), cfg["eps_constant_mode"], cfg["eps_shift"],
                                       cfg["eps_const"])
            assert eps == want_eps, (f"cycle {cycle}: epsilon {eps} expected {want_eps} "
                                     f"(Q* {max(self._weights[source])} from cycle {source})")
        self.checked_cycles += 1
