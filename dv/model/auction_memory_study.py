"""Carried prices on the auction unit's dominant_row case.

Run from the repository root: python3 dv/model/auction_memory_study.py
"""

import functools
import random
import statistics
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import auction_model  # noqa: E402
from model.params import NCONTEXTS, NITER, WEIGHT_MAX  # noqa: E402

SLOT_CYCLES = 4
FRAME_CYCLES = SLOT_CYCLES * NCONTEXTS
MATCHING_CYCLES = NITER * SLOT_CYCLES
EPOCH_CYCLES = 8 * SLOT_CYCLES
UNIT_SEED = 3
UNIT_SLOTS = {32: 60, 8: 300}
LIGHT_MAX = 20
NEEDED_CAP = 4096


def dominant_row_stimulus(nports, seed=UNIT_SEED):
    """Return cycle -> (weights, epsilon) as the auction unit bench draws them for dominant_row.

    The light rows are drawn from the bench's generator in every cycle and the dominant row, its weights
    and epsilon from a generator seeded by the 8-slot epoch. The bench draws cycle 0 twice, once in reset."""
    bench = random.Random(seed)

    def stimulus(cycle):
        epoch = random.Random(cycle // EPOCH_CYCLES)
        row = epoch.randrange(nports)
        weights = [[bench.randint(0, LIGHT_MAX) for _ in range(nports)] for _ in range(nports)]
        weights[row] = [epoch.randint(4000, WEIGHT_MAX) for _ in range(nports)]
        return weights, epoch.choice([1, 8, 64])

    stimulus(0)
    return stimulus


def context_starting(cycle):
    """Return the context that starts a matching in `cycle`, or None."""
    for context in range(NCONTEXTS):
        first = FRAME_CYCLES if context == 0 else context * (SLOT_CYCLES + 1)
        if cycle >= first and (cycle - first) % FRAME_CYCLES == 0:
            return context
    return None


TIE_RULES = {
    "staggered": auction_model.run_iteration,
    "shared pointer": functools.partial(auction_model.run_iteration, tie_start=lambda pointer, i: pointer),
    "fixed": functools.partial(auction_model.run_iteration, tie_start=lambda pointer, i: 0),
}


def matching(snapshot, epsilon, prices, pointer, nports, iterations=NITER, iterate=auction_model.run_iteration):
    """Run one matching of every port.

    Returns the iterations run until every input held an output (None if it never did), the assignment,
    the prices and the saturations."""
    sched = set(range(nports))
    prices = list(prices)
    owner = [None] * nports
    assigned = [None] * nports
    minimum = min(prices)
    seated = None
    saturated = 0
    for iteration in range(iterations):
        saturated += iterate(snapshot, epsilon, sched, prices, owner, assigned, pointer, nports)
        if iteration == 0:
            prices = [max(0, p - minimum) for p in prices]
        if seated is None and all(a is not None for a in assigned):
            seated = iteration + 1
    return seated, assigned, prices, saturated


def run_case(nports, slots, carry=True, iterations=NITER, tie="staggered", needed=False):
    """Replay dominant_row through the model's contexts for `slots` slots.

    Returns the matchings started and delivered in the run, the converged ones, the largest price, the
    saturations, the matchings that leave unowned an output priced above the reach of every light row
    (more than LIGHT_MAX + epsilon over the cheapest output at the start), and with needed=True the
    iterations each matching takes to seat every input from its start."""
    stimulus = dominant_row_stimulus(nports)
    latched = stimulus(0)
    prices = [[0] * nports for _ in range(NCONTEXTS)]
    started = [0] * NCONTEXTS
    result = dict(started=0, delivered=0, converged=0, converged_slots=[], largest_price=0, saturations=0,
                  stranded=0, needed=[], needed_from_zero=[])
    for cycle in range(1, slots * SLOT_CYCLES + 1):
        context = context_starting(cycle)
        if context is not None:
            weights, epsilon = latched
            start = prices[context] if carry else [0] * nports
            pointer = started[context] % nports
            seated, assigned, end, saturated = matching(
                weights, epsilon, start, pointer, nports, iterations, TIE_RULES[tie]
            )
            if tie == "staggered" and iterations == NITER:
                model = auction_model.run_matching(weights, epsilon, (1 << nports) - 1, start, pointer, nports)
                assert (model["assigned"], model["prices"]) == (assigned, end), "study differs from model"
            if needed:
                for key, origin in (("needed", start), ("needed_from_zero", [0] * nports)):
                    result[key].append(matching(weights, epsilon, origin, pointer, nports, NEEDED_CAP)[0])
            unowned = set(range(nports)) - set(assigned)
            result["stranded"] += any(start[j] - min(start) > LIGHT_MAX + epsilon for j in unowned)
            prices[context] = end
            started[context] += 1
            done = cycle + MATCHING_CYCLES
            delivered = done + (SLOT_CYCLES - 1 - done % SLOT_CYCLES) % SLOT_CYCLES <= slots * SLOT_CYCLES
            result["started"] += 1
            result["delivered"] += delivered
            if seated is not None:
                result["converged"] += 1
                result["converged_slots"].append(cycle // SLOT_CYCLES)
            result["largest_price"] = max(result["largest_price"], max(end))
            result["saturations"] += saturated
        latched = stimulus(cycle)
    return result


def held_case(nports, weights, epsilon, matchings):
    """Hold one matrix for `matchings` matchings of a context; return converged count, largest price and repeats."""
    prices = [0] * nports
    seen = set()
    converged = largest = repeats = 0
    for index in range(matchings):
        state = (tuple(prices), index % nports)
        repeats += state in seen
        seen.add(state)
        result = auction_model.run_matching(weights, epsilon, (1 << nports) - 1, prices, index % nports, nports)
        prices = result["prices"]
        converged += result["converged"]
        largest = max(largest, max(prices))
    return dict(converged=converged, largest_price=largest, repeats=repeats)


def light_matrix(nports, seed, dominant):
    """Return light rows of 0 to LIGHT_MAX, with row 0 drawn from 4000 to 8191 when dominant is set."""
    rng = random.Random(seed)
    weights = [[rng.randint(0, LIGHT_MAX) for _ in range(nports)] for _ in range(nports)]
    if dominant:
        weights[0] = [rng.randint(4000, WEIGHT_MAX) for _ in range(nports)]
    return weights


def spread_matrix(nports, seed):
    rng = random.Random(seed)
    return [[rng.randint(0, WEIGHT_MAX) for _ in range(nports)] for _ in range(nports)]


def describe(values):
    found = [v for v in values if v is not None]
    return (f"{sum(v is not None and v <= NITER for v in values)} within {NITER}, median {statistics.median(found)},"
            f" largest {max(found)}, {len(values) - len(found)} past {NEEDED_CAP}")


def main():
    # Replay the unit case and count the iterations each matching would need
    for nports, slots in UNIT_SLOTS.items():
        case = run_case(nports, slots, needed=True)
        print(f"{nports} ports, {slots} slots: {case['started']} started, {case['delivered']} delivered,"
              f" {case['converged']} converged (slots {case['converged_slots']}), largest price"
              f" {case['largest_price']}, {case['saturations']} saturations, {case['stranded']} leave an output"
              f" out of the light rows' reach unowned")
        print(f"  iterations to seat every input from the carried prices: {describe(case['needed'])}")
        print(f"  iterations to seat every input from zero prices: {describe(case['needed_from_zero'])}")

    # Compare tie rules, memory and iteration counts
    for nports, slots in ((32, 60), (32, 500), (8, 300)):
        for label, options in (
            ("staggered ties", {}),
            ("shared pointer ties", dict(tie="shared pointer")),
            ("fixed tie order", dict(tie="fixed")),
            ("prices zeroed at every start", dict(carry=False)),
            ("8 iterations", dict(iterations=8)),
            ("16 iterations", dict(iterations=16)),
        ):
            case = run_case(nports, slots, **options)
            print(f"{nports} ports, {slots} slots, {label}: {case['converged']} of {case['started']} converged")

    # Hold one matrix for 128 matchings of a context
    for nports in (32, 8):
        for label, weights in (
            ("light rows and a dominant row", light_matrix(nports, 1, True)),
            ("light rows only", light_matrix(nports, 1, False)),
            ("weights 0 to 8191", spread_matrix(nports, 1)),
        ):
            held = held_case(nports, weights, 1, 128)
            print(f"{nports} ports, {label} held, epsilon 1: {held['converged']} of 128 converged, largest price"
                  f" {held['largest_price']}, {held['repeats']} repeated states")


if __name__ == "__main__":
    main()
