"""Slot-accurate loop model of the fabric and its line cards, for occupancy and delay budgets.

The model follows the interface specification: cards report per section Loop contract, the
tracker charges grants per section VOQ tracking, four interleaved auction contexts latch
snapshots of estimates that are several slots old, commit checks edges and fills on live
estimates, and each grant is answered L slots after its tx slot. Credit never binds at the
default limit in these runs and is left out.
"""

from dataclasses import dataclass, field

import numpy as np
from scipy.optimize import linear_sum_assignment

# Import as part of the model package or as a flat module on the path
try:
    from . import weight_model
    from .auction_model import AuctionContexts, discount
    from .commit_model import DELIVERY_PHASE, CommitModel, tx_slot_of
    from .params import CLASS_HI, COMMIT_TX_SLOT_AHEAD, NCLASSES, NCONTEXTS, NITER, OCC_MOD, STAGES
    from .tracker_model import TrackerModel
except ImportError:
    import weight_model
    from auction_model import AuctionContexts, discount
    from commit_model import DELIVERY_PHASE, CommitModel, tx_slot_of
    from params import CLASS_HI, COMMIT_TX_SLOT_AHEAD, NCLASSES, NCONTEXTS, NITER, OCC_MOD, STAGES
    from tracker_model import TrackerModel

CYCLES_PER_SLOT = 4
FRAME_CYCLES = NCONTEXTS * CYCLES_PER_SLOT
CONTEXT_START_STRIDE = 5
COMMIT_PHASE = DELIVERY_PHASE


@dataclass
class LoopTiming:
    """Cycle offsets of the scheduler path, from the contract's timeline.

    A slot s's tracker events (answer, reports, and the grant for tx slot s+1) reach the
    snapshot of a context that starts from cycle 4s + snapshot_visible, and commit's live estimate
    from 4s + commit_visible. The events are applied in cycles 4s + 2 to 4s + 5 and are live three
    cycles later, so the last of them is in a latch of cycle 4s + 8. Commit captures both reports of
    slot s in 4s + 7 and makes up for its own grants itself."""

    loop_latency: int = 3
    snapshot_visible: int = 9
    commit_visible: int = 7


@dataclass
class LoopConfig:
    """Scheduler configuration (register reset values unless set)."""

    hi_shift: int = 1
    boost_add: int = 1024
    age_threshold: int = 256
    eps_constant_mode: bool = False
    eps_shift: int = 3
    eps_const: int = 1
    # Forecast of arrivals added to the weights' occupancy, over this many slots (0 turns it off)
    forecast_slots: int = 0


@dataclass
class LoopStats:
    """Figures of one run after warm-up."""

    occupancy: list = field(default_factory=list)
    occupancy_ungranted: list = field(default_factory=list)
    offered: int = 0
    carried: int = 0
    write_offs: int = 0
    matchings: int = 0
    converged: int = 0
    dropped_edges: int = 0
    filled: int = 0
    sojourn: list = field(default_factory=list)


class MaxWeightContexts(AuctionContexts):
    """Contexts that return a maximum-weight matching of their snapshot, to bound what any matcher reaches."""

    def start(self, context, snapshot, epsilon, scheduled):
        rows, cols = linear_sum_assignment(np.array(snapshot), maximize=True)
        assigned = [None] * self.nports
        for i, j in zip(rows, cols):
            assigned[i] = int(j)
        self.assignment[context] = assigned
        weight = sum(snapshot[i][j] for i, j in enumerate(assigned))
        iterations = [dict(assigned=assigned, prices=[0] * self.nports)] * len(self.prices)
        return dict(assigned=assigned, converged=True, weight=weight, prices=[0] * self.nports, saturations=0,
                    iterations=iterations)


