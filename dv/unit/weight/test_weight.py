"""Unit tests of the weight unit against the weight reference model.

Every test compares the estimates, weights, pair cells and epsilon with the model in every cycle
(weight_bench.py). Each directed test also checks the hand-computed values of its scenario."""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.regression import SimFailure

from model.params import WEIGHT_MAX
from model.weight_model import UPDATE_TO_WEIGHT, epsilon_latency, tree_stages
from weight_bench import SLOT_CYCLES, WeightBench

WATCHDOG_US = 400
SETTLE_CYCLES = 6
# The checker's error ends the simulation, so the case that must fire it runs on its own
FIRING_CASE = "estimate_jump_fires"
CASE_ENV = "CHX_WEIGHT_CASE"
LOWERED_LIMIT = 3
OCC_MAX = 4095


def loader(entries):
    """Stimulus that sends (input, output, class, estimate, boost) entries, one per input per cycle."""
    pending = list(entries)

    def stimulus(bench, cycle):
        used = set()
        for entry in list(pending):
            if entry[0] not in used:
                used.add(entry[0])
                bench.inputs.updates[entry[0]] = entry[1:]
                pending.remove(entry)

    return stimulus


def next_apply_cycle(bench):
    """Cycle of the strobe for an apply requested before the bench's next cycle."""
    boundary = bench.cycle + (-bench.cycle) % SLOT_CYCLES
    return boundary + SLOT_CYCLES - 1


async def started(dut):
    bench = WeightBench(dut)
    await bench.start()
    await bench.run(2)
    return bench


