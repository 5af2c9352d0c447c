"""Top-level epsilon tests."""

import os

import cocotb
import pytest

from model.params import COMMIT_CYCLES, COMMIT_TX_SLOT_AHEAD
from tb.env import Env
from tb.top_run import BUILDS, run_top

WEIGHT_MAX = 8191
HEAVY_INPUT = 0
HEAVY_OUTPUT = 1
HEAVY_CELLS = 3000
# hi_shift 4 puts every estimate of 512 cells or more at the weight cap
SATURATING_WEIGHT = 4 | 1024 << 16
PLAIN_WEIGHT = 0 | 1024 << 16
PLAIN_SHIFT = 3
CONSTANT_MODE = 1
EPS_SHIFT_SHIFT = 4
EPS_CONST_SHIFT = 16
CONSTANTS = (0, 1, 77, WEIGHT_MAX)
STEP_SLOTS = 14
PLAIN_SLOTS = 80
# A matching traced this long after an apply started with the new epsilon and a Q* from the new weights
SETTLE_CYCLES = 4 * 9 + COMMIT_CYCLES
# The estimate that Q* reflects lies between the card's occupancy now less the grants in flight and its
# occupancy this many slots before the trace, which covers the report, matching and commit delays
ESTIMATE_LAG_SLOTS = 24


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


async def apply_and_trace(env, registers, slots=STEP_SLOTS):
    """Write `registers`, apply, and return the trace records of the next `slots` slots that started
    after the apply had taken effect."""
    for name, value in registers.items():
        await env.apb.write_reg(name, value)
    await env.apb.write_reg("APPLY", 1)
    applied = env.cycle
    await env.wait_slots(slots)
    return [record for record in env.trace if record.cycle >= applied + SETTLE_CYCLES]


@cocotb.test()
async def epsilon_modes(dut):
    """Input 0 holds 3,000 high-class cells for output 1 and every other VOQ is empty, so Q* is the weight
    of that one pair. With hi_shift 4 the pair weighs 8191, and for every eps_shift from 0 to 15 each
    traced matching carries epsilon max(1, 8191 >> eps_shift). With hi_shift 0 and eps_shift 3 the weight
    is the estimate itself, and epsilon follows the card's falling occupancy. In constant mode epsilon is
    max(1, eps_const) for eps_const 0, 1, 77 and 8191."""
    env = await start_env(dut, 6000)
    env.cards[HEAVY_INPUT].add_cells(HEAVY_OUTPUT, 0, HEAVY_CELLS, 0)
    occupancy = {}
    env.slot_hooks.append(lambda slot: occupancy.__setitem__(slot, len(env.cards[HEAVY_INPUT].voq[2 * HEAVY_OUTPUT])))
    await env.bring_up(registers={"WEIGHT": SATURATING_WEIGHT})
    wrong = []

    # Step eps_shift with Q* at the weight cap
    for shift in range(16):
        records = await apply_and_trace(env, {"EPSILON": shift << EPS_SHIFT_SHIFT})
        expected = max(1, WEIGHT_MAX >> shift)
        seen = sorted({record.epsilon for record in records})
        env.log.info(f"slot {env.slot}: eps_shift {shift}: epsilon {seen}, expected {expected}")
        if not records or seen != [expected]:
            wrong.append(f"eps_shift {shift}: epsilon {seen}, expected {expected}")

    # Follow an uncapped Q*
    records = await apply_and_trace(env, {"WEIGHT": PLAIN_WEIGHT, "EPSILON": PLAIN_SHIFT << EPS_SHIFT_SHIFT}, PLAIN_SLOTS)
    for record in records:
        slot = record.cycle // 4
        least = max(1, (occupancy[slot] - env.latency - COMMIT_TX_SLOT_AHEAD) >> PLAIN_SHIFT)
        most = max(1, occupancy[slot - ESTIMATE_LAG_SLOTS] >> PLAIN_SHIFT)
        if not least <= record.epsilon <= most:
            wrong.append(f"tx slot {record.slot}: epsilon {record.epsilon} with {occupancy[slot]} cells queued, expected {least} to {most}")
    env.log.info(f"slot {env.slot}: {len(records)} matchings checked against the falling occupancy")
    if not records:
        wrong.append("no matching traced with hi_shift 0")

    # Step the constant
    for constant in CONSTANTS:
        records = await apply_and_trace(env, {"EPSILON": CONSTANT_MODE | constant << EPS_CONST_SHIFT})
        expected = max(1, constant)
        seen = sorted({record.epsilon for record in records})
        env.log.info(f"slot {env.slot}: eps_const {constant}: epsilon {seen}, expected {expected}")
        if not records or seen != [expected]:
            wrong.append(f"eps_const {constant}: epsilon {seen}, expected {expected}")
    if wrong:
        env.fail(f"slot {env.slot}: {'; '.join(wrong[:12])}")


