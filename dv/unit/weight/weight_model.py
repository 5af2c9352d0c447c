"""Reference model of the weight unit, written from the interface specification (Weights and epsilon).

Latencies of the unit, in cycles: an estimate update is in the estimate registers one cycle later;
the weight matrix and pair cells reflect the estimates, held high terms, credit, scheduled mask and
held boost_add of one cycle earlier; epsilon reflects Q* of the weight matrix tree_stages(nports) + 1
cycles earlier and the live epsilon fields of one cycle earlier.

The unit holds hi_shift and boost_add in copies that load the staged set at the end of a cycle in
which cfg_apply is asserted, so a cycle uses the values staged at the last strobe before it, the
values that the live set holds in that cycle.

A pair's high term is its high-class estimate shifted by the held hi_shift and saturated. It is
computed when the estimate is written, and again by a sweep that visits output (c + i) mod NPORTS of
row i in cycle c; an update of the pair in the same cycle takes precedence over the sweep."""

WEIGHT_MAX = 8191
PAIR_CELLS_MAX = 3
CLASS_HI = 0
CLASS_LO = 1
WEIGHT_LATENCY = 1
MASK_LATENCY = 1
UPDATE_TO_WEIGHT = 2


def tree_stages(nports):
    """Four-way max stages over nports * nports weights."""
    stages = 0
    width = nports * nports
    while width > 1:
        width = (width + 3) // 4
        stages += 1
    return stages


def epsilon_latency(nports):
    return tree_stages(nports) + 1


def high_term(estimate, hi_shift):
    return min(WEIGHT_MAX, estimate << hi_shift)


def pair_weight(estimate, boost, credit, high, boost_add, scheduled_pair):
    """Weight of one pair from its per-class estimates, held high term, boost flags and credit."""
    if not scheduled_pair:
        return 0
    counted = [estimate[cls] if credit[cls] else 0 for cls in (CLASS_HI, CLASS_LO)]
    weight = min(WEIGHT_MAX, (high if counted[CLASS_HI] else 0) + counted[CLASS_LO])
    if any(boost[cls] and counted[cls] > 0 for cls in (CLASS_HI, CLASS_LO)):
        weight = min(WEIGHT_MAX, weight + boost_add)
    return weight


def pair_cells(estimate, credit):
    counted = [estimate[cls] if credit[cls] else 0 for cls in (CLASS_HI, CLASS_LO)]
    return min(PAIR_CELLS_MAX, sum(counted))


def epsilon(q_star, cfg):
    if cfg["eps_constant_mode"]:
        return max(1, cfg["eps_const"])
    return max(1, q_star >> cfg["eps_shift"])


class WeightModel:
    """Live estimates and boost flags, flat in the order [input][output][class], and high terms, flat
    in the order [input][output]."""

    def __init__(self, nports):
        self.nports = nports
        self.reset()

    def reset(self):
        count = self.nports * self.nports * 2
        self.estimate = [0] * count
        self.boost = [0] * count
        self.high = [0] * (self.nports * self.nports)

    def index(self, row, output, cls):
        return (row * self.nports + output) * 2 + cls

    def apply(self, updates, hi_shift, cycle):
        """updates: {input: (output, class, estimate, boost)}, at most one per input; hi_shift is the
        value the unit holds in this cycle."""
        n = self.nports
        for row in range(n):
            sweep = (cycle + row) % n
            self.high[row * n + sweep] = high_term(self.estimate[self.index(row, sweep, CLASS_HI)], hi_shift)
        for row, (output, cls, estimate, boost) in updates.items():
            self.estimate[self.index(row, output, cls)] = estimate
            self.boost[self.index(row, output, cls)] = int(bool(boost))
            if cls == CLASS_HI:
                self.high[row * n + output] = high_term(estimate, hi_shift)

    def snapshot(self):
        return list(self.estimate), list(self.boost), list(self.high)

    @staticmethod
    def matrix(snapshot, credit, boost_add, scheduled):
        """Weights, flat [input][output]."""
        estimate, boost, high = snapshot
        n = len(scheduled)
        weights = []
        for row in range(n):
            for output in range(n):
                base = (row * n + output) * 2
                weights.append(pair_weight(estimate[base:base + 2], boost[base:base + 2], credit[output],
                                           high[row * n + output], boost_add, scheduled[row] and scheduled[output]))
        return weights

    @staticmethod
    def cells(snapshot, credit):
        """Pair cells, flat [input][output]."""
        estimate = snapshot[0]
        n = len(credit)
        return [pair_cells(estimate[(pair * 2):(pair * 2) + 2], credit[pair % n]) for pair in range(n * n)]