async def settle_and_read(bench, pair, stimulus=None, cycles=SETTLE_CYCLES):
    await bench.run(cycles, stimulus)
    weights, cells, _, _, eps = bench.read_outputs()
    row, output = pair
    index = row * bench.nports + output
    return weights[index], cells[index], eps


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def weights_with_hi_shift(dut):
    """w = min(8191, (q_hi << hi_shift) + q_lo) for hi_shift 0, 1, 4, 9, 12 and 15."""
    bench = await started(dut)
    pair = (1, 2)
    await bench.run(2, loader([(1, 2, 0, 5, 0), (1, 2, 1, 3, 0)]))
    for shift in (0, 1, 4, 9, 12, 15):
        await bench.apply({"hi_shift": shift})
        # A new shift reaches a held high term on the column sweep, up to NPORTS cycles later
        weight, _, _ = await settle_and_read(bench, pair, cycles=bench.nports + SETTLE_CYCLES)
        want = min(WEIGHT_MAX, (5 << shift) + 3)
        assert weight == want, f"pair {pair} hi_shift {shift}: weight {weight} expected {want}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def credit_masking(dut):
    """A class counts only while its output has credit for it."""
    bench = await started(dut)
    pair = (1, 2)
    await bench.run(2, loader([(1, 2, 0, 5, 0), (1, 2, 1, 3, 0)]))
    for credit, want in (([True, True], 13), ([False, True], 3), ([True, False], 10), ([False, False], 0)):
        bench.inputs.credit[2] = credit
        weight, _, _ = await settle_and_read(bench, pair)
        assert weight == want, f"pair {pair} credit (hi, lo) {credit}: weight {weight} expected {want}"
    bench.inputs.credit[2] = [True, True]
    bench.inputs.credit[3] = [False, False]
    weight, _, _ = await settle_and_read(bench, pair)
    assert weight == 13, f"pair {pair}: credit of output 3 changed its weight to {weight}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def boost_with_and_without_credit(dut):
    """boost_add counts only for a boosted class that has credit and a nonzero estimate."""
    bench = await started(dut)
    pair = (0, 1)
    await bench.run(2, loader([(0, 1, 0, 2, 1), (0, 1, 1, 4, 0)]))
    cases = (
        ([True, True], 1032),
        ([False, True], 4),
        ([True, False], 1028),
    )
    for credit, want in cases:
        bench.inputs.credit[1] = credit
        weight, _, _ = await settle_and_read(bench, pair)
        assert weight == want, f"pair {pair} credit (hi, lo) {credit} boost on hi: weight {weight} expected {want}"
    bench.inputs.credit[1] = [True, True]
    weight, _, _ = await settle_and_read(bench, pair, loader([(0, 1, 0, 2, 0), (0, 1, 1, 0, 1)]))
    assert weight == 4, f"pair {pair} boost on an empty class: weight {weight} expected 4"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def saturation_at_8191(dut):
    """Shifted high class, the sum and the boost each saturate at 8191."""
    bench = await started(dut)
    pair = (2, 0)
    cases = (
        (1, 1024, [(2, 0, 0, 4095, 0), (2, 0, 1, 0, 0)], 8190),
        (2, 1024, [(2, 0, 0, 4095, 0), (2, 0, 1, 0, 0)], 8191),
        (1, 1024, [(2, 0, 0, 4095, 0), (2, 0, 1, 1, 0)], 8191),
        (15, 1024, [(2, 0, 0, 1, 0), (2, 0, 1, 0, 0)], 8191),
        (1, 1024, [(2, 0, 0, 3500, 0), (2, 0, 1, 1000, 1)], 8191),
        (1, 8191, [(2, 0, 0, 0, 0), (2, 0, 1, 1, 1)], 8191),
        (1, 191, [(2, 0, 0, 4000, 0), (2, 0, 1, 0, 0)], 8000),
        (1, 191, [(2, 0, 0, 4000, 1), (2, 0, 1, 0, 0)], 8191),
    )
    for shift, boost_add, entries, want in cases:
        await bench.apply({"hi_shift": shift, "boost_add": boost_add})
        await bench.run(2)
        weight, _, _ = await settle_and_read(bench, pair, loader(entries))
        assert weight == want, f"pair {pair} shift {shift} boost_add {boost_add} {entries}: weight {weight} != {want}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def unscheduled_rows_and_columns(dut):
    """Rows and columns of unscheduled ports weigh zero; pair cells are not masked."""
    bench = await started(dut)
    n = bench.nports
    entries = [(row, output, cls, 1 + (row + output + cls) % 5, 0) for row in range(n) for output in range(n)
               for cls in range(2)]
    await bench.run(2 * n + SETTLE_CYCLES, loader(entries))
    bench.inputs.scheduled[3] = False
    await bench.run(SETTLE_CYCLES)
    weights, cells, _, _, _ = bench.read_outputs()
    for index, weight in enumerate(weights):
        row, output = divmod(index, n)
        if 3 in (row, output):
            assert weight == 0, f"pair {row},{output} of unscheduled port 3 weighs {weight}"
            assert cells[index] == 3, f"pair {row},{output}: pair cells {cells[index]} expected 3 (not masked)"
        else:
            assert weight > 0, f"pair {row},{output} of scheduled ports weighs zero"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pair_cells(dut):
    """Pair cells are min(3, sum of counted estimates)."""
    bench = await started(dut)
    pair = (3, 4)
    cases = (
        ([True, True], [(3, 4, 0, 1, 0), (3, 4, 1, 1, 0)], 2),
        ([True, True], [(3, 4, 0, 2, 0), (3, 4, 1, 2, 0)], 3),
        ([True, True], [(3, 4, 0, 4095, 0), (3, 4, 1, 0, 0)], 3),
        ([True, False], [(3, 4, 0, 1, 0), (3, 4, 1, 5, 0)], 1),
        ([False, False], [(3, 4, 0, 1, 0), (3, 4, 1, 5, 0)], 0),
        ([True, True], [(3, 4, 0, 0, 0), (3, 4, 1, 0, 0)], 0),
    )
    for credit, entries, want in cases:
        bench.inputs.credit[4] = credit
        _, cells, _ = await settle_and_read(bench, pair, loader(entries))
        assert cells == want, f"pair {pair} credit {credit} {entries}: pair cells {cells} expected {want}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def epsilon_modes_and_latency(dut):
    """Epsilon is max(1, Q* >> eps_shift) or max(1, eps_const); Q* arrives after the stated latency."""
    bench = await started(dut)
    n = bench.nports
    await bench.run(16)
    _, _, _, _, eps = bench.read_outputs()
    assert eps == 1, f"epsilon {eps} with an all-zero matrix, expected 1"

    # Apply a shift at which the update shows in epsilon
    await bench.apply({"eps_shift": 3})
    await bench.run(2)

    # Update at cycle k: weight in k+2, epsilon in k+2+tree_stages+1
    update_cycle = bench.cycle
    seen = {}

    def observe(bench, cycle):
        if cycle == update_cycle:
            bench.inputs.updates[n - 1] = (n - 2, 0, 100, 0)
        weights, _, _, _, eps = bench.read_outputs()
        seen.setdefault(("weight", weights[(n - 1) * n + n - 2]), cycle)
        seen.setdefault(("epsilon", eps), cycle)

    await bench.run(16, observe)
    weight_cycle = seen[("weight", 200)] - update_cycle
    epsilon_cycle = seen[("epsilon", 25)] - update_cycle
    dut._log.info(f"NPORTS={n}: update to weight {weight_cycle} cycles, to epsilon {epsilon_cycle} cycles "
                  f"({tree_stages(n)} tree stages)")
    assert weight_cycle == UPDATE_TO_WEIGHT, f"update to weight took {weight_cycle} cycles, expected {UPDATE_TO_WEIGHT}"
    assert epsilon_cycle == UPDATE_TO_WEIGHT + epsilon_latency(n), f"update to epsilon took {epsilon_cycle} cycles"

    checks = (
        ({"eps_shift": 0}, 200),
        ({"eps_shift": 8}, 1),
        ({"eps_shift": 7}, 1),
        ({"eps_shift": 6}, 3),
        ({"eps_constant_mode": 1, "eps_const": 0}, 1),
        ({"eps_constant_mode": 1, "eps_const": 77}, 77),
        ({"eps_constant_mode": 1, "eps_const": 8191}, 8191),
        ({"eps_constant_mode": 0, "eps_shift": 3}, 25),
    )
    for fields, want in checks:
        await bench.apply(fields)
        await bench.run(2)
        _, _, _, _, eps = bench.read_outputs()
        assert eps == want, f"epsilon {eps} with {fields} and Q* 200, expected {want}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def apply_loads_at_the_strobe(dut):
    """The row copies hold their values while a new set is staged and use the staged hi_shift and
    boost_add from the first cycle after the cfg_apply cycle a: the weight of a boosted pair changes
    in cycle a + 2, and a high-class update in cycle a + 1 is shifted by the new hi_shift."""
    bench = await started(dut)
    n = bench.nports
    boosted, early, late = (1, 2), (3, 4 % n), (2, 3)
    # Boosted pair: high 5 with boost, low 3, so 5 << 1 + 3 + 1024 with the reset values
    await bench.run(2, loader([(1, 2, 0, 5, 1), (1, 2, 1, 3, 0)]))
    await bench.run(n + SETTLE_CYCLES)
    apply_cycle = next_apply_cycle(bench)
    bench.request_apply({"hi_shift": 4, "boost_add": 100})
    weights_at = {}

    def observe(bench, cycle):
        if cycle == apply_cycle:
            bench.inputs.updates[early[0]] = (early[1], 0, 6, 0)
        if cycle == apply_cycle + 1:
            bench.inputs.updates[late[0]] = (late[1], 0, 6, 0)
        weights_at[cycle], _, _, _, _ = bench.read_outputs()

    await bench.run(apply_cycle + 4 - bench.cycle, observe)
    assert bench.apply_cycles[-1] == apply_cycle, (
        f"cfg_apply in cycle {bench.apply_cycles[-1]}, expected {apply_cycle}")

    def weight(cycle, pair):
        return weights_at[cycle][pair[0] * n + pair[1]]

    for cycle in range(apply_cycle - SLOT_CYCLES + 1, apply_cycle + 2):
        assert weight(cycle, boosted) == 1037, (
            f"cycle {cycle} (strobe in {apply_cycle}): boosted pair weighs {weight(cycle, boosted)}, "
            f"expected 1037 from the copies before the load")
    assert weight(apply_cycle + 2, boosted) == 113, (
        f"cycle {apply_cycle + 2}: boosted pair weighs {weight(apply_cycle + 2, boosted)}, expected 113 "
        f"with the new boost_add")
    assert weight(apply_cycle + 2, early) == 6 << 1, (
        f"update in the strobe cycle: weight {weight(apply_cycle + 2, early)}, expected {6 << 1}")
    assert weight(apply_cycle + 3, late) == 6 << 4, (
        f"update in the cycle after the strobe: weight {weight(apply_cycle + 3, late)}, expected {6 << 4}")
    dut._log.info(f"NPORTS={n}: staged hi_shift and boost_add used from cycle {apply_cycle + 1}, "
                  f"the first after the strobe in cycle {apply_cycle}")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def hi_shift_sweep_timing(dut):
    """A new hi_shift loaded by the strobe in cycle a reaches pair (i, o) in cycle t + 2, where t is the
    first cycle after a with (t + i) mod NPORTS = o; an update of a pair in between uses the new shift at
    once."""
    bench = await started(dut)
    n = bench.nports
    entries = [(row, output, 0, 1 + (row + output) % 3, 0) for row in range(n) for output in range(n)]
    await bench.run(n + SETTLE_CYCLES, loader(entries))
    await bench.run(n + SETTLE_CYCLES)
    updated = (1, 2 % n)
    change_cycle = next_apply_cycle(bench)
    bench.request_apply({"hi_shift": 4})
    seen = {}

    def observe(bench, cycle):
        if cycle == change_cycle + 2:
            bench.inputs.updates[updated[0]] = (updated[1], 0, 7, 0)
        weights, _, _, _, _ = bench.read_outputs()
        for index, weight in enumerate(weights):
            row, output = divmod(index, n)
            if (row, output) != updated and weight == (1 + (row + output) % 3) << 4:
                seen.setdefault((row, output), cycle)
            if (row, output) == updated and weight == 7 << 4:
                seen.setdefault((row, output), cycle)

    await bench.run(change_cycle - bench.cycle + 2 * n + SETTLE_CYCLES, observe)
    assert bench.apply_cycles[-1] == change_cycle, (
        f"cfg_apply in cycle {bench.apply_cycles[-1]}, expected {change_cycle}")
    for row in range(n):
        for output in range(n):
            if (row, output) == updated:
                want = change_cycle + 2 + 2
            else:
                sweep = change_cycle + 1
                while (sweep + row) % n != output:
                    sweep += 1
                want = sweep + 2
            got = seen.get((row, output))
            assert got == want, f"pair {row},{output}: new shift seen in cycle {got}, expected {want}"
    dut._log.info(f"NPORTS={n}: new hi_shift reached every pair on the column sweep, at most {n + 2} cycles")



