"""Weight, pair-cell and epsilon reference model"""

# Import as part of the model package or as a flat module on the path
try:
    from .params import CLASS_HI, CLASS_LO, NCLASSES, PAIR_CELLS_MAX, WEIGHT_MAX
except ImportError:
    from params import CLASS_HI, CLASS_LO, NCLASSES, PAIR_CELLS_MAX, WEIGHT_MAX


# Cycles from an input of the weight unit to its outputs: an update reaches the live estimate in the next
# cycle, and the weight matrix and pair cells of cycle x use the live values, credit, scheduled mask and held
# boost_add of cycle x - 1
ESTIMATE_LATENCY = 1
WEIGHT_LATENCY = 1
MASK_LATENCY = 1
UPDATE_TO_WEIGHT = ESTIMATE_LATENCY + WEIGHT_LATENCY

# Epsilon of cycle x uses Q* of the weight matrix of cycle x - 4 on the 8-port build and x - 6 on the 32-port build
EPSILON_LATENCY = {8: 4, 32: 6}


def tree_stages(nports):
    """Return the four-way maximum stages over nports * nports weights."""
    stages = 0
    width = nports * nports
    while width > 1:
        width = (width + 3) // 4
        stages += 1
    return stages


def epsilon_latency(nports):
    """Return the cycles from a weight matrix to the epsilon computed from its Q*."""
    return EPSILON_LATENCY[nports]


def high_term(estimate, hi_shift):
    """Return the held high-class term min(8191, q_hi << hi_shift)."""
    return min(WEIGHT_MAX, estimate << hi_shift)


def counted_classes(output, credit_available):
    """Return the classes that have credit at `output`."""
    return [c for c in range(NCLASSES) if credit_available[output][c]]


def pair_weight(estimates, boosts, classes, hi_shift, boost_add, high=None):
    """Return the weight of one pair from its per-class estimates and boost flags. `high` is the held high-class
    term where the caller keeps one, else it is computed with `hi_shift`."""
    if high is None:
        high = high_term(estimates[CLASS_HI], hi_shift)
    high = high if CLASS_HI in classes else 0
    low = estimates[CLASS_LO] if CLASS_LO in classes else 0
    weight = min(WEIGHT_MAX, high + low)
    if any(boosts[c] and estimates[c] > 0 for c in classes):
        weight = min(WEIGHT_MAX, weight + boost_add)
    return weight


def weight_matrix(estimates, boosts, credit_available, scheduled, hi_shift, boost_add, nports):
    """Return the weight matrix [input][output].

    estimates, boosts: [input][output][class]. credit_available: [output][class].
    scheduled: list of booleans per port."""
    matrix = [[0] * nports for _ in range(nports)]
    for i in range(nports):
        for o in range(nports):
            if scheduled[i] and scheduled[o]:
                classes = counted_classes(o, credit_available)
                matrix[i][o] = pair_weight(estimates[i][o], boosts[i][o], classes, hi_shift, boost_add)
    return matrix


def pair_cells(estimates, credit_available, nports):
    """Return min(3, counted cells) per pair [input][output]."""
    return [
        [min(PAIR_CELLS_MAX, sum(estimates[i][o][c] for c in counted_classes(o, credit_available))) for o in range(nports)]
        for i in range(nports)
    ]


def epsilon_of_peak(peak, constant_mode, eps_shift, eps_const):
    """Return max(1, Q* >> eps_shift) in fraction mode or max(1, eps_const) in constant mode."""
    if constant_mode:
        return max(1, eps_const)
    return max(1, peak >> eps_shift)


def epsilon(matrix, constant_mode, eps_shift, eps_const):
    """Return epsilon of a weight matrix [input][output]."""
    peak = max((max(row) for row in matrix), default=0)
    return epsilon_of_peak(peak, constant_mode, eps_shift, eps_const)


class WeightRegisters:
    """Live estimates, boost flags and held high-class terms of the weight unit, flat in the orders
    [input][output][class] and [input][output].

    A pair's high term is computed with the hi_shift that the unit holds in the cycle when its high-class
    estimate is written, and again by a sweep that visits output (c + i) mod NPORTS of row i in cycle c. An
    update of the pair in the same cycle takes precedence over the sweep."""

    def __init__(self, nports):
        self.nports = nports
        self.reset()

    def reset(self):
        count = self.nports * self.nports * NCLASSES
        self.estimate = [0] * count
        self.boost = [0] * count
        self.high = [0] * (self.nports * self.nports)

    def index(self, row, output, cls):
        return (row * self.nports + output) * NCLASSES + cls

    def apply(self, updates, hi_shift, cycle):
        """Apply the updates of `cycle`, {input: (output, class, estimate, boost)} with at most one per input,
        and that cycle's sweep."""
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
        """Return the weights of a snapshot, flat [input][output]."""
        estimate, boost, high = snapshot
        n = len(scheduled)
        weights = []
        for row in range(n):
            for output in range(n):
                if not (scheduled[row] and scheduled[output]):
                    weights.append(0)
                    continue
                base = (row * n + output) * NCLASSES
                weights.append(pair_weight(estimate[base:base + NCLASSES], boost[base:base + NCLASSES],
                                           counted_classes(output, credit), None, boost_add,
                                           high=high[row * n + output]))
        return weights

    @staticmethod
    def cells(snapshot, credit):
        """Return the pair cells of a snapshot, flat [input][output]."""
        estimate = snapshot[0]
        n = len(credit)
        return [
            min(PAIR_CELLS_MAX, sum(estimate[pair * NCLASSES + c] for c in counted_classes(pair % n, credit)))
            for pair in range(n * n)
        ]
