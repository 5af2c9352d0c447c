"""Occupancy study of the sustained scheduling use case: max-weight reference, delay cost and the fabric loop.

Run from the repository root: python3 dv/model/occupancy_study.py [--slots N] [--warmup N] [--seed N]
"""

import argparse
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import loop_model, mwm_model  # noqa: E402
from model.auction_model import discount  # noqa: E402

NPORTS = 8
LOADS = (0.9, 0.95, 0.98)
ALLOWANCE = 1.5


def discount_count3_discounted(weights, pair_cells, other_assignments, nports):
    """The snapshot discount of the specification's first text: a capped count of 3 is discounted too."""
    claims = np.zeros((nports, nports), dtype=np.int64)
    for assignment in other_assignments:
        for i, j in enumerate(assignment):
            if j is not None:
                claims[i][j] += 1
    return [[0 if pair_cells[i][j] <= claims[i][j] else weights[i][j] for j in range(nports)] for i in range(nports)]


def delayed_max_weight(arrivals, warmup, info_delay, answer_delay):
    """Max-weight on counts `info_delay` slots old less the cells already granted; a granted cell leaves
    `answer_delay` slots later. info_delay 1 and answer_delay 0 is the max-weight reference."""
    slots, n, _ = arrivals.shape
    cumulative = np.cumsum(arrivals, axis=0)
    granted = np.zeros((n, n), dtype=np.int64)
    held = np.zeros((n, n), dtype=np.int64)
    leaving = {}
    samples = []
    for slot in range(slots):
        known = cumulative[slot - info_delay] - granted if slot >= info_delay else np.zeros((n, n), dtype=np.int64)
        rows, cols, _ = mwm_model.max_weight(np.maximum(known, 0))
        chosen = known[rows, cols] > 0
        grant = np.zeros((n, n), dtype=np.int64)
        grant[rows[chosen], cols[chosen]] = 1
        granted += grant
        leaving[slot + answer_delay] = leaving.get(slot + answer_delay, 0) + grant
        held -= leaving.pop(slot, 0)
        held += arrivals[slot]
        if slot >= warmup:
            samples.append(int(held.sum()))
    return float(np.mean(samples))


def run_case(case):
    """Run one study case and return (case, figures)."""
    kind, load, args, options = case
    rates = mwm_model.diagonal_rates(load, NPORTS)
    draw = mwm_model.bernoulli_arrivals if args.arrivals == "pair" else mwm_model.input_bernoulli_arrivals
    arrivals = draw(rates, args.slots + args.warmup, args.seed)
    started = time.time()
    if kind == "mwm":
        figures = mwm_model.run(arrivals, args.warmup)
    elif kind == "delay":
        figures = dict(mean_occupancy=delayed_max_weight(arrivals, args.warmup, *options))
    else:
        timing = loop_model.LoopTiming(loop_latency=options["loop_latency"], **options.get("timing", {}))
        config = loop_model.LoopConfig(**options.get("config", {}))
        contexts = loop_model.MaxWeightContexts(NPORTS) if options.get("matcher") == "max-weight" else None
        rule = discount_count3_discounted if options.get("first_discount") else discount
        model = loop_model.LoopModel(NPORTS, timing=timing, config=config, discount_rule=rule, contexts=contexts)
        stats = model.run(arrivals, args.warmup)
        figures = dict(
            mean_occupancy=float(np.mean(stats.occupancy)),
            mean_ungranted=float(np.mean(stats.occupancy_ungranted)),
            last_occupancy=stats.occupancy[-1],
            carried_fraction=stats.carried / max(1, stats.offered),
            converged_fraction=stats.converged / max(1, stats.matchings),
            dropped_per_matching=stats.dropped_edges / max(1, stats.matchings),
            mean_sojourn=float(np.mean(stats.sojourn)),
            lemma2_checked=model.lemma2["checked"],
            lemma2_failed=model.lemma2["failed"],
            lemma2_margin=model.lemma2["smallest_margin"],
        )
    figures["seconds"] = round(time.time() - started, 1)
    return case, figures


def epsilon_cases(args):
    """Reset epsilon candidates at every load, with the max-weight reference beside them."""
    candidates = {f"fraction, eps_shift {shift}": dict(eps_shift=shift) for shift in (3, 4, 5, 6, 8)}
    candidates.update(
        {f"constant, eps_const {value}": dict(eps_constant_mode=True, eps_const=value) for value in (1, 2, 4)}
    )
    cases = [("mwm", load, args, None) for load in LOADS]
    cases += [
        ("loop", load, args, dict(name=name, loop_latency=3, config=config))
        for name, config in candidates.items()
        for load in LOADS
    ]
    return cases