@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def unchanged_update_takes_new_hi_shift(dut):
    """A high-class update that repeats a pair's estimate recomputes its high term with the new
    hi_shift at once, and a low-class update leaves the high term to the sweep."""
    bench = await started(dut)
    n = bench.nports
    entries = [(row, output, 0, 1 + (row + output) % 3, 0) for row in range(n) for output in range(n)]
    await bench.run(n + SETTLE_CYCLES, loader(entries))
    await bench.run(n + SETTLE_CYCLES)
    change_cycle = next_apply_cycle(bench)
    bench.request_apply({"hi_shift": 4})

    # Take the pairs that the sweep reaches last after the strobe
    repeated = (0, change_cycle % n)
    low_only = (1, (change_cycle + 1) % n)
    update_cycle = change_cycle + 2
    sweep_cycle = change_cycle + n
    seen = {}

    def high(pair):
        return 1 + (pair[0] + pair[1]) % 3

    def observe(bench, cycle):
        if cycle == update_cycle:
            bench.inputs.updates[repeated[0]] = (repeated[1], 0, high(repeated), 0)
            bench.inputs.updates[low_only[0]] = (low_only[1], 1, 0, 0)
        weights, _, _, _, _ = bench.read_outputs()
        for pair in (repeated, low_only):
            weight = weights[pair[0] * n + pair[1]]
            if weight == high(pair) << 4:
                seen.setdefault(pair, cycle)
            else:
                assert weight == high(pair) << 1, (
                    f"cycle {cycle}: pair {pair} weighs {weight}, expected {high(pair) << 1} or "
                    f"{high(pair) << 4}")

    await bench.run(sweep_cycle + SETTLE_CYCLES - bench.cycle, observe)
    assert bench.apply_cycles[-1] == change_cycle, (
        f"cfg_apply in cycle {bench.apply_cycles[-1]}, expected {change_cycle}")
    assert seen.get(repeated) == update_cycle + 2, (
        f"pair {repeated}: new shift seen in cycle {seen.get(repeated)}, expected {update_cycle + 2} "
        f"from the update that repeats its estimate")
    assert seen.get(low_only) == sweep_cycle + 2, (
        f"pair {low_only}: new shift seen in cycle {seen.get(low_only)}, expected {sweep_cycle + 2} "
        f"from the sweep, not from the low-class update")
    dut._log.info(f"NPORTS={n}: repeated estimate took the new shift in cycle {update_cycle + 2}, "
                  f"low-class update waited for the sweep until cycle {sweep_cycle + 2}")


