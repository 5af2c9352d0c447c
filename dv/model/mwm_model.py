"""Max-weight-every-slot switch: the occupancy reference of the sustained scheduling use case.

Each slot serves the maximum-weight matching of the queue sizes at the end of the previous slot,
then takes the slot's arrivals, then samples the total occupancy (the convention of the reference
paper on iterative scheduling algorithms, Section II-A: departures at the start of a slot,
arrivals at its end).
"""

import numpy as np
from scipy.optimize import linear_sum_assignment


def diagonal_rates(load, nports):
    """Return the diagonal pattern: input i sends 2/3 of `load` to output i and 1/3 to output i+1."""
    rates = np.zeros((nports, nports))
    for i in range(nports):
        rates[i, i] += 2.0 * load / 3.0
        rates[i, (i + 1) % nports] += load / 3.0
    return rates


def bernoulli_arrivals(rates, slots, seed):
    """Return a slots x n x n 0/1 array: independent Bernoulli arrivals per pair and slot."""
    rng = np.random.default_rng(seed)
    return (rng.random((slots,) + rates.shape) < rates).astype(np.int64)


def input_bernoulli_arrivals(rates, slots, seed):
    """Return a slots x n x n 0/1 array with at most one arrival per input and slot, output drawn by `rates`."""
    rng = np.random.default_rng(seed)
    n = rates.shape[0]
    arrivals = np.zeros((slots, n, n), dtype=np.int64)
    draws = rng.random((slots, n))
    for i in range(n):
        outputs = np.searchsorted(np.cumsum(rates[i]), draws[:, i], side="right")
        hit = outputs < n
        arrivals[np.nonzero(hit)[0], i, outputs[hit]] = 1
    return arrivals


def arrivals_from_voqs(voq_per_port, nports):
    """Return a slots x n x n array from per-port arrays of arrival VOQ index (2 * output + class) or -1."""
    slots = min(len(v) for v in voq_per_port)
    arrivals = np.zeros((slots, nports, nports), dtype=np.int64)
    for port, voqs in enumerate(voq_per_port):
        voqs = np.asarray(voqs[:slots])
        hit = voqs >= 0
        arrivals[np.nonzero(hit)[0], port, voqs[hit] // 2] += 1
    return arrivals


def max_weight(queues):
    """Return (rows, cols, W*) of a maximum-weight matching of a square weight matrix."""
    rows, cols = linear_sum_assignment(queues, maximize=True)
    return rows, cols, int(queues[rows, cols].sum())


class MaxWeightSwitch:
    """Input-queued switch that serves a maximum-weight matching every slot."""

    def __init__(self, nports):
        self.queues = np.zeros((nports, nports), dtype=np.int64)
        self.departed = 0
        self.arrived = 0

    def step(self, arrivals):
        """Serve one slot, then add `arrivals` (n x n counts). Return the total occupancy."""
        rows, cols, _ = max_weight(self.queues)
        served = self.queues[rows, cols] > 0
        self.queues[rows[served], cols[served]] -= 1
        self.departed += int(served.sum())
        self.queues += arrivals
        self.arrived += int(arrivals.sum())
        return int(self.queues.sum())


def run(arrivals, warmup):
    """Feed a slots x n x n arrival array. Return dict(mean_occupancy, offered, carried) over the slots after warm-up."""
    switch = MaxWeightSwitch(arrivals.shape[1])
    samples = []
    departed_at_warmup = 0
    arrived_at_warmup = 0
    for slot, slot_arrivals in enumerate(arrivals):
        if slot == warmup:
            departed_at_warmup = switch.departed
            arrived_at_warmup = switch.arrived
        occupancy = switch.step(slot_arrivals)
        if slot >= warmup:
            samples.append(occupancy)
    return dict(
        mean_occupancy=float(np.mean(samples)),
        offered=switch.arrived - arrived_at_warmup,
        carried=switch.departed - departed_at_warmup,
    )
