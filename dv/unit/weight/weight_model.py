"""Reference model of the weight unit, written from the interface specification (Weights and epsilon).

Latencies of the unit, in cycles: an estimate update is in the estimate registers one cycle later;
the weight matrix and pair cells reflect the estimates and credit of two cycles earlier, hi_shift of
three, the scheduled mask of one and boost_add of two; epsilon reflects Q* of the weight matrix
tree_stages(nports) + 1 cycles earlier and the epsilon fields of one cycle earlier."""

WEIGHT_MAX = 8191
PAIR_CELLS_MAX = 3
CLASS_HI = 0
CLASS_LO = 1
WEIGHT_LATENCY = 2
MASK_LATENCY = 1
CFG_LATENCY = 1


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


def pair_weight(estimate, boost, credit, hi_shift, boost_add, scheduled_pair):
    """Weight of one pair from its per-class estimates, boost flags and credit."""
    if not scheduled_pair:
        return 0
    counted = [estimate[cls] if credit[cls] else 0 for cls in (CLASS_HI, CLASS_LO)]
    weight = min(WEIGHT_MAX, (counted[CLASS_HI] << hi_shift) + counted[CLASS_LO])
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
    """Live estimates and boost flags, flat in the order [input][output][class]."""

    def __init__(self, nports):
        self.nports = nports
        self.reset()

    def reset(self):
        count = self.nports * self.nports * 2
        self.estimate = [0] * count
        self.boost = [0] * count

    def index(self, row, output, cls):
        return (row * self.nports + output) * 2 + cls

    def apply(self, updates):
        """updates: {input: (output, class, estimate, boost)}, at most one per input."""
        for row, (output, cls, estimate, boost) in updates.items():
            self.estimate[self.index(row, output, cls)] = estimate
            self.boost[self.index(row, output, cls)] = int(bool(boost))

    def snapshot(self):
        return list(self.estimate), list(self.boost)

    @staticmethod
    def matrix(snapshot, credit, hi_shift, boost_add, scheduled):
        """Weights, flat [input][output]."""
        estimate, boost = snapshot
        n = len(scheduled)
        weights = []
        for row in range(n):
            for output in range(n):
                base = (row * n + output) * 2
                weights.append(pair_weight(estimate[base:base + 2], boost[base:base + 2], credit[output], hi_shift,
                                           boost_add, scheduled[row] and scheduled[output]))
        return weights

    @staticmethod
    def cells(snapshot, credit):
        """Pair cells, flat [input][output]."""
        estimate, _ = snapshot
        n = len(credit)
        return [pair_cells(estimate[(pair * 2):(pair * 2) + 2], credit[pair % n]) for pair in range(n * n)]