def scheduled_updates(plan):
    """Stimulus that sends {cycle: [(input, output, class, estimate, boost), ...]} in the cycles named."""

    def stimulus(bench, cycle):
        for entry in plan.get(cycle, ()):
            bench.inputs.updates[entry[0]] = entry[1:]

    return stimulus


async def lower_limit_over_held_estimates(bench, held, plan):
    """Load the held estimates under the reset limit, then lower VOQ_LIMIT to LOWERED_LIMIT and send the
    updates of `plan`, keyed by the cycle offset from the cfg_apply cycle a. The new limit is live from
    cycle a + 1, and an update that reaches the unit in cycle x was applied by the tracker in x - 2."""
    await bench.run(2, loader(held))
    await bench.run(SETTLE_CYCLES)
    apply_cycle = next_apply_cycle(bench)
    bench.request_apply({"voq_limit": LOWERED_LIMIT})
    timed = {apply_cycle + offset: entries for offset, entries in plan.items()}
    await bench.run(apply_cycle + max(plan) + SETTLE_CYCLES - bench.cycle, scheduled_updates(timed))
    assert bench.apply_cycles[-1] == apply_cycle, (
        f"cfg_apply in cycle {bench.apply_cycles[-1]}, expected {apply_cycle}")
    assert bench.inputs.cfg["voq_limit"] == LOWERED_LIMIT, f"VOQ limit {bench.inputs.cfg['voq_limit']} not live"
    return apply_cycle


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lowered_limit_keeps_held_estimates(dut):
    """VOQ_LIMIT falls to 3 below held estimates. Updates applied under the old limit may still jump in the
    first two cycles in which the new limit is live, and after that the held estimates step by one above
    the limit, fall to zero or come back within it, and the checker stays quiet."""
    bench = await started(dut)
    held = [(4, 0, 1, 50, 0), (5, 1, 0, 50, 0), (6, 2, 1, 40, 0)]
    plan = {
        0: [(4, 0, 1, 55, 0)],
        1: [(4, 0, 1, 60, 0)],
        2: [(5, 1, 0, 4000, 0)],
        3: [(4, 0, 1, 61, 0), (5, 1, 0, 4001, 1)],
        4: [(4, 0, 1, 61, 0), (6, 2, 1, 41, 0)],
        5: [(4, 0, 1, LOWERED_LIMIT, 0), (6, 2, 1, 0, 0)],
        6: [(4, 0, 1, LOWERED_LIMIT + 1, 0), (6, 2, 1, 1, 0)],
        7: [(4, 0, 1, 2, 0), (6, 2, 1, 2, 0), (5, 1, 0, 4000, 0)],
        8: [(6, 2, 1, LOWERED_LIMIT, 0)],
    }
    await lower_limit_over_held_estimates(bench, held, plan)
    _, _, estimates, _, _ = bench.read_outputs()
    n = bench.nports
    for (row, output, cls), want in (((4, 0, 1), 2), ((5, 1, 0), 4000), ((6, 2, 1), LOWERED_LIMIT)):
        got = estimates[(row * n + output) * 2 + cls]
        assert got == want, f"input {row} output {output} class {cls}: estimate {got} expected {want}"
    dut._log.info(f"NPORTS={n}: {sum(len(entries) for entries in plan.values())} updates across a lowered "
                  f"VOQ limit of {LOWERED_LIMIT} passed the checker")