# Weights equal to the estimates (hi_shift 0, boost_add 0) and epsilon equal to Q* (eps_shift 0)
ESTIMATE_WEIGHT = 0
QSTAR_EPSILON = 0
LARGEST_CELLS = 320
OTHER_CELLS = 100
OTHER_STEP = 8
LARGEST_TRACE_SLOTS = 120
# A VOQ loaded at a round's start is reported within one full report round. Report B of slot s reaches
# epsilon by cycle 4s + 14, a latch within four cycles more, and the matching's trace in slot
# s + 7 + COMMIT_TX_SLOT_AHEAD.
REPORT_ROUND_SLOTS = {8: 16, 32: 32}
REPORT_TO_TRACE_SLOTS = 7 + COMMIT_TX_SLOT_AHEAD


def largest_positions(nports):
    """One (input, output) a round for the largest VOQ, so every row and every column holds it once."""
    return [(round_index, (3 * round_index + 5) % nports) for round_index in range(nports)]


@cocotb.test()
async def epsilon_follows_largest_voq(dut):
    """Q* is the maximum of the whole weight matrix. With weights equal to the estimates and eps_shift 0,
    epsilon is the largest estimate. In each round the largest VOQ (320 cells) sits at a new pair, so over
    the rounds it takes every row and every column once, while every other input holds between 100 and 156
    cells for an output that no other VOQ of the round uses. Every VOQ is then granted in every slot. Each
    epsilon traced from one full report round and nine slots after the load must lie between the largest
    card occupancy less the grants in flight and the largest occupancy of the last 24 slots, and a round
    that saw no matching fails."""
    env = await start_env(dut, 1200 * len(dut.pcs_rx_valid))
    n = env.nports
    largest = {}
    env.slot_hooks.append(
        lambda slot: largest.__setitem__(slot, max(len(queue) for card in env.cards for queue in card.voq))
    )
    await env.bring_up(
        registers={"WEIGHT": ESTIMATE_WEIGHT, "EPSILON": QSTAR_EPSILON << EPS_SHIFT_SHIFT, "AGE_THRESHOLD": 4095}
    )
    wrong = []

    for round_index, (heavy_input, heavy_output) in enumerate(largest_positions(n)):
        # Load the largest VOQ and a permutation of smaller ones around it
        start = env.slot
        env.cards[heavy_input].add_cells(heavy_output, 0, LARGEST_CELLS, start)
        outputs = [output for output in range(n) if output != heavy_output]
        for offset, port in enumerate(port for port in range(n) if port != heavy_input):
            cells = OTHER_CELLS + OTHER_STEP * ((offset + round_index) % (n - 1))
            env.cards[port].add_cells(outputs[(offset + round_index) % len(outputs)], 0, cells, start)

        # Check every traced epsilon from the first that can follow the round's reports
        await env.wait_slots(LARGEST_TRACE_SLOTS)
        first = start + REPORT_ROUND_SLOTS[n] + REPORT_TO_TRACE_SLOTS
        records = [
            record
            for record in env.trace
            if 4 * first <= record.cycle < 4 * (start + LARGEST_TRACE_SLOTS)
        ]
        for record in records:
            slot = record.cycle // 4
            least = max(1, largest[slot] - env.latency - COMMIT_TX_SLOT_AHEAD)
            most = max(1, max(largest[earlier] for earlier in range(slot - ESTIMATE_LAG_SLOTS, slot + 1)))
            if not least <= record.epsilon <= most:
                wrong.append(
                    f"round {round_index} largest VOQ ({heavy_input}, {heavy_output}) tx slot {record.slot}: "
                    f"epsilon {record.epsilon}, expected {least} to {most}"
                )
        env.log.info(
            f"slot {env.slot}: round {round_index}, largest VOQ ({heavy_input}, {heavy_output}), "
            f"{len(records)} matchings checked"
        )
        if not records:
            wrong.append(f"round {round_index}: no matching traced")

        # Empty every VOQ before the next round
        await env.drain()
    await env.check_accounting()
    if wrong:
        env.fail(f"slot {env.slot}: {len(wrong)} epsilons out of band: {'; '.join(wrong[:12])}")


@pytest.mark.parametrize("nports", BUILDS)
def test_top_epsilon(nports):
    run_top(__file__, nports, "epsilon_modes")


@pytest.mark.parametrize("nports", [8, pytest.param(32, marks=pytest.mark.long)])
def test_top_epsilon_largest(nports):
    """Q* taken over the whole weight matrix, with the largest VOQ moved through every row and column."""
    run_top(__file__, nports, "epsilon_follows_largest_voq")