def forecast_cases(args):
    """The shortened loop with and without the forecast of arrivals, and with an exact max-weight matcher."""
    mode, value = args.eps.split(":")
    config = dict(eps_shift=int(value)) if mode == "fraction" else dict(eps_constant_mode=True, eps_const=int(value))
    timing = dict(snapshot_visible=args.snapshot_visible, commit_visible=args.commit_visible)
    variants = {"no forecast": dict(config=config)}
    variants.update({f"forecast {h} slots": dict(config=dict(config, forecast_slots=h)) for h in (10, 16)})
    variants["max-weight matcher"] = dict(config=config, matcher="max-weight")
    cases = [("mwm", load, args, None) for load in LOADS]
    cases += [
        ("loop", load, args, dict(options, name=name, loop_latency=3, timing=timing))
        for name, options in variants.items()
        for load in LOADS
    ]
    return cases


def run_cases(args, cases):
    """Run the cases in parallel, print each as it finishes and return their figures by (kind, load, label)."""
    results = {}
    print(f"occupancy study: {args.slots} slots after {args.warmup} warm-up, seed {args.seed}, "
          f"{args.arrivals} arrivals, {len(cases)} cases",
          flush=True)
    with Pool(args.jobs) as pool:
        for case, figures in pool.imap_unordered(run_case, cases):
            kind, load, _, options = case
            label = options["name"] if kind == "loop" else (f"delay {options}" if kind == "delay" else "max-weight")
            results[(kind, load, label)] = figures
            shown = ", ".join(f"{k}={v:.3f}" if isinstance(v, float) else f"{k}={v}" for k, v in figures.items())
            print(f"{kind:5s} load {load:.2f} {label:32s} {shown}", flush=True)
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--slots", type=int, default=20000)
    parser.add_argument("--warmup", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--arrivals", choices=("pair", "input"), default="pair",
                        help="pair: independent Bernoulli per pair; input: at most one cell per input and slot")
    parser.add_argument("--study", choices=("budget", "epsilon", "forecast"), default="budget",
                        help="budget: delay cost and loop variants; epsilon: reset epsilon candidates; "
                        "forecast: forecast of arrivals on the shortened loop")
    parser.add_argument("--snapshot-visible", type=int, default=10,
                        help="forecast study: cycles from a slot's start to its tracker events in the snapshot")
    parser.add_argument("--commit-visible", type=int, default=9,
                        help="forecast study: cycles from a slot's start to its events in commit's estimate")
    parser.add_argument("--eps", default="fraction:3", help="forecast study: fraction:SHIFT or constant:VALUE")
    args = parser.parse_args()
    if args.study == "epsilon":
        run_cases(args, epsilon_cases(args))
        return
    if args.study == "forecast":
        run_cases(args, forecast_cases(args))
        return

    # List the cases
    cases = [("mwm", load, args, None) for load in LOADS]
    cases += [("delay", 0.95, args, (info, answer)) for info, answer in ((1, 0), (1, 3), (3, 0), (6, 0), (9, 3), (10, 3))]
    variants = {
        "first discount text, L=3": dict(loop_latency=3, first_discount=True),
        "as specified, L=3": dict(loop_latency=3),
        "as specified, L=2": dict(loop_latency=2),
        "as specified, eps const 1, L=3": dict(loop_latency=3, config=dict(eps_constant_mode=True, eps_const=1)),
        "as specified, eps const 1, L=8": dict(loop_latency=8, config=dict(eps_constant_mode=True, eps_const=1)),
        "as specified, max-weight matcher, L=3": dict(loop_latency=3, matcher="max-weight"),
    }
    cases += [("loop", load, args, dict(options, name=name)) for name, options in variants.items() for load in LOADS]

    results = run_cases(args, cases)

    # Derive the delay budget
    print("\nbudget at 1.5x max-weight:")
    base_95 = results[("delay", 0.95, "delay (1, 0)")]["mean_occupancy"]
    for load in LOADS:
        reference = results[("mwm", load, "max-weight")]["mean_occupancy"]
        arrivals_per_slot = load * NPORTS
        spare = (ALLOWANCE - 1) * reference
        print(f"  load {load:.2f}: max-weight {reference:.1f} cells, allowance {ALLOWANCE * reference:.1f} cells, "
              f"{spare:.1f} cells spare = {spare / arrivals_per_slot:.1f} slots at {arrivals_per_slot:.2f} cells/slot")
    for key, figures in sorted(results.items()):
        if key[0] == "delay":
            extra = figures["mean_occupancy"] - base_95
            print(f"  load 0.95 {key[2]}: {figures['mean_occupancy']:.1f} cells, +{extra:.1f} over no delay")


if __name__ == "__main__":
    main()