@cocotb.test(skip=os.environ.get(CASE_ENV) != FIRING_CASE, expect_error=SimFailure,
             timeout_time=WATCHDOG_US, timeout_unit="us")
async def estimate_jump_fires(dut):
    """With VOQ_LIMIT lowered to 3 over a held estimate of 50, an update of 52 applied in the first cycle
    of the new limit is two above the held estimate and above the limit, so the checker must end the run."""
    bench = await started(dut)
    dut._log.info("estimate_jump_fires: expecting the weight checker to stop the run on estimate 52")
    await lower_limit_over_held_estimates(bench, [(4, 0, 1, 50, 0)], {1: [(4, 0, 1, 50, 0)], 3: [(4, 0, 1, 52, 0)]})


def random_stimulus(rng, busy=True):
    def stimulus(bench, cycle):
        n = bench.nports
        inputs = bench.inputs
        for row in range(n):
            if busy and rng.random() < 0.7:
                estimate = rng.choice([0, rng.randrange(1, 4), rng.randrange(4096), rng.randrange(4096)])
                inputs.updates[row] = (rng.randrange(n), rng.randrange(2), estimate, rng.random() < 0.3)
        for output in range(n):
            for cls in range(2):
                if rng.random() < 0.05:
                    inputs.credit[output][cls] = not inputs.credit[output][cls]
        if rng.random() < 0.02:
            port = rng.randrange(n)
            inputs.scheduled[port] = not inputs.scheduled[port]
        if rng.random() < 0.03:
            bench.request_apply({
                "hi_shift": rng.randrange(16),
                "boost_add": rng.choice([0, 1024, rng.randrange(8192)]),
                "eps_constant_mode": int(rng.random() < 0.3),
                "eps_shift": rng.randrange(16),
                "eps_const": rng.choice([0, 1, rng.randrange(8192)]),
            })

    return stimulus


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def random_updates_credit_mask_and_cfg(dut):
    """Random updates, credit, scheduled mask and configuration, checked every cycle."""
    bench = await started(dut)
    bench.log_every = 1000
    cycles = 3000 if bench.nports <= 8 else 300
    await bench.run(cycles, random_stimulus(random.Random(21)))
    assert bench.checked_cycles >= cycles, f"only {bench.checked_cycles} cycles checked"
    assert len(bench.apply_cycles) >= 3, f"only {len(bench.apply_cycles)} configuration applies"
    dut._log.info(f"{len(bench.apply_cycles)} configuration applies checked")


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def reset_in_mid_traffic(dut):
    """A reset in mid-traffic clears estimates, weights and pair cells and sets epsilon to 1."""
    bench = await started(dut)
    rng = random.Random(4)
    cycles = 200 if bench.nports <= 8 else 60
    await bench.run(cycles, random_stimulus(rng))
    await bench.reset(cycles=3)
    # Updates from the first cycle out of reset on
    await bench.run(cycles, random_stimulus(rng))
    assert bench.checked_cycles >= 2 * cycles, f"only {bench.checked_cycles} cycles checked"


