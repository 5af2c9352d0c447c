"""Auction reference model, bit-exact per the interface specification, section Auction.

The matching is the epsilon-auction of the reference paper on iterative scheduling algorithms
(Section II-B) with carried prices (Section II-E), run for a fixed number of iterations.
"""

# Import as part of the model package or as a flat module on the path
try:
    from .params import NCONTEXTS, NITER, PAIR_CELLS_MAX, PRICE_MAX
except ImportError:
    from params import NCONTEXTS, NITER, PAIR_CELLS_MAX, PRICE_MAX


def rotating_order(pointer, nports):
    """Return port indices in priority order r, r+1, ..., nports-1, 0, ..., r-1."""
    return [(pointer + k) % nports for k in range(nports)]


def scheduled_ports(scheduled, nports):
    """Return the scheduled port indices of an NPORTS-bit mask or a list of booleans."""
    if isinstance(scheduled, int):
        return [p for p in range(nports) if (scheduled >> p) & 1]
    return [p for p in range(nports) if scheduled[p]]


def _bid(row, prices, outputs_in_order, epsilon):
    """Return (choice, increment) of one bidding input over the scheduled outputs in its tie order."""
    values = [(row[j] - prices[j], j) for j in outputs_in_order]

    # Choose the largest value, earliest in the input's tie order on ties
    best_value, choice = values[0]
    for value, j in values[1:]:
        if value > best_value:
            best_value, choice = value, j

    # Price a lone candidate against zero
    if len(values) == 1:
        return choice, max(best_value, 0) + epsilon

    second_value = max(value for value, j in values if j != choice)
    return choice, best_value - second_value + epsilon


def staggered_tie_start(pointer, i):
    """First output of input i's tie order: (r + i) mod NPORTS, so equal values spread over the outputs."""
    return pointer + i


def run_iteration(snapshot, epsilon, sched, prices, owner, assigned, pointer, nports, tie_start=staggered_tie_start):
    """Run one bid/assign iteration in place. Return the number of prices that saturated in it.

    tie_start(pointer, i) gives the first output of input i's tie order; studies of other tie rules pass
    their own."""
    order = rotating_order(pointer, nports)
    if not any(j in sched for j in order):
        return 0

    # Bid from every unassigned scheduled input
    bids = {}
    for i in order:
        if i in sched and assigned[i] is None:
            outputs_in_order = [j for j in rotating_order(tie_start(pointer, i), nports) if j in sched]
            choice, increment = _bid(snapshot[i], prices, outputs_in_order, epsilon)
            bids.setdefault(choice, []).append((i, increment))

    # Assign each bid-for output to its largest increment, earliest input on ties
    saturations = 0
    for j, offers in bids.items():
        winner, increment = offers[0]
        for i, offer in offers[1:]:
            if offer > increment:
                winner, increment = i, offer
        new_price = prices[j] + increment
        if new_price > PRICE_MAX:
            new_price = PRICE_MAX
            saturations += 1
        prices[j] = new_price
        if owner[j] is not None:
            assigned[owner[j]] = None
        owner[j] = winner
        assigned[winner] = j
    return saturations


def run_matching(snapshot, epsilon, scheduled, prices, pointer, nports):
    """Run one matching of NITER iterations on a latched snapshot.

    snapshot: nports x nports weights [input][output] after the snapshot discount.
    epsilon: the latched epsilon. scheduled: NPORTS-bit mask or list of booleans.
    prices: the context's prices from its previous matching (not modified).
    pointer: matchings the context started since reset before this one, mod nports.
    Returns dict(assigned, converged, weight, prices, saturations, iterations); saturations counts the
    iterations in which at least one price saturated."""
    sched = set(scheduled_ports(scheduled, nports))
    prices = [int(p) for p in prices]
    assigned = [None] * nports
    owner = [None] * nports
    pointer %= nports

    # Find the renormalization minimum on the starting prices
    minimum = min((prices[j] for j in sched), default=0)

    # Count each iteration with a saturated price once
    saturations = 0
    iterations = []
    for iteration in range(NITER):
        if run_iteration(snapshot, epsilon, sched, prices, owner, assigned, pointer, nports):
            saturations += 1

        # Renormalize after the first write-back, floored at zero
        if iteration == 0:
            prices = [max(0, p - minimum) for p in prices]

        iterations.append(dict(assigned=list(assigned), prices=list(prices)))

    converged = all(assigned[i] is not None for i in sched)
    weight = sum(snapshot[i][j] for i, j in enumerate(assigned) if j is not None)
    return dict(
        assigned=assigned,
        converged=converged,
        weight=weight,
        prices=prices,
        saturations=saturations,
        iterations=iterations,
    )


def discount(weights, pair_cells, other_assignments, nports):
    """Return the snapshot: weights with pairs claimed by the other contexts set to zero.

    pair_cells: nports x nports, cells of the pair's counted classes capped at 3; a capped 3 stands for
    three or more and is never discounted. other_assignments: per other context, a list of output or None
    per input, as the context's registers show it in the latch cycle."""
    claims = [[0] * nports for _ in range(nports)]
    for assignment in other_assignments:
        for i, j in enumerate(assignment):
            if j is not None:
                claims[i][j] += 1
    return [
        [0 if pair_cells[i][j] < PAIR_CELLS_MAX and pair_cells[i][j] <= claims[i][j] else weights[i][j] for j in range(nports)]
        for i in range(nports)
    ]


class AuctionContexts:
    """Carried state of the interleaved contexts: prices, pointer and current assignment."""

    def __init__(self, nports, ncontexts=NCONTEXTS):
        self.nports = nports
        self.prices = [[0] * nports for _ in range(ncontexts)]
        self.started = [0] * ncontexts
        self.assignment = [[None] * nports for _ in range(ncontexts)]

    def others(self, context):
        """Return the current assignments of every context but `context`."""
        return [a for k, a in enumerate(self.assignment) if k != context]

    def start(self, context, snapshot, epsilon, scheduled):
        """Run the matching a context starts on its latched snapshot and carry its state."""
        result = run_matching(
            snapshot, epsilon, scheduled, self.prices[context], self.started[context] % self.nports, self.nports
        )
        self.started[context] += 1
        self.prices[context] = list(result["prices"])
        self.assignment[context] = list(result["assigned"])
        return result