class LineCardModel:
    """Card side of one port: VOQ counts, served grant counts and the two report fields."""

    def __init__(self, port, nports):
        self.port = port
        self.nports = nports
        self.nvoqs = nports * NCLASSES
        self.cells = [[] for _ in range(self.nvoqs)]
        self.served = [0] * self.nvoqs
        self.changed_at = [None] * self.nvoqs

    def voq(self, output, cls):
        """Return the VOQ index of (output, cls)."""
        return output * NCLASSES + cls

    def occupancy(self):
        """Return the cells held."""
        return sum(len(q) for q in self.cells)

    def answer(self, output, cls, slot):
        """Serve a grant at its answer slot. Return the arrival slot of the cell sent, or None if empty."""
        index = self.voq(output, cls)
        if not self.cells[index]:
            return None
        self.served[index] = (self.served[index] + 1) % OCC_MOD
        self._mark(index, slot)
        return self.cells[index].pop(0)

    def arrive(self, output, cls, slot):
        """Queue one arrival."""
        index = self.voq(output, cls)
        self.cells[index].append(slot)
        self._mark(index, slot)

    def _mark(self, index, slot):
        """Note an unreported change, keeping the oldest one."""
        if self.changed_at[index] is None:
            self.changed_at[index] = slot

    def _field(self, index):
        """Return a report field (output, cls, occupancy, grant_count) and clear the VOQ's change."""
        self.changed_at[index] = None
        return (index // NCLASSES, index % NCLASSES, len(self.cells[index]), self.served[index])

    def reports(self, slot):
        """Return the valid report fields of the cell entering in `slot`, A then B."""
        if self.nports * NCLASSES <= 16:
            index_a = slot % self.nvoqs
            pending = [(t, i) for i, t in enumerate(self.changed_at) if t is not None and i != index_a]
            fields = [self._field(index_a)]
            if pending:
                fields.append(self._field(min(pending)[1]))
            return fields
        half = self.nvoqs // 2
        return [self._field(slot % half), self._field(half + slot % half)]


class LoopModel:
    """Fabric loop: cards, tracker, weights, four auction contexts and commit."""

    def __init__(self, nports, timing=None, config=None, discount_rule=discount, contexts=None):
        self.n = nports
        self.timing = timing or LoopTiming()
        self.config = config or LoopConfig()
        self.discount_rule = discount_rule
        self.cards = [LineCardModel(p, nports) for p in range(nports)]
        self.tracker = TrackerModel(nports, age_threshold=self.config.age_threshold)
        self.contexts = contexts or AuctionContexts(nports)
        self.commit = CommitModel(nports)
        self.scheduled = [True] * nports
        self.credit = [[True] * NCLASSES for _ in range(nports)]
        self.estimate_history = {}
        self.context_start = [None] * NCONTEXTS
        self.context_result = [None] * NCONTEXTS
        self.deliveries = {}
        self.grants_by_tx = {}
        self.answers_by_slot = {}
        self.report_history = {}
        self.lemma2 = dict(checked=0, failed=0, smallest_margin=None)

    # State snapshots
    def _tracker_state(self, slot):
        """Return (estimates, boosts, weighed) [input][output][class] from the tracker; `weighed` is the
        occupancy the weights use, the estimate plus the forecast of arrivals when that is on."""
        n = self.n
        estimates = [[[self.tracker.estimate(i, o, c) for c in range(NCLASSES)] for o in range(n)] for i in range(n)]
        boosts = [[[self.tracker.record(i, o, c).boost for c in range(NCLASSES)] for o in range(n)] for i in range(n)]
        weighed = estimates
        if self.config.forecast_slots:
            weighed = [
                [[estimates[i][o][c] + self._forecast(i, o, c, slot) for c in range(NCLASSES)] for o in range(n)]
                for i in range(n)
            ]
        return estimates, boosts, weighed

    def _note_reports(self, ingress, fields, slot):
        """Keep each VOQ's cumulative arrivals (occupancy plus served grants) as its reports give them."""
        horizon = self.config.forecast_slots
        for output, cls, occupancy, grant_count in fields:
            history = self.report_history.setdefault((ingress, output, cls), [])
            history.append((slot, (occupancy + grant_count) % OCC_MOD))
            while len(history) > 2 and history[1][0] <= slot - horizon:
                history.pop(0)

    def _forecast(self, ingress, output, cls, slot):
        """Arrivals expected over the next forecast_slots slots: the reported arrivals of about the last
        forecast_slots slots, scaled to the horizon."""
        history = self.report_history.get((ingress, output, cls))
        if not history or len(history) < 2:
            return 0
        (first_slot, first_count), (last_slot, last_count) = history[0], history[-1]
        span = last_slot - first_slot
        if span <= 0:
            return 0
        return ((last_count - first_count) % OCC_MOD) * self.config.forecast_slots // span

    def _visible(self, cycle, offset):
        """Return the latest tracker state visible at `cycle` with the given offset."""
        return self.estimate_history[max(-1, (cycle - offset) // CYCLES_PER_SLOT)]

    def _current_assignment(self, context, cycle):
        """Return a context's assignment in `cycle`: an iteration's assignment counts from the cycle after it."""
        start = self.context_start[context]
        if start is None or start > cycle:
            return [None] * self.n
        done = min(NITER, (cycle - start) // STAGES)
        if done == 0:
            return [None] * self.n
        return self.context_result[context]["iterations"][done - 1]["assigned"]

    # Auction starts
    def _start_context(self, context, cycle):
        """Latch a snapshot and run the context's matching; queue it for commit."""
        estimates, boosts, weighed = self._visible(cycle, self.timing.snapshot_visible)
        cfg = self.config
        weights = weight_model.weight_matrix(
            weighed, boosts, self.credit, self.scheduled, cfg.hi_shift, cfg.boost_add, self.n
        )
        cells = weight_model.pair_cells(estimates, self.credit, self.n)
        others = [self._current_assignment(k, cycle - 1) for k in range(NCONTEXTS) if k != context]
        snapshot = self.discount_rule(weights, cells, others, self.n)
        epsilon = weight_model.epsilon(weights, cfg.eps_constant_mode, cfg.eps_shift, cfg.eps_const)
        result = self.contexts.start(context, snapshot, epsilon, self.scheduled)
        if result["converged"] and not result["saturations"]:
            self._check_lemma2(snapshot, epsilon, result["weight"])
        self.context_start[context] = cycle
        self.context_result[context] = result
        finish = cycle + NITER * STAGES
        delivery_cycle = finish + (COMMIT_PHASE - finish) % CYCLES_PER_SLOT
        self.deliveries[delivery_cycle // CYCLES_PER_SLOT] = result

    def _check_lemma2(self, snapshot, epsilon, weight):
        """Count a converged matching against W* - n*eps over the scheduled ports."""
        ports = [p for p in range(self.n) if self.scheduled[p]]
        if not ports:
            return
        matrix = np.array([[snapshot[i][j] for j in ports] for i in ports])
        rows, cols = linear_sum_assignment(matrix, maximize=True)
        margin = weight - (int(matrix[rows, cols].sum()) - len(ports) * epsilon)
        self.lemma2["checked"] += 1
        self.lemma2["failed"] += margin < 0
        smallest = self.lemma2["smallest_margin"]
        self.lemma2["smallest_margin"] = margin if smallest is None else min(smallest, margin)

    # Commit
    def _commit(self, slot, result):
        """Grant the matching delivered in `slot` for its tx slot, COMMIT_TX_SLOT_AHEAD slots on."""
        cycle = slot * CYCLES_PER_SLOT + COMMIT_PHASE
        estimates, boosts, _ = self._visible(cycle, self.timing.commit_visible)
        seen_through = (cycle - self.timing.commit_visible) // CYCLES_PER_SLOT
        tx_slot = tx_slot_of(slot)
        effective = [[list(estimates[i][o]) for o in range(self.n)] for i in range(self.n)]
        for earlier in range(seen_through + 2, tx_slot):
            for i, grant in enumerate(self.grants_by_tx.get(earlier, [])):
                if grant is not None:
                    effective[i][grant[0]][grant[1]] -= 1
        outcome = self.commit.commit(result["assigned"], effective, boosts, self.credit, self.scheduled)
        self.grants_by_tx[tx_slot] = outcome["grants"]
        return outcome

    def run(self, arrivals, warmup, classes=None):
        """Run over a slots x n x n arrival array. Return LoopStats after warm-up."""
        n = self.n
        stats = LoopStats()
        self.estimate_history[-1] = self._tracker_state(-1)
        for slot in range(arrivals.shape[0]):
            measuring = slot >= warmup

            # Serve the answers of this slot at the cards
            answers = [None] * n
            for i, grant in enumerate(self.grants_by_tx.get(slot - self.timing.loop_latency, [None] * n)):
                if grant is None:
                    continue
                arrival_slot = self.cards[i].answer(grant[0], grant[1], slot)
                forwarded = arrival_slot is not None
                answers[i] = (grant[0], grant[1], forwarded)
                if measuring:
                    stats.carried += forwarded
                    stats.write_offs += not forwarded
                    if forwarded:
                        stats.sojourn.append(slot - arrival_slot)

            # Apply the slot's tracker events in order
            reports = [self.cards[i].reports(slot) for i in range(n)]
            grants = [
                None if g is None else (g[0], g[1]) for g in self.grants_by_tx.get(slot + 1, [None] * n)
            ]
            self.tracker.apply_slot(slot, answers, reports, grants)
            if self.config.forecast_slots:
                for i in range(n):
                    self._note_reports(i, reports[i], slot)
            self.estimate_history[slot] = self._tracker_state(slot)
            self.estimate_history.pop(slot - 8, None)

            # Start the contexts whose frame cycle falls in this slot
            for phase in range(CYCLES_PER_SLOT):
                cycle = slot * CYCLES_PER_SLOT + phase
                for context in range(NCONTEXTS):
                    if cycle % FRAME_CYCLES == (CONTEXT_START_STRIDE * context) % FRAME_CYCLES:
                        self._start_context(context, cycle)

            # Commit the matching delivered in this slot
            result = self.deliveries.pop(slot, None)
            if result is not None:
                outcome = self._commit(slot, result)
                if measuring:
                    stats.matchings += 1
                    stats.converged += result["converged"]
                    stats.dropped_edges += sum(outcome["dropped"])
                    stats.filled += sum(outcome["filled"])
            self.grants_by_tx.pop(slot - self.timing.loop_latency - 1, None)

            # Take the slot's arrivals after the reports
            for i, o in zip(*np.nonzero(arrivals[slot])):
                for _ in range(int(arrivals[slot, i, o])):
                    cls = CLASS_HI if classes is None else int(classes[slot, i, o])
                    self.cards[i].arrive(int(o), cls, slot)
                    stats.offered += measuring

            # Sample occupancy, with and without cells already granted
            if measuring:
                total = sum(card.occupancy() for card in self.cards)
                in_flight = sum(
                    1
                    for t in range(slot - self.timing.loop_latency + 1, slot + COMMIT_TX_SLOT_AHEAD + 1)
                    for g in self.grants_by_tx.get(t, [])
                    if g is not None
                )
                stats.occupancy.append(total)
                stats.occupancy_ungranted.append(total - in_flight)
        return stats