def limit_rule_stimulus(rng):
    """Random updates at the edges of what the tracker may send while VOQ_LIMIT moves: a report at or
    below the limit live in its apply cycle, two cycles before the update, or another event one above,
    equal to or below the VOQ's last estimate."""

    def stimulus(bench, cycle):
        n = bench.nports
        if cycle - 2 not in bench._history:
            return
        applied_limit = bench._history[cycle - 2].cfg["voq_limit"]
        for row in range(n):
            if rng.random() < 0.7:
                output, cls = rng.randrange(n), rng.randrange(2)
                last = bench.model.estimate[bench.model.index(row, output, cls)]
                estimate = rng.choice([
                    applied_limit,
                    rng.randrange(applied_limit + 1),
                    min(OCC_MAX, last + 1),
                    last,
                    rng.randrange(last + 1),
                    0,
                ])
                bench.inputs.updates[row] = (output, cls, estimate, rng.random() < 0.3)
        if rng.random() < 0.05:
            bench.request_apply({"voq_limit": rng.choice([0, 1, LOWERED_LIMIT, 100, OCC_MAX, rng.randrange(4096)])})

    return stimulus


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def random_updates_across_limit_changes(dut):
    """Updates at the edges of the estimate rule while VOQ_LIMIT rises and falls at random."""
    bench = await started(dut)
    bench.log_every = 1000
    cycles = 2000 if bench.nports <= 8 else 300
    applies = len(bench.apply_cycles)
    await bench.run(cycles, limit_rule_stimulus(random.Random(31)))
    assert bench.checked_cycles >= cycles, f"only {bench.checked_cycles} cycles checked"
    assert len(bench.apply_cycles) - applies >= 3, f"only {len(bench.apply_cycles) - applies} limit changes"
    dut._log.info(f"{len(bench.apply_cycles) - applies} VOQ limit applies with updates at the rule's edges")


