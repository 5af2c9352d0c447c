"""Weight, pair-cell and epsilon reference model per the interface specification, section Weights and epsilon."""

# Import as part of the model package or as a flat module on the path
try:
    from .params import CLASS_HI, CLASS_LO, NCLASSES, PAIR_CELLS_MAX, WEIGHT_MAX
except ImportError:
    from params import CLASS_HI, CLASS_LO, NCLASSES, PAIR_CELLS_MAX, WEIGHT_MAX


def counted_classes(output, credit_available):
    """Return the classes that have credit at `output`."""
    return [c for c in range(NCLASSES) if credit_available[output][c]]


def pair_weight(estimates, boosts, classes, hi_shift, boost_add):
    """Return the weight of one pair from its per-class estimates and boost flags."""
    high = estimates[CLASS_HI] if CLASS_HI in classes else 0
    low = estimates[CLASS_LO] if CLASS_LO in classes else 0
    weight = min(WEIGHT_MAX, (high << hi_shift) + low)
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


def epsilon(matrix, constant_mode, eps_shift, eps_const):
    """Return max(1, Q* >> eps_shift) in fraction mode or max(1, eps_const) in constant mode."""
    if constant_mode:
        return max(1, eps_const)
    peak = max((max(row) for row in matrix), default=0)
    return max(1, peak >> eps_shift)