def run_weight(nports, name=None, testcase=None, extra_env=None):
    from tb import runner
    env = {"CHX_NPORTS": str(nports)}
    env.update(extra_env or {})
    return runner.run(
        name=name or f"weight_{nports}p",
        toplevel="chx_weight",
        filelists=["rtl/common/common.f", "rtl/weight/weight.f", "rtl/weight/weight_checkers.f"],
        test_module="test_weight",
        module_dir=Path(__file__).resolve().parent,
        testcase=testcase,
        parameters={"NPORTS": nports},
        extra_env=env,
        build_name=f"weight_{nports}p",
    )


def test_weight():
    for nports in (8, 32):
        run_weight(nports)


def test_weight_estimate_check_fires(capfd):
    """The estimate check must stop the run on the one update that breaks it, with its values. The stop
    ends the simulator with an error, and the cocotb case passes only if the stop came before it ended."""
    from cocotb_tools.runner import get_results
    from tb.runner import BUILD
    want = "weight: input 4 output 0 class 1 estimate 52 above limit 3, previous 50"
    for nports in (8, 32):
        name = f"weight_{nports}p_{FIRING_CASE}"
        with pytest.raises(RuntimeError, match="return code"):
            run_weight(nports, name=name, testcase=FIRING_CASE, extra_env={CASE_ENV: FIRING_CASE})
        # Echo the run on stderr, which pytest shows on a failure and readouterr().out does not read back
        output = capfd.readouterr().out
        sys.stderr.write(output)
        assert want in output, f"NPORTS={nports}: the weight checker did not report '{want}'"
        assert output.count("Assertion failed") == 1, f"NPORTS={nports}: other assertions failed too"
        results = BUILD / name / f"test_weight_{FIRING_CASE}_results.xml"
        total, failed = get_results(results)
        assert (total, failed) == (1, 0), f"NPORTS={nports}: {failed} of {total} cocotb cases failed"
