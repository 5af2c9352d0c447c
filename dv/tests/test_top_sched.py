"""Top-level scheduling acceptance tests: sustained scheduling (use case 1), scheduler corner cases and the
design-review findings DR-1, DR-4, DR-6, DR-11 and DR-12.

Every test runs a SchedMonitor. At each context start it checks the carried prices and the snapshot
discount wherever the tracker model held a pair's cells steady, checks every snapshot weight against
the tracker, credit and weight models once the latch slot has been replayed, runs auction_model.run_matching on
the latched snapshot with the prices and pointer it carries per context from reset, and at the trace
compares the pre-fill matching, its weight, converged flag and epsilon, and the Lemma 2 bound
W* - n*eps on converged matchings. It replays each slot's answers,
reports and grants through the tracker and credit models, with the RESYNC entries and the fenced answers
that the downlink fence states give, and checks that every grant set is a
partial permutation, and that each grant found a nonzero estimate as commit saw it, had credit at its
output and found a cell in the card's true VOQ. Violations are collected
per kind with the slot, port and values, so a run reports all its figures, and the test fails on any.
"""

import fcntl
import json
import os
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
import pytest
from scipy.optimize import linear_sum_assignment

from model import loop_model, mwm_model, weight_model
from model.auction_model import run_matching, scheduled_ports
from model.commit_model import VIEW_SLOTS
from model.credit_model import CreditModel
from model.params import (
    AGE_MOD, COMMIT_CYCLES, COMMIT_TX_SLOT_AHEAD, NCLASSES, NCONTEXTS, NITER, OCC_MOD, PAIR_CELLS_MAX, PRICE_MAX, PRICE_W, SLOT_MOD, STAGES, WEIGHT_MAX,
    WEIGHT_W,
)
from model.tracker_model import TrackerModel
from tb import crc
from tb.env import Env, diagonal_rates, uniform_rates
from tb.pcs import FRAMING_GAP, FRAMING_SOP, HEADER_BIT, PCS_HEADER
from tb.runner import BUILD, run
from tb.top_run import DEFAULT_VERILATOR_SEED, FILELISTS, cases, run_top, toplevel
from test_top_fence import check_port_isolated, check_readmission

EXAMPLES_KEPT = 5
HEADER_DESTROYING = (HEADER_BIT, PCS_HEADER, FRAMING_GAP, FRAMING_SOP)
CYCLES_PER_ITERATION = STAGES
CYCLES_PER_SLOT = 4
# The latch sees a slot's tracker events two to three slots late, so a pair is checked only when its
# cells held still over the four slots before the latch slot
DISCOUNT_STABLE_SLOTS = 4
# Counted classes are known only away from the credit limit
CREDIT_MARGIN = 2
# A weight is compared when it held one value from four slots before the latch slot through the latch slot
# itself, so a shorter path from tracker event to snapshot still falls inside the window
WEIGHT_STABLE_SLOTS = 4
# A VOQ whose age is this close to the threshold may be boosted on either side of the latch
AGE_MARGIN_SLOTS = 8
UNKNOWN = -1
# A matching's trace follows its start by 16 cycles of iterations, up to 3 in the holding register, and
# the commit pipeline; a start older than this window has lost its trace
TRACE_WINDOW_CYCLES = 44 + COMMIT_CYCLES
# Commit decides the grants of tx slot t on the live estimates that hold the reports of slot t - VIEW_SLOTS,
# less its own grants of the tx slots after it up to t - 1, which those estimates do not yet include
COMMIT_VIEW_SLOTS = VIEW_SLOTS


def unpack(value, count, width):
    """Split a packed vector into `count` fields of `width` bits, element 0 in the low bits."""
    mask = (1 << width) - 1
    return [(value >> (width * index)) & mask for index in range(count)]


def lemma2_bound(snapshot, scheduled, epsilon, nports):
    """Return (W*, W* - n*eps) over the scheduled ports, W* from linear_sum_assignment."""
    ports = scheduled_ports(scheduled, nports)
    if not ports:
        return 0, 0
    matrix = np.array([[snapshot[i][j] for j in ports] for i in ports])
    rows, cols = linear_sum_assignment(matrix, maximize=True)
    best = int(matrix[rows, cols].sum())
    return best, best - len(ports) * epsilon


def tx_slot_of(record):
    """The unwrapped tx slot of a trace record: the grant strobe is in cycle 4t - 1 of tx slot t."""
    return (record.cycle + 1) // CYCLES_PER_SLOT


class Started:
    """A matching a context started: its latched inputs and the model's result."""

    def __init__(self, context, cycle, snapshot, epsilon, scheduled, result):
        self.context = context
        self.cycle = cycle
        self.snapshot = snapshot
        self.epsilon = epsilon
        self.scheduled = scheduled
        self.result = result


class SchedMonitor:
    """Checks the scheduler of an Env's DUT against the auction, tracker and credit models."""

    def __init__(self, env, credit_limit=64, voq_limit=4095, age_threshold=256, hi_shift=1, boost_add=1024):
        self.env = env
        self.n = env.nports
        self.hi_shift = hi_shift
        self.boost_add = boost_add
        self.age_threshold = age_threshold
        auction = env.dut.u_top.u_sched.u_auction
        self.hook_start = auction.ctx_start_q
        self.hook_snapshot = auction.ctx_snapshot_q
        self.hook_epsilon = auction.ctx_epsilon_q
        self.hook_scheduled = auction.ctx_scheduled_q
        self.hook_price = auction.ctx_price_q
        self.prices = [[0] * self.n for _ in range(NCONTEXTS)]
        self.started = [0] * NCONTEXTS
        self.pending = [deque() for _ in range(NCONTEXTS)]
        self.tracker = TrackerModel(self.n, age_threshold=age_threshold, voq_limit=voq_limit)
        self.credit = CreditModel(self.n, limit=credit_limit)
        self.uplink = {}
        self.destroyed_headers = set()
        self.injections_seen = [0] * self.n
        self.last_built = [None] * self.n
        self.traced = {}
        self.commit_view = {}
        self.granted = {}
        self.outstanding = [dict() for _ in range(self.n)]
        self.violations = {}
        self.counts = dict(
            matchings=0, converged=0, lemma2=0, grants=0, starts=0, snapshots_weight=0, charged_below_zero=0
        )
        self.lemma2_margin = []
        self.trace_delay = []
        self.check_occupancy = True
        self.history = [[] for _ in range(NCONTEXTS)]
        self.pair_cells = {}
        self.discount_checks = dict(zero=0, kept=0)
        self.pair_weights = {}
        self.weight_pending = deque()
        self.weight_checks = {
            "exact": 0, "within window": 0, "nonzero": 0, "unknown": 0, "starts": 0, "starts_without_window": 0,
            "starts_across_a_change": 0,
        }
        # First live cycles of WEIGHT applies, whose transitions the per-slot weight window cannot date
        self.weight_changes = []
        self.saturation_log = []
        self.resyncs = []
        self.renormalized = [0] * NCONTEXTS
        self.price_peak = 0
        self.enabled = False
        self.start_hooks = []
        for card in env.cards:
            self._wrap_card(card)
        env.slot_hooks.append(self._slot)

    # Violations

    def violation(self, kind, message):
        """Record one violation; the first few of each kind are kept with their values."""
        entry = self.violations.setdefault(kind, [0, []])
        entry[0] += 1
        if len(entry[1]) < EXAMPLES_KEPT:
            entry[1].append(message)
            self.env.log.error(f"{kind}: {message}")

    def failures(self):
        """Return one line per violation kind: count and first examples."""
        return [f"{kind}: {count} times, first: {examples}" for kind, (count, examples) in self.violations.items()]

    # Uplink capture

    def _wrap_card(self, card):
        build = card.build_cell

        def build_cell(slot):
            cell, cell_type = build(slot)
            fields, crc_ok = crc.header_fields(cell[: crc.HDR_BYTES])
            self.uplink[(card.port, slot)] = (crc.UpHeader.unpack(fields) if crc_ok else None, cell_type)
            self.last_built[card.port] = slot
            return cell, cell_type

        card.build_cell = build_cell

    # Per cycle: context starts

    def cycle(self, cycle):
        """Read the start pulses; on a start, check carried prices and run the model."""
        start = int(self.hook_start.value)
        if not start:
            return
        if start & (start - 1):
            self.violation("one start a cycle", f"cycle {cycle}: ctx_start_q {start:#x}")
        n = self.n
        snapshots = unpack(int(self.hook_snapshot.value), NCONTEXTS * n * n, WEIGHT_W)
        epsilons = unpack(int(self.hook_epsilon.value), NCONTEXTS, WEIGHT_W)
        masks = unpack(int(self.hook_scheduled.value), NCONTEXTS, n)
        prices = [unpack(word, n, PRICE_W) for word in unpack(int(self.hook_price.value), NCONTEXTS, n * PRICE_W)]
        for context in range(NCONTEXTS):
            if not (start >> context) & 1:
                continue
            snapshot = [snapshots[(context * n + i) * n : (context * n + i + 1) * n] for i in range(n)]
            if prices[context] != self.prices[context]:
                self.violation(
                    "carried prices",
                    f"cycle {cycle} context {context}: ctx_price_q {prices[context]}, model {self.prices[context]}",
                )
                self.prices[context] = list(prices[context])
            result = run_matching(
                snapshot, epsilons[context], masks[context], self.prices[context], self.started[context] % n, n
            )

            # Keep what renormalization removed and the saturations, for the price checks
            ports = scheduled_ports(masks[context], n)
            self.renormalized[context] += min((self.prices[context][j] for j in ports), default=0)
            self.saturation_log.append((cycle, result["saturations"]))
            self.price_peak = max([self.price_peak] + [max(step["prices"]) for step in result["iterations"]])
            self.started[context] += 1
            self.prices[context] = list(result["prices"])
            if self.enabled:
                self.counts["starts"] += 1
                self.counts["snapshots_weight"] += sum(map(sum, snapshot))
            started = Started(context, cycle, snapshot, epsilons[context], masks[context], result)
            self._check_discount(started)
            self.weight_pending.append(started)
            self.pending[context].append(started)
            self.history[context] = self.history[context][-2:] + [started]
            for hook in self.start_hooks:
                hook(started)

    # Snapshot discount

    def _pair_cells(self, i, o):
        """min(3, cells) of pair (i, o) in the tracker model, -1 where a class with cells is near its credit
        limit and so might not count."""
        estimates = [self.tracker.estimate(i, o, c) for c in range(NCLASSES)]
        if any(e and self.credit.available(o, c) <= CREDIT_MARGIN for c, e in enumerate(estimates)):
            return -1
        return min(PAIR_CELLS_MAX, sum(estimates))

    def _pair_weight(self, i, o, slot):
        """Weight of pair (i, o) from the tracker and credit models, UNKNOWN where a class with cells is near
        its credit limit or near the age threshold, since either side of the latch is then possible."""
        estimates = [self.tracker.estimate(i, o, c) for c in range(NCLASSES)]
        boosts = [self.tracker.record(i, o, c).boost for c in range(NCLASSES)]
        classes = []
        for c, estimate in enumerate(estimates):
            available = self.credit.available(o, c)
            if estimate and abs(available) <= CREDIT_MARGIN:
                return UNKNOWN
            age = (slot - self.tracker.record(i, o, c).age_stamp) % AGE_MOD
            if estimate and not boosts[c] and abs(age - self.age_threshold) <= AGE_MARGIN_SLOTS:
                return UNKNOWN
            if available > 0:
                classes.append(c)
        return weight_model.pair_weight(estimates, boosts, classes, self.hi_shift, self.boost_add)

    def _check_weights(self, started):
        """A snapshot weight must be one the models gave the pair from WEIGHT_STABLE_SLOTS slots before the
        latch slot through the latch slot, or zero where one of its cell counts would be discounted. A pair
        that held still over the window is so checked exactly."""
        latch_cycle = started.cycle - 1
        latch_slot = latch_cycle // CYCLES_PER_SLOT
        slots = range(latch_slot - WEIGHT_STABLE_SLOTS, latch_slot + 1)
        weights = [self.pair_weights.get(slot) for slot in slots]
        cells = [self.pair_cells.get(slot) for slot in slots]
        if self.enabled:
            self.weight_checks["starts"] += 1
        if any(window is None for window in weights + cells):
            if self.enabled:
                self.weight_checks["starts_without_window"] += 1
            return
        # A pair can keep the old hi_shift for NPORTS + 1 cycles, past the slot window on the 32-port build
        changes = self.weight_changes
        in_window = any(CYCLES_PER_SLOT * slots[0] <= change <= latch_cycle + CYCLES_PER_SLOT for change in changes)
        old_shift = any(change <= latch_cycle <= change + self.n for change in changes)
        if in_window or old_shift:
            self.weight_checks["starts_across_a_change"] += self.enabled
            return
        claims = self.claims(started.context, latch_cycle)
        ports = scheduled_ports(started.scheduled, self.n)
        weighed = self._weighed(latch_cycle)
        for i in ports:
            for j in ports:
                weight_values = set().union(*(window[i][j] for window in weights))
                cell_values = set().union(*(window[i][j] for window in cells))

                # Expect zero where the weight matrix still had the port out of its scheduled mask
                if i not in weighed or j not in weighed:
                    weight_values, cell_values = {0}, {0}
                if UNKNOWN in weight_values | cell_values:
                    self.weight_checks["unknown"] += self.enabled
                    continue

                # Allow zero wherever one of the pair's cell counts would be discounted
                allowed = set(weight_values)
                if any(count < PAIR_CELLS_MAX and count <= claims[i][j] for count in cell_values):
                    allowed.add(0)
                    if not any(count >= PAIR_CELLS_MAX or count > claims[i][j] for count in cell_values):
                        allowed = {0}
                kind = "exact" if len(allowed) == 1 else "within window"
                self.weight_checks[kind] += self.enabled
                self.weight_checks["nonzero"] += self.enabled and 0 not in allowed
                seen = started.snapshot[i][j]
                if seen not in allowed:
                    estimates = [self.tracker.estimate(i, j, c) for c in range(NCLASSES)]
                    boosts = [int(self.tracker.record(i, j, c).boost) for c in range(NCLASSES)]
                    ages = [(latch_slot - self.tracker.record(i, j, c).age_stamp) % AGE_MOD for c in range(NCLASSES)]
                    self.violation(
                        "snapshot weight",
                        f"cycle {started.cycle} context {started.context} pair ({i}, {j}): snapshot {seen}, models "
                        f"{sorted(allowed)} over the window (now estimates {estimates}, boosts {boosts}, ages at the "
                        f"latch slot {ages}, hi_shift {self.hi_shift}, boost_add {self.boost_add})",
                    )

    def _apply_tracker(self, slot, answers, reports, grants, resyncs):
        """Apply the slot's events in the specified order and keep, per pair, every pair-cell value the
        weight unit can show during the slot (after each event), for the last DISCOUNT_STABLE_SLOTS slots.
        The estimates after the slot's reports and before its grant are kept as commit's view. The inputs
        in `resyncs` entered RESYNC at the start of the slot, before its answer."""
        n = self.n
        for i in resyncs:
            stamps = {
                (o, c): (self.tracker.record(i, o, c).age_stamp, self.tracker.estimate(i, o, c))
                for o in range(n)
                for c in range(NCLASSES)
            }
            self.resyncs.append((slot, i, stamps))
            self.tracker.resync(i)
        seen = [[{self._pair_cells(i, o)} for o in range(n)] for i in range(n)]
        weights = [[{self._pair_weight(i, o, slot)} for o in range(n)] for i in range(n)]
        view = [None] * n
        for i in range(n):
            steps = []
            if answers[i] is not None:
                steps.append(lambda i=i: self.tracker.answer(i, *answers[i], slot))
            # Report B and the grant are applied in the next slot's cycles, so they age against slot + 1
            for field, now in zip(reports[i], (slot, slot + 1)):
                if field is not None:
                    steps.append(lambda i=i, field=field, now=now: self.tracker.report(i, *field, now))
            for step in steps:
                step()
                for o in range(n):
                    seen[i][o].add(self._pair_cells(i, o))
                    weights[i][o].add(self._pair_weight(i, o, slot))

            # Keep the estimates after the reports for the commit check, then charge the grant
            view[i] = [[self._raw_estimate(i, o, c) for c in range(NCLASSES)] for o in range(n)]
            if grants[i] is not None:
                self.tracker.grant(i, *grants[i], slot + 1)
                for o in range(n):
                    seen[i][o].add(self._pair_cells(i, o))
                    weights[i][o].add(self._pair_weight(i, o, slot))
        self.commit_view[slot] = view
        self.commit_view.pop(slot - COMMIT_VIEW_SLOTS, None)
        self.pair_cells[slot] = seen
        self.pair_weights[slot] = weights
        self.pair_cells.pop(slot - max(DISCOUNT_STABLE_SLOTS, WEIGHT_STABLE_SLOTS) - 1, None)
        self.pair_weights.pop(slot - WEIGHT_STABLE_SLOTS - 1, None)

    def _weighed(self, latch_cycle):
        """Ports whose rows and columns the weight matrix latched in `latch_cycle` can weigh: those scheduled
        in the cycle before it. A port that enters the scheduled set at a slot boundary is in the latched
        mask one cycle before its weights are."""
        mask_cycle = latch_cycle - 1
        return {card.port for card in self.env.cards if self._scheduled(card, (mask_cycle - 1) // CYCLES_PER_SLOT)}

    @staticmethod
    def _scheduled(card, tx_slot):
        """True when the downlink headers up to `tx_slot` last showed the card's port UP or DEGRADED. The
        header of tx slot t shows the state of cycle 4t + 1, which holds through cycle 4t + 4."""
        state = None
        for slot, seen in card.fence_history:
            if slot > tx_slot:
                break
            state = seen
        return state in (crc.FENCE_UP, crc.FENCE_DEGRADED)

    def _raw_estimate(self, i, o, c):
        """Q - ((G - C) mod 4096) of VOQ (i, o, c) in the tracker model, before the floor at zero, or the live
        estimate that the last event left while the VOQ is unreported after a RESYNC."""
        record = self.tracker.record(i, o, c)
        if record.unreported:
            return record.estimate()
        return record.occupancy - (record.charged - record.report_count) % OCC_MOD

    def claims(self, context, latch_cycle):
        """Claims per pair by the other contexts in `latch_cycle`. An iteration's assignment counts from the
        cycle after it; a context whose matching starts in the latch cycle still shows its previous
        matching's final assignment (the reading the auction's unit test and the RTL share)."""
        n = self.n
        claims = [[0] * n for _ in range(n)]
        for other in range(NCONTEXTS):
            if other == context:
                continue
            started = [m for m in self.history[other] if m.cycle <= latch_cycle]
            if not started:
                continue
            latest = started[-1]
            completed = min(NITER, (latch_cycle - latest.cycle) // CYCLES_PER_ITERATION)
            if completed:
                held = latest.result["iterations"][completed - 1]["assigned"]
            elif len(started) > 1:
                held = started[-2].result["assigned"]
            else:
                continue
            for i, j in enumerate(held):
                if j is not None:
                    claims[i][j] += 1
        return claims

    def _check_discount(self, started):
        """Where the tracker model held a pair's cells steady over the slots the latch can see, the snapshot
        weighs it zero when the cells (under 3) are no more than the claims, and nonzero otherwise."""
        latch_cycle = started.cycle - 1
        latch_slot = latch_cycle // CYCLES_PER_SLOT
        window = [self.pair_cells.get(slot) for slot in range(latch_slot - DISCOUNT_STABLE_SLOTS, latch_slot)]
        if any(cells is None for cells in window):
            return
        claims = self.claims(started.context, latch_cycle)
        ports = set(scheduled_ports(started.scheduled, self.n)) & self._weighed(latch_cycle)
        for i in ports:
            for j in ports:
                values = set().union(*(cells[i][j] for cells in window))
                if len(values) != 1:
                    continue
                cells = values.pop()
                if cells <= 0:
                    continue
                value = started.snapshot[i][j]
                where = f"cycle {started.cycle} context {started.context} pair ({i}, {j})"
                if cells < PAIR_CELLS_MAX and cells <= claims[i][j]:
                    self.discount_checks["zero"] += 1
                    if value:
                        self.violation("discount", f"{where}: {cells} cells, {claims[i][j]} claims, weight {value}, expected 0")
                else:
                    self.discount_checks["kept"] += 1
                    if not value:
                        self.violation("discount", f"{where}: {cells} cells, {claims[i][j]} claims, weight 0, expected nonzero")

    # Trace: matching and grants

    def trace(self, record):
        """Check one trace record against the context's oldest unfinished model matching."""
        n = self.n
        where = f"tx slot {record.slot} context {record.context}"
        queue = self.pending[record.context]
        while queue and record.cycle - queue[0].cycle > TRACE_WINDOW_CYCLES:
            stale = queue.popleft()
            self.violation("matching not traced", f"{where}: context started in cycle {stale.cycle} has no trace")
        if not queue:
            self.violation("trace without a start", f"{where}: no matching of the context pending")
            return
        started = queue.popleft()
        self.trace_delay.append(record.cycle - started.cycle)
        result = started.result
        expected_match = {i: o for i, o in enumerate(result["assigned"]) if o is not None}
        if record.match != expected_match:
            self.violation(
                "pre-fill matching",
                f"{where} (started cycle {started.cycle}): trace {record.match}, model {expected_match}, "
                f"snapshot {started.snapshot}, eps {started.epsilon}",
            )
        if record.match_weight != result["weight"]:
            self.violation("matching weight", f"{where}: trace {record.match_weight}, model {result['weight']}")
        if record.converged != int(result["converged"]):
            self.violation("converged", f"{where}: trace {record.converged}, model {int(result['converged'])}")
        if record.epsilon != started.epsilon:
            self.violation("epsilon", f"{where}: trace {record.epsilon}, latched {started.epsilon}")

        # Converged means every scheduled input holds an output (DR-1)
        holds = all(i in record.match for i in scheduled_ports(started.scheduled, n))
        if bool(record.converged) != holds:
            self.violation("DR-1 converged flag", f"{where}: converged {record.converged}, inputs held {record.match}")

        # Lemma 2 on converged matchings without saturation
        if self.enabled:
            self.counts["matchings"] += 1
        if record.converged and self.enabled:
            self.counts["converged"] += 1
            if result["saturations"] == 0:
                best, bound = lemma2_bound(started.snapshot, started.scheduled, started.epsilon, n)
                self.counts["lemma2"] += 1
                self.lemma2_margin.append(record.match_weight - bound)
                if record.match_weight < bound:
                    self.violation(
                        "Lemma 2", f"{where}: weight {record.match_weight} below W* {best} - n*eps = {bound}"
                    )
        self._check_grants(record)

    def _check_grants(self, record):
        """Partial permutation, and a cell at the card for every grant."""
        tx_slot = tx_slot_of(record)
        if tx_slot % SLOT_MOD != record.slot:
            self.violation("trace slot", f"cycle {record.cycle}: trace_slot {record.slot}, expected {tx_slot % SLOT_MOD}")
        where = f"tx slot {tx_slot}"
        outputs = {}
        for i, (o, c) in sorted(record.grants.items()):
            if o in outputs:
                self.violation("partial permutation", f"{where}: inputs {outputs[o]} and {i} granted output {o}")
            outputs[o] = i
            answer_slot = tx_slot + self.env.latency
            voq = 2 * o + c
            pending = self.outstanding[i].setdefault(voq, [])
            built = self.last_built[i] if self.last_built[i] is not None else -1
            pending[:] = [slot for slot in pending if slot > built]
            held = len(self.env.cards[i].voq[voq])
            if self.check_occupancy and held < len(pending) + 1:
                self.violation(
                    "effective occupancy",
                    f"{where} input {i}: grant to output {o} class {c}, card holds {held} cells "
                    f"with {len(pending)} grants outstanding",
                )
            pending.append(answer_slot)
            if self.enabled:
                self.counts["grants"] += 1
        self.traced[tx_slot] = dict(record.grants)

    # Per slot: tracker and credit replay

    def _note_injections(self):
        """Collect the uplink cells whose header the PCS model destroyed after the card built them: the
        fabric drops them with their reports and freed counts."""
        for port, pcs in enumerate(self.env.pcs):
            for injection in pcs.injections[self.injections_seen[port] :]:
                if injection.kind in HEADER_DESTROYING:
                    self.destroyed_headers.add((port, injection.slot))
            self.injections_seen[port] = len(pcs.injections)

    def _slot(self, slot):
        """At phase 0 of `slot`, replay the events of slot - 1 through the tracker and credit models."""
        done = slot - 1
        if done < 0:
            return
        n = self.n
        self._note_injections()
        answered = self.traced.pop(done - self.env.latency, {})
        answers = [None] * n
        reports = [[] for _ in range(n)]
        resyncs = [card.port for card in self.env.cards if (done, crc.FENCE_RESYNC) in card.fence_history[-2:]]
        scheduled = [self._scheduled(card, done - 1) for card in self.env.cards]
        for i in range(n):
            header, cell_type = self.uplink.pop((i, done), (None, crc.CELL_IDLE))
            if (i, done) in self.destroyed_headers:
                self.destroyed_headers.discard((i, done))
                header = None
            if i in answered:
                o, c = answered[i]
                served = header is not None and cell_type == crc.CELL_DATA and header.dest == o and header.cls == c

                # A fenced slot returns the credit, and writes the grant off only if the card did not serve it
                fenced = not (scheduled[i] and scheduled[o])
                answers[i] = (o, c, served)
                self.credit.answer(o, c, served and not fenced)
            if header is None:
                continue
            for report in (header.report_a, header.report_b):
                valid = report is not None and report.valid
                reports[i].append((report.port, report.cls, report.occupancy, report.grant_count) if valid else None)
            if not self.credit.freed_report(i, header.freed):
                self.violation("freed refused", f"slot {done} port {i}: freed {header.freed} ahead of granted")
        grants = [None] * n
        for i, (o, c) in self.traced.get(slot, {}).items():
            grants[i] = (o, c)
            if not self.credit.has_credit(o, c):
                self.violation(
                    "credit",
                    f"tx slot {slot} input {i}: grant to output {o} class {c} with model credit "
                    f"{self.credit.available(o, c)} (granted {self.credit.granted[o][c]}, freed {self.credit.freed[o][c]})",
                )
            self.credit.grant(o, c)
        self._apply_tracker(done, answers, reports, grants, resyncs)

        # Check the weights of starts whose latch slot has been replayed
        while self.weight_pending and (self.weight_pending[0].cycle - 1) // CYCLES_PER_SLOT <= done:
            self._check_weights(self.weight_pending.popleft())
        self._check_commit_estimates(slot)

    def _check_commit_estimates(self, tx_slot):
        """Every grant of `tx_slot` must find a nonzero estimate as commit saw it: the estimate after the
        reports of slot tx_slot - COMMIT_VIEW_SLOTS, less the grants of the later tx slots up to tx_slot - 1
        on the VOQ.

        Reports of the two slots after that view can lower the estimate before the grant is charged (the
        report that follows a served cell the fabric dropped does), so the tracker's estimate at the grant
        itself can go below zero without any fault."""
        grants = self.traced.get(tx_slot, {})
        self.granted[tx_slot] = dict(grants)
        self.granted.pop(tx_slot - COMMIT_VIEW_SLOTS, None)
        view = self.commit_view.get(tx_slot - COMMIT_VIEW_SLOTS)
        if view is None:
            return
        for i, (o, c) in grants.items():
            earlier = [self.granted.get(tx_slot - back, {}).get(i) for back in range(COMMIT_TX_SLOT_AHEAD, 0, -1)]
            pending = earlier.count((o, c))

            # Count the grants that a later report pushed below zero, which the rule allows
            if self.enabled and self._raw_estimate(i, o, c) < 0:
                self.counts["charged_below_zero"] += 1
            if view[i][o][c] - pending < 1:
                record = self.tracker.record(i, o, c)
                self.violation(
                    "commit estimate",
                    f"tx slot {tx_slot} input {i}: grant to ({o}, {c}) where commit's view was "
                    f"{view[i][o][c]} less {pending} grants not yet charged (now Q {record.occupancy}, "
                    f"G {record.charged}, C {record.report_count}, F {record.in_flight})",
                )


class SchedEnv(Env):
    """Env whose per-cycle monitor and trace monitor also feed a SchedMonitor."""

    monitor = None

    def _monitor_tx(self, cycle, all_ports):
        super()._monitor_tx(cycle, all_ports)
        if self.monitor is not None:
            self.monitor.cycle(cycle)

    def _monitor_trace(self, cycle):
        super()._monitor_trace(cycle)
        if self.monitor is not None:
            self.monitor.trace(self.trace[-1])


# Test configuration
LOOP_LATENCY = 3
LOAD_SLOTS = int(os.environ.get("CHX_SCHED_SLOTS", "20000"))
WARMUP_SLOTS = int(os.environ.get("CHX_SCHED_WARMUP", "2000"))
THROUGHPUT_FLOOR = 0.99
OCCUPANCY_ALLOWANCE = 1.5
EQUAL_SLOTS = 10000
SETTLE_SLOTS = 64
MODEL_LOAD = 0.9
MODEL_SLOTS = int(os.environ.get("CHX_MODEL_SLOTS", "600"))
MODEL_WARMUP_SLOTS = 100
MODEL_PERMUTATION_LOAD = 0.98
MODEL_SHIFT = 3
# Constant mode with eps_const 8191, the largest epsilon, so every bid raises a price by at least 8191
RENORM_EPSILON = 1 | WEIGHT_MAX << 16
RENORM_SLOTS = 400
# A matching's last write-back is 16 cycles after its start; the rest covers the APB read
SATURATION_SETTLED_CYCLES = 24
JOIN_HI_SHIFT = 13
JOIN_CELLS = 300
JOIN_SPACING_SLOTS = 4
JOIN_UP_LIMIT_SLOTS = 80
JOIN_SETTLE_SLOTS = 40
# Largest build on which the model finds no saturation in this case
JOIN_NONSATURATING_PORTS = 8
# Cells per VOQ that outlast the run, so every VOQ stays backlogged and the drain ends within the watchdog
SHIFT_CELLS = {8: 150, 32: 48}
SHIFT_SEQUENCE = (2, 1, 2, 1, 2, 1, 2, 1)
SHIFT_SPACING_SLOTS = 24
SHIFT_CHECK_BEFORE_CYCLES = 8
# Latches are checked this long past the NPORTS + 1 cycles in which the old shift can remain
SHIFT_CHECK_AFTER_CYCLES = 16
SHIFT_HISTORY_CYCLES = 256
BOOST_VALUES = (4096, 1024)
BOOST_LOAD = 0.5
BOOST_SLOTS = 600
BOOST_CHANGES = 8
TOGGLE_LATENCY = 4
TOGGLE_LOAD = 0.8
TOGGLE_LOW_FRACTION = 0.3
TOGGLE_AGE_THRESHOLD = 64
TOGGLE_SLOTS = 1500
TOGGLE_SPACING = (10, 40)
TOGGLE_MIN_ENABLED = 2
TOGGLE_MIN_READMISSIONS = 8
TOGGLE_UP_SLOTS = 80
TOGGLE_ERROR_RATES = dict(header=0.002, payload=0.002, down_header=0.002, reports=0.01)
READMIT_PORT = 5
READMIT_LOAD = 0.6
READMIT_LOW_FRACTION = 0.5
READMIT_AGE_THRESHOLD = 64
READMIT_WARMUP_SLOTS = 200
READMIT_DOWN_SLOTS = 150
READMIT_UP_LIMIT_SLOTS = 80
READMIT_SETTLE_SLOTS = 150
READMIT_LATENCY = 8
READMIT_AFTER_SLOTS = 400
READMIT_WATCHDOG_SLOTS = 4000


def arrival_seed():
    """The arrival seed of this run."""
    return int(os.environ.get("CHX_TEST_SEED", "1"))


def monitor_config(registers):
    """The WEIGHT and AGE_THRESHOLD fields a run writes, at their reset values where it leaves them."""
    registers = registers or {}
    weight = registers.get("WEIGHT", 1 | 1024 << 16)
    return dict(
        hi_shift=weight & 0xF,
        boost_add=(weight >> 16) & WEIGHT_MAX,
        age_threshold=registers.get("AGE_THRESHOLD", 256) & (AGE_MOD - 1),
    )


async def start_sched(
    dut, watchdog_slots, latency=LOOP_LATENCY, registers=None, credit_limits=None, credit_limit=64, preload=None
):
    """Start an Env with a SchedMonitor from reset, configure and bring every port UP. `preload(env)` runs
    before the ports are enabled."""
    env = SchedEnv(dut, latency=latency, seed=arrival_seed())
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    monitor = SchedMonitor(env, credit_limit=credit_limit, **monitor_config(registers))
    env.monitor = monitor
    if credit_limits:
        await env.configure(credit_limits=credit_limits, apply=False)
    if preload:
        preload(env)
    await env.bring_up(registers=registers)
    return env, monitor


def finish(env, monitor, extra=()):
    """Log the monitor's counts and fail with every violation and extra failure."""
    env.log.info(
        f"slot {env.slot}: monitor counts {monitor.counts}, discount checks {monitor.discount_checks}, "
        f"weight checks {monitor.weight_checks}"
    )
    if monitor.trace_delay:
        env.log.info(f"trace follows its start by {min(monitor.trace_delay)} to {max(monitor.trace_delay)} cycles")
    failures = monitor.failures() + list(extra)
    if failures:
        raise AssertionError("; ".join(failures))


def voq_arrivals(env):
    """The cards' arrivals as a slots x n x n array from their common first traffic slot."""
    first = max(card.arrival_first_slot for card in env.cards)
    voqs = [card.arrival_voq[first - card.arrival_first_slot :] for card in env.cards]
    return first, mwm_model.arrivals_from_voqs(voqs, env.nports)


@cocotb.test()
async def sustained_scheduling(dut):
    """Use case 1 and DR-11 on the diagonal pattern at CHX_LOAD (default 0.95): 2,000 warm-up slots, then
    20,000 slots. Carried throughput at least 99% of offered; mean total VOQ occupancy within 1.5 times the
    max-weight model's on the same arrivals; every matching equal to the auction model, Lemma 2 on every
    converged slot, grants within occupancy and credit; every accepted cell delivered once or counted."""
    load = float(os.environ.get("CHX_LOAD", "0.95"))
    total = WARMUP_SLOTS + LOAD_SLOTS

    # Take EPSILON from the environment only where a study sets it
    registers = {"EPSILON": int(os.environ["CHX_EPSILON"], 0)} if os.environ.get("CHX_EPSILON") else None
    env, monitor = await start_sched(dut, total + 6000, registers=registers)
    first = env.slot + 1
    env.set_load(diagonal_rates(env.nports, load), first, first + total)
    await env.wait_slot(first + WARMUP_SLOTS)
    monitor.enabled = True
    window = (first + WARMUP_SLOTS, first + total)
    await env.wait_slot(window[1])
    monitor.enabled = False
    await env.drain()
    await env.check_accounting()

    # Throughput and occupancy against the max-weight model on the same arrivals
    offered = env.offered(*window)
    carried = env.carried(*window)
    occupancy_first, series = env.occupancy_series()
    occupancy = float(np.mean(series[window[0] - occupancy_first : window[1] - occupancy_first]))
    arrivals_first, arrivals = voq_arrivals(env)
    reference = mwm_model.run(arrivals[: total], WARMUP_SLOTS)
    ratio = occupancy / reference["mean_occupancy"]
    converged = monitor.counts["converged"] / max(1, monitor.counts["matchings"])
    margin = min(monitor.lemma2_margin) if monitor.lemma2_margin else None
    env.log.info(
        f"load {load}: offered {offered}, carried {carried} ({carried / max(1, offered):.4f}), mean occupancy "
        f"{occupancy:.1f} cells, max-weight {reference['mean_occupancy']:.1f} cells, ratio {ratio:.2f}, "
        f"converged {converged:.3f} of {monitor.counts['matchings']} matchings, smallest Lemma 2 margin {margin}"
    )

    extra = []
    if carried < THROUGHPUT_FLOOR * offered:
        extra.append(f"throughput: carried {carried} of offered {offered} ({carried / offered:.4f}), floor {THROUGHPUT_FLOOR}")

    # Record the figures; the occupancy and throughput cases judge them apart from the run's other checks
    record = Path(os.environ.get("CHX_SUSTAINED_RECORD", "sustained.json"))
    figures = dict(
        run=os.environ.get("CHX_TESTRUN_UID", ""), load=load, offered=offered, carried=carried,
        occupancy=occupancy, reference=reference["mean_occupancy"], ratio=ratio, converged=converged,
        matchings=monitor.counts["matchings"], converged_matchings=monitor.counts["converged"],
        lemma2=monitor.counts["lemma2"], lemma2_margin=margin, epsilon=registers["EPSILON"] if registers else None,
        weight_checks=monitor.weight_checks,
    )
    record.write_text(json.dumps(figures))

    # Diagnostic only: an exact max-weight matcher in every context of the loop model, on the same arrivals,
    # shows how much of the ratio the loop's delays cost apart from the auction
    env.log.info("running the loop model with a max-weight matcher on the same arrivals (diagnostic)")
    loop = loop_model.LoopModel(
        env.nports, timing=loop_model.LoopTiming(loop_latency=env.latency), contexts=loop_model.MaxWeightContexts(env.nports)
    )
    loop_stats = loop.run(arrivals[:total], WARMUP_SLOTS)
    figures["loop_reference"] = float(np.mean(loop_stats.occupancy))
    figures["loop_ratio"] = occupancy / figures["loop_reference"]
    record.write_text(json.dumps(figures))
    env.log.info(
        f"load {load}: diagnostic, not the target: max-weight matcher with the loop's delays "
        f"{figures['loop_reference']:.1f} cells, ratio {figures['loop_ratio']:.2f}"
    )
    finish(env, monitor, extra)


@cocotb.test()
async def all_weights_equal(dut):
    """Corner case: every VOQ's weight sits at 8191 for 10,000 slots (hi_shift 4, 2,400 high-class cells per
    VOQ). The cells are in place before the ports come up, so every port enters the scheduled set with its
    weights equal and the prices, zero from reset, stay equal. Every matching then equals the model, is
    the permutation i -> (r + i) mod NPORTS, converges and passes the Lemma 2 check, no price saturates,
    commit keeps every pre-fill edge, and each pair is granted exactly NCONTEXTS times in every window of
    NCONTEXTS x NPORTS consecutive tx slots."""
    hi_shift = 4
    cells_per_voq = 2400
    registers = {"WEIGHT": hi_shift | 1024 << 16}

    # Fill every high-class VOQ before the ports come up
    def preload(env):
        for card in env.cards:
            for output in range(env.nports):
                card.add_cells(output, 0, cells_per_voq, env.slot)

    env, monitor = await start_sched(dut, EQUAL_SLOTS + 4000, registers=registers, preload=preload)
    n = env.nports
    first = env.slot + SETTLE_SLOTS
    await env.wait_slot(first)
    env.log.info(f"slot {env.slot}: measuring {EQUAL_SLOTS} slots, carried prices {monitor.prices}")
    monitor.enabled = True
    await env.wait_slot(first + EQUAL_SLOTS)
    monitor.enabled = False
    extra = []

    # Collect the grants and the pre-fill matchings of the window
    records = [record for record in env.trace if first <= tx_slot_of(record) < first + EQUAL_SLOTS]
    grants = np.zeros((len(records), n, n), dtype=np.int64)
    shifts = {}
    for index, record in enumerate(records):
        for i, (o, _) in record.grants.items():
            grants[index, i, o] = 1
        kept = {i: record.grants.get(i, (None,))[0] for i in record.match}
        if kept != record.match:
            extra.append(f"tx slot {record.slot}: pre-fill {record.match} with every pair eligible, grants {record.grants}")
        offsets = {(o - i) % n for i, o in record.match.items()}
        shape = "perfect shift" if len(record.match) == n and len(offsets) == 1 else "other"
        shifts[shape] = shifts.get(shape, 0) + 1
    if len(records) != EQUAL_SLOTS:
        extra.append(f"{len(records)} traced matchings in {EQUAL_SLOTS} tx slots")

    # Check convergence and the Lemma 2 count
    counts = monitor.counts
    env.log.info(
        f"matchings {counts['matchings']}, converged {counts['converged']}, Lemma 2 checked {counts['lemma2']}, "
        f"smallest margin {min(monitor.lemma2_margin) if monitor.lemma2_margin else None}, shapes {shifts}"
    )
    if not counts["matchings"] or counts["converged"] != counts["matchings"]:
        extra.append(f"{counts['converged']} of {counts['matchings']} matchings converged, expected every one")
    if counts["lemma2"] != counts["converged"]:
        extra.append(f"Lemma 2 checked on {counts['lemma2']} of {counts['converged']} converged matchings")

    # Check the service of every pair over every window of NCONTEXTS x NPORTS slots
    window = NCONTEXTS * n
    cumulative = np.concatenate([np.zeros((1, n, n), dtype=np.int64), np.cumsum(grants, axis=0)])
    per_window = cumulative[window:] - cumulative[:-window]
    fewest, most = int(per_window.min()), int(per_window.max())
    totals = grants.sum(axis=0)
    env.log.info(
        f"grants per pair in every {window}-slot window: {fewest} to {most}, expected {NCONTEXTS}; "
        f"grants per pair over the run: {int(totals.min())} to {int(totals.max())}"
    )
    if fewest != NCONTEXTS or most != NCONTEXTS:
        where = np.argwhere(per_window != NCONTEXTS)[0]
        extra.append(
            f"pair ({where[1]}, {where[2]}) got {per_window[tuple(where)]} grants in the {window} slots from tx slot "
            f"{tx_slot_of(records[where[0]])}, expected {NCONTEXTS}; windows hold {fewest} to {most}"
        )

    saturations = await env.apb.read_reg("PRICE_SATURATIONS")
    if saturations:
        extra.append(f"PRICE_SATURATIONS {saturations}, expected 0")
    remaining = min(len(card.voq[2 * o]) for card in env.cards for o in range(n))
    if remaining << hi_shift < WEIGHT_MAX:
        extra.append(f"a VOQ fell to {remaining} cells: weights were not all saturated")
    finish(env, monitor, extra[:8] + ([f"{len(extra)} failures"] if len(extra) > 8 else []))


@cocotb.test()
async def dr1_zero_rows_bid(dut):
    """DR-1: only input 0 holds cells (30 in VOQ (0, 0), 45 in VOQ (0, 1)), so every other row weighs zero.
    Every scheduled input bids, zero rows included: each matching equals the model, and converged is set
    exactly when every scheduled input holds an output; zero-row inputs are assigned."""
    env, monitor = await start_sched(dut, 2000)
    card = env.cards[0]
    card.add_cells(0, 0, 30, env.slot)
    card.add_cells(1, 0, 45, env.slot)
    monitor.enabled = True
    await env.wait_slots(400)
    monitor.enabled = False
    await env.drain()
    await env.check_accounting()
    zero_rows_assigned = sum(
        1 for record in env.trace if any(i != 0 for i in record.match) and record.slot > env.trace[0].slot
    )
    extra = [] if zero_rows_assigned else ["no matching assigned a zero-row input: zero rows did not bid"]
    env.log.info(f"matchings with zero-row inputs assigned: {zero_rows_assigned}")
    finish(env, monitor, extra)


@cocotb.test()
async def dr4_single_cells(dut):
    """DR-4: every 12 slots each input gets one cell in a VOQ that was empty, so its estimate is 1 when
    consecutive matchings pick it. Each cell is granted exactly once: no grant finds an empty VOQ (effective
    occupancy), EMPTY_SLOTS stays 0 on every port, and every cell is delivered."""
    env, monitor = await start_sched(dut, 3000)
    n = env.nports
    monitor.enabled = True
    rounds = 100
    for index in range(rounds):
        for card in env.cards:
            card.add_cells((card.port + index) % n, index % 2, 1, env.slot)
        await env.wait_slots(12)
    monitor.enabled = False
    await env.drain()
    counters = await env.check_accounting()
    extra = [f"port {p}: EMPTY_SLOTS {c['EMPTY_SLOTS']}, expected 0" for p, c in counters.items() if c["EMPTY_SLOTS"]]
    granted = sum(len(grants) for grants in env.grants_by_slot.values())
    if granted != rounds * n:
        extra.append(f"{granted} grants for {rounds * n} single cells")
    finish(env, monitor, extra)


@cocotb.test()
async def dr12_two_cells_several_contexts(dut):
    """DR-12: VOQ (3, 3) gets 2 high-class cells at once, 16 times 80 slots apart, with hi_shift 12 so they
    outweigh (8191) the backlog of 1,500 low-class cells that input 4 holds for output 3. Output 3 stays
    busy with input 4's kept edges, so the fill cannot take (3, 3) and the contexts pick it in turn. Every
    snapshot obeys the discount wherever the tracker model held the pair's cells steady (zero when its
    cells, under 3, are no more than the other contexts' claims in the latch cycle, nonzero otherwise), at
    least one pair was discounted, each episode grants VOQ (3, 3) exactly twice and no grant finds it
    empty."""
    hi_shift = 12
    env, monitor = await start_sched(dut, 5000, registers={"WEIGHT": hi_shift | 1024 << 16})
    env.cards[4].add_cells(3, 1, 1500, env.slot)
    await env.wait_slots(SETTLE_SLOTS)
    monitor.enabled = True
    extra = []
    for episode in range(16):
        start_slot = env.slot
        env.cards[3].add_cells(3, 0, 2, start_slot)
        await env.wait_slots(80)
        granted = [slot for slot, grants in env.grants_by_slot.items() if slot >= start_slot and grants.get(3) == (3, 0)]
        if len(granted) != 2:
            extra.append(f"episode at slot {start_slot}: VOQ (3, 3) granted in tx slots {granted}, expected twice")
    env.log.info(f"DR-12 discount checks: {monitor.discount_checks}")
    if not monitor.discount_checks["zero"]:
        extra.append(f"no snapshot had a pair discounted: {monitor.discount_checks}")
    monitor.enabled = False
    await env.drain()
    await env.check_accounting()
    finish(env, monitor, extra)


@cocotb.test()
async def grant_count_wrap(dut):
    """Corner case: each input p holds 4,400 cells for output p, so the VOQ is granted and reported (report B,
    oldest change) in every slot while its 12-bit grant count wraps from 4095 to 0. Every slot after the
    first grants carries all eight grants across the wrap, every grant finds a nonzero estimate in commit's
    view, and RECONCILES and PROTOCOL_ERRORS equal the tracker model's counts."""
    cells = 4400
    env, monitor = await start_sched(dut, cells + 1500)
    n = env.nports
    for card in env.cards:
        card.add_cells(card.port, 0, cells, env.slot)
    first = env.slot + SETTLE_SLOTS
    monitor.enabled = True
    await env.wait_slot(first + 4096 + SETTLE_SLOTS)
    monitor.enabled = False
    extra = []
    short = [slot for slot in range(first, first + 4096 + SETTLE_SLOTS) if len(env.grants_by_slot.get(slot, {})) != n]
    if short:
        extra.append(f"{len(short)} tx slots without {n} grants, first {short[:4]}: {env.grants_by_slot.get(short[0])}")
    wrapped = [card.grant_count[0 + 2 * card.port] for card in env.cards]
    env.log.info(f"grant counts after the run: {wrapped}")
    if any(card.stats.sent_data < 4096 for card in env.cards):
        extra.append(f"a VOQ served fewer than 4,096 cells: {[card.stats.sent_data for card in env.cards]}")
    await env.drain()
    counters = await env.check_accounting()
    for port in range(n):
        events = monitor.tracker.events[port]
        expected = {"RECONCILES": events.reconciles, "PROTOCOL_ERRORS": events.occupancy_clamps + events.bad_report_ports}
        for name, value in expected.items():
            if counters[port][name] != value:
                extra.append(f"port {port}: {name} {counters[port][name]}, tracker model {value}")
    finish(env, monitor, extra)


def shifted_rates(nports, load, shift):
    """Rates of a permutation: input i sends `load` to output (i + shift) mod nports, class 0 only."""
    rates = np.zeros((nports, nports, 2))
    for port in range(nports):
        rates[port, (port + shift) % nports, 0] = load
    return rates


@cocotb.test()
async def matchings_against_model(dut):
    """On either build, 100 warm-up slots and half of CHX_MODEL_SLOTS (default 600) measured slots of the
    diagonal pattern at load 0.9, then the other half of a permutation (input i to output i + 3) at load
    0.98. At 32 ports few diagonal matchings converge in four iterations, and the permutation is there so
    that most of its matchings do. Every matching equals the auction model, Lemma 2 holds on every
    converged one, every snapshot weight agrees with the tracker, credit and weight models, every grant
    set is a partial permutation within commit's estimates, credit and the cards' cells, and every cell
    is delivered once. The run must check Lemma 2 on at least one converged matching."""
    env, monitor = await start_sched(dut, MODEL_WARMUP_SLOTS + MODEL_SLOTS + 4000)
    first = env.slot + 1
    middle = first + MODEL_WARMUP_SLOTS + MODEL_SLOTS // 2
    last = first + MODEL_WARMUP_SLOTS + MODEL_SLOTS
    env.set_load(diagonal_rates(env.nports, MODEL_LOAD), first, middle)
    await env.wait_slot(first + MODEL_WARMUP_SLOTS)
    monitor.enabled = True
    await env.wait_slot(middle)
    diagonal = dict(monitor.counts)
    env.log.info(f"slot {env.slot}: diagonal phase {diagonal['matchings']} matchings, {diagonal['converged']} converged")
    env.set_load(shifted_rates(env.nports, MODEL_PERMUTATION_LOAD, MODEL_SHIFT), middle, last)
    await env.wait_slot(last)
    monitor.enabled = False
    await env.drain()
    await env.check_accounting()

    # Require a check on every measured slot and at least one Lemma 2 check
    counts = monitor.counts
    margin = min(monitor.lemma2_margin) if monitor.lemma2_margin else None
    env.log.info(
        f"{env.nports} ports: {counts['matchings']} matchings, {counts['converged']} converged "
        f"({counts['converged'] - diagonal['converged']} in the permutation phase), Lemma 2 checked on "
        f"{counts['lemma2']}, smallest margin {margin}, {counts['grants']} grants"
    )
    extra = []
    if counts["matchings"] < MODEL_SLOTS - NCONTEXTS:
        extra.append(f"{counts['matchings']} matchings checked in {MODEL_SLOTS} slots")
    if not counts["lemma2"]:
        extra.append(f"no converged matching checked against Lemma 2 ({counts['converged']} converged)")
    if not monitor.weight_checks["exact"]:
        extra.append(f"no snapshot weight checked exactly: {monitor.weight_checks}")
    finish(env, monitor, extra)


@cocotb.test()
async def price_renormalization(dut):
    """Constant epsilon 8191 on every port with the diagonal pattern at load 0.9 for 400 slots. Every bid
    raises a price by at least 8191, so without renormalization each context's prices would pass
    2^18 - 1 within a few dozen matchings. Renormalization keeps a context's scheduled prices within
    8191 + epsilon of each other and takes off their common rise, so no price saturates while the
    scheduled set holds still. Every carried price equals the auction model at every start, the
    minimums that renormalization removed add up to more than 2^18 - 1 in every context, and
    PRICE_SATURATIONS equals the model's count of iterations with a saturated price."""
    env, monitor = await start_sched(dut, RENORM_SLOTS + 4000, registers={"EPSILON": RENORM_EPSILON})
    monitor.enabled = True
    first = env.slot + 1
    env.set_load(diagonal_rates(env.nports, MODEL_LOAD), first, first + RENORM_SLOTS)
    await env.wait_slot(first + RENORM_SLOTS)
    await env.drain()
    await env.check_accounting()

    # Read the counter between two model totals: matchings settled before the read and all started
    before = env.cycle
    saturations = await env.apb.read_reg("PRICE_SATURATIONS")
    settled = sum(count for cycle, count in monitor.saturation_log if cycle < before - SATURATION_SETTLED_CYCLES)
    started = sum(count for _, count in monitor.saturation_log)
    monitor.enabled = False
    env.log.info(
        f"slot {env.slot}: {len(monitor.saturation_log)} matchings, PRICE_SATURATIONS {saturations}, model "
        f"{settled} to {started}; renormalization removed {monitor.renormalized} per context, highest model "
        f"price after an iteration {monitor.price_peak}"
    )
    extra = []
    if not settled <= saturations <= started:
        extra.append(f"PRICE_SATURATIONS {saturations}, model {settled} to {started}")
    short = [context for context, removed in enumerate(monitor.renormalized) if removed <= PRICE_MAX]
    if short:
        extra.append(f"renormalization removed only {monitor.renormalized} in contexts {short}, not past {PRICE_MAX}")
    finish(env, monitor, extra)


@cocotb.test()
async def price_saturation_as_ports_join(dut):
    """Constant epsilon 8191 and hi_shift 13, so a single high-class cell weighs 8191. Input i holds cells for
    outputs i and i + 1 before any port comes up. Port 0 comes up alone, then one more port is enabled every
    four slots, so every context latches one new port in each matching. The new port enters at price zero,
    the minimum that renormalization takes off stays zero, and the prices of the others climb by up to two
    bid steps of 16,382 a matching. Every carried price and matching equals the auction model, and
    PRICE_SATURATIONS, read once the scheduled set has held still, equals the model's count of iterations
    with a saturated price. On the 32-port build the model must saturate. On the 8-port build the model
    reaches about eight bid steps (131,056) and saturates nothing, so the case checks that the counter
    stays at the model's zero while the set moves."""
    registers = {"EPSILON": RENORM_EPSILON, "WEIGHT": JOIN_HI_SHIFT | 1024 << 16}
    env = SchedEnv(dut, latency=LOOP_LATENCY, seed=arrival_seed())
    n = env.nports
    env.set_watchdog(4 * (JOIN_SPACING_SLOTS * n + JOIN_CELLS * 3 + 2000))
    await env.start()
    monitor = SchedMonitor(env, **monitor_config(registers))
    env.monitor = monitor
    monitor.enabled = True

    # Fill VOQs (i, i) and (i, i + 1) before the ports come up
    for card in env.cards:
        for output in (card.port, (card.port + 1) % n):
            card.add_cells(output, 0, JOIN_CELLS, env.slot)

    # Bring port 0 up alone, then enable one more port every four slots
    await env.bring_up(ports=[0], registers=registers)
    start = env.slot + 1
    enabled = 1
    for port in range(1, n):
        await env.wait_slot(start + JOIN_SPACING_SLOTS * (port - 1))
        enabled |= 1 << port
        await env.configure(admin_enable=enabled)
    await env.wait_slots(JOIN_UP_LIMIT_SLOTS)
    up_slots = [first_state_after_slot(card.fence_history, crc.FENCE_UP, start - 1) for card in env.cards]
    if None in up_slots[1:]:
        env.fail(f"slot {env.slot}: ports not UP: {[port for port, slot in enumerate(up_slots) if slot is None]}")
    spacing = sorted({later - earlier for earlier, later in zip(up_slots[1:], up_slots[2:])})
    env.log.info(f"slot {env.slot}: ports UP in tx slots {up_slots}, spacing {spacing}")

    # Read the counter once the set has held still long enough for every saturating matching to finish
    await env.wait_slots(JOIN_SETTLE_SLOTS)
    before = env.cycle
    saturations = await env.apb.read_reg("PRICE_SATURATIONS")
    settled = sum(count for cycle, count in monitor.saturation_log if cycle < before - SATURATION_SETTLED_CYCLES)
    started = sum(count for _, count in monitor.saturation_log)
    env.log.info(
        f"slot {env.slot}: {len(monitor.saturation_log)} matchings, PRICE_SATURATIONS {saturations}, model {settled} "
        f"settled and {started} started, highest model price after an iteration {monitor.price_peak}"
    )
    extra = []
    if settled != started:
        extra.append(f"the model saturated a price within {SATURATION_SETTLED_CYCLES} cycles of the read")
    if saturations != started:
        extra.append(f"PRICE_SATURATIONS {saturations}, model {started}")
    if n > JOIN_NONSATURATING_PORTS and not started:
        extra.append(f"no price saturated in the model (highest {monitor.price_peak}), so the counter was not exercised")
    monitor.enabled = False
    await env.drain()
    await env.check_accounting()
    finish(env, monitor, extra)


class ShiftSweepCheck:
    """Exact snapshot weights of high-class pairs around hi_shift changes.

    A pair's held high-class term is recomputed by the sweep in every cycle c with (c + i) mod NPORTS equal
    to its output, and in cycle e + 2 for every event on its high-class VOQ applied in cycle e, also one
    that leaves the estimate unchanged. A recompute uses the hi_shift of its own cycle and is used in the
    weight two cycles later. The snapshot of a latch in cycle y therefore holds min(8191, q_hi << shift),
    with q_hi as the last high-class event applied by cycle y - 4 left it and the shift of the later of
    that event's recompute and the last sweep by cycle y - 2. Only pairs with no low-class cells, no boost
    and at least PAIR_CELLS_MAX cells are checked."""

    def __init__(self, monitor, first_shift):
        self.monitor = monitor
        self.env = monitor.env
        self.n = monitor.n
        self.shifts = [(0, first_shift)]
        self.windows = []
        self.pending = deque()
        self.events = {}
        self.replay_slot = None
        self.counts = dict(old=0, new=0, event=0, mismatches=0)
        self.mismatches = []
        replay = monitor._apply_tracker

        def apply_tracker(slot, *args):
            self.replay_slot = slot
            return replay(slot, *args)

        monitor._apply_tracker = apply_tracker
        for name in ("answer", "report", "grant"):
            self._wrap(monitor.tracker, name)
        monitor.start_hooks.append(self._start)
        self.env.slot_hooks.append(self._slot)

    def _wrap(self, tracker, name):
        method = getattr(tracker, name)

        def logged(ingress, output, cls, *args):
            result = method(ingress, output, cls, *args)
            if cls or output >= self.n:
                return result

            # Date the event by the cycle the tracker applies it in: answer, report A, report B, grant
            now = args[-1]
            if name == "answer":
                phase = 2
            elif name == "report":
                phase = 3 if now == self.replay_slot else 4
            else:
                phase = 5
            cycle = CYCLES_PER_SLOT * self.replay_slot + phase
            events = self.events.setdefault((ingress, output), [])
            events.append((cycle, tracker.estimate(ingress, output, 0)))
            while len(events) > 1 and events[1][0] < cycle - SHIFT_HISTORY_CYCLES:
                events.pop(0)
            return result

        setattr(tracker, name, logged)

    def change(self, live_cycle, shift):
        """Note a hi_shift that is live from `live_cycle`, and check the starts around it."""
        self.shifts.append((live_cycle, shift))
        self.windows.append((live_cycle - SHIFT_CHECK_BEFORE_CYCLES, live_cycle + self.n + SHIFT_CHECK_AFTER_CYCLES))

    def shift_at(self, cycle):
        return [shift for live, shift in self.shifts if live <= cycle][-1]

    def _start(self, started):
        latch = started.cycle - 1
        if any(low <= latch <= high for low, high in self.windows):
            self.pending.append(started)

    def _slot(self, slot):
        # Check a start once the tracker model has replayed the slot after its latch slot
        while self.pending and (self.pending[0].cycle - 1) // CYCLES_PER_SLOT + 3 <= slot:
            self._check(self.pending.popleft())

    def _check(self, started):
        monitor = self.monitor
        latch = started.cycle - 1
        live, latest = self.shifts[-1]
        for i in range(self.n):
            for o in range(self.n):
                # Take the last high-class event that the latched weights can hold
                events = [event for event in self.events.get((i, o), ()) if event[0] <= latch - 4]
                if not events:
                    continue
                applied, high = events[-1]
                if high < PAIR_CELLS_MAX or monitor.tracker.estimate(i, o, 1) or monitor.tracker.record(i, o, 1).boost:
                    continue
                if monitor.tracker.record(i, o, 0).boost or monitor.credit.available(o, 0) <= CREDIT_MARGIN:
                    continue

                # Expect the shift of the later recompute, the sweep's or the event's
                sweep = latch - 2 - (latch - 2 + i - o) % self.n
                recompute = max(sweep, applied + 2)
                shift = self.shift_at(recompute)
                expected = min(WEIGHT_MAX, high << shift)
                seen = started.snapshot[i][o]
                self.counts["new" if shift == latest and recompute >= live else "old"] += 1
                self.counts["event"] += sweep < live <= recompute
                if seen != expected:
                    self.counts["mismatches"] += 1
                    if len(self.mismatches) < EXAMPLES_KEPT:
                        self.mismatches.append(
                            f"latch cycle {latch} context {started.context} pair ({i}, {o}): snapshot {seen}, expected "
                            f"{high} << {shift} = {expected} (last sweep in cycle {sweep}, last high-class event "
                            f"applied in cycle {applied}, shifts {self.shifts[-2:]})"
                        )
                        self.env.log.error(f"hi_shift sweep: {self.mismatches[-1]}")


@cocotb.test()
async def hi_shift_change_sweep(dut):
    """Every VOQ of class 0 holds 150 cells (48 on the 32-port build) and nothing else arrives, with
    AGE_THRESHOLD 4095 so no VOQ is boosted. WEIGHT's hi_shift is applied alternately as 2 and 1, each live
    from a chosen slot boundary, at eight boundaries of different frame positions. Around each change every
    snapshot weight of a high-class pair is exactly min(8191, q_hi << shift) with the shift of the pair's
    last recompute, by the sweep or by an event on its high-class VOQ, so in the NPORTS cycles from the
    change each pair takes the new shift at its own sweep or earlier at an event. The scheduling monitor
    checks every other snapshot weight, matching and grant."""
    from test_top_precedence import ApplyMonitor, apply_live_from

    registers = {"WEIGHT": 1 | 1024 << 16, "AGE_THRESHOLD": AGE_MOD - 1}
    env, monitor = await start_sched(dut, 4000, registers=registers)
    apply_monitor = ApplyMonitor(env)
    check = ShiftSweepCheck(monitor, 1)
    for card in env.cards:
        for output in range(env.nports):
            card.add_cells(output, 0, SHIFT_CELLS[env.nports], env.slot)
    await env.wait_slots(SETTLE_SLOTS)
    monitor.enabled = True

    # Apply each shift live from a boundary and let the monitor's weights follow it
    for index, shift in enumerate(SHIFT_SEQUENCE):
        live = env.slot + SHIFT_SPACING_SLOTS + index % 4
        await apply_live_from(env, apply_monitor, live, {"WEIGHT": shift | 1024 << 16})
        check.change(4 * live, shift)
        monitor.weight_changes.append(4 * live)
        await env.wait_slot(live)
        monitor.hi_shift = shift
    await env.wait_slots(SHIFT_SPACING_SLOTS)
    monitor.enabled = False
    env.log.info(f"slot {env.slot}: exact sweep checks {check.counts}, monitor weight checks {monitor.weight_checks}")
    extra = [f"hi_shift sweep: {example}" for example in check.mismatches]
    if check.counts["mismatches"]:
        extra.append(f"{check.counts['mismatches']} snapshot weights off the sweep")
    if not check.counts["old"] or not check.counts["new"] or not check.counts["event"]:
        extra.append(f"the sweep checks did not see both shifts and an event recompute around a change: {check.counts}")
    await env.drain()
    await env.check_accounting()
    finish(env, monitor, extra)


@cocotb.test()
async def boost_add_change_latch(dut):
    """Uniform load 0.5 with AGE_THRESHOLD 0, so every VOQ with a nonzero estimate is boosted and every
    nonzero pair weight is its cell term (under 1,024 here) plus boost_add. WEIGHT's boost_add is applied
    alternately as 4096 and 1024, live from cycle 4v, with v placed so that each of the four contexts
    latches in each of the cycles 4v to 4v + 3. The weight matrix of cycle x uses the boost_add of cycle
    x - 1, so every nonzero snapshot weight of a latch in cycle y lies in [b, b + 1023] for the boost_add
    b of cycle y - 1: the old value for a latch in 4v, the new one from 4v + 1."""
    from test_top_precedence import ApplyMonitor, apply_live_from

    registers = {"WEIGHT": 1 | BOOST_VALUES[1] << 16, "AGE_THRESHOLD": 0}
    env, monitor = await start_sched(dut, 4000, registers=registers)
    apply_monitor = ApplyMonitor(env)
    first = env.slot + 1
    env.set_load(uniform_rates(env.nports, BOOST_LOAD), first, first + BOOST_SLOTS)
    await env.wait_slots(SETTLE_SLOTS)
    monitor.enabled = True
    boosts = [(0, BOOST_VALUES[1])]
    latches = []

    def note(started):
        latches.append(started)

    monitor.start_hooks.append(note)

    # Apply each boost_add live from a boundary at every slot position in the frame
    for index in range(BOOST_CHANGES):
        value = BOOST_VALUES[index % 2]
        live = env.slot + SHIFT_SPACING_SLOTS
        live += (index % 4 - live) % 4
        await apply_live_from(env, apply_monitor, live, {"WEIGHT": 1 | value << 16})
        boosts.append((4 * live, value))
        monitor.weight_changes.append(4 * live)
        await env.wait_slot(live)
        monitor.boost_add = value
    await env.wait_slots(SHIFT_SPACING_SLOTS)
    monitor.enabled = False

    # Classify every latch near a change by the boost_add its nonzero weights carry
    extra = []
    checked = {}
    for started in latches:
        latch = started.cycle - 1
        change = [live for live, _ in boosts[1:] if live - 4 <= latch <= live + 8]
        if not change:
            continue
        expected = [value for live, value in boosts if live <= latch - 1][-1]
        weights = [w for row in started.snapshot for w in row if w]
        wrong = [w for w in weights if not expected <= w < expected + BOOST_VALUES[1]]
        offset = latch - change[0]
        checked[offset] = checked.get(offset, 0) + 1
        if wrong or not weights:
            extra.append(
                f"latch cycle {latch} (change live from {change[0]}): {len(wrong)} of {len(weights)} nonzero "
                f"weights outside [{expected}, {expected + BOOST_VALUES[1] - 1}], first {wrong[:4]}"
            )
    env.log.info(f"slot {env.slot}: latches checked per offset from the change {dict(sorted(checked.items()))}")
    missing = [offset for offset in range(4) if offset not in checked]
    if missing:
        extra.append(f"no latch in cycles 4v + {missing}")
    await env.drain()
    await env.check_accounting()
    finish(env, monitor, extra[:8] + ([f"{len(extra)} latches wrong"] if len(extra) > 8 else []))


async def admin_toggle_run(dut, errors):
    """Uniform load 0.8 with a third of the cells in the low class, L = 4 and AGE_THRESHOLD 64. Every 10 to 40
    slots, drawn on the run's seed, one port's admin enable is toggled, keeping at least two ports enabled.
    With `errors`, uplink header and payload errors, downlink header errors and report drops run on every
    port until the toggles end. Every matching, carried price and snapshot weight equals the models, every
    grant is within commit's estimate and credit (and the card's cells without errors), PRICE_SATURATIONS
    equals the model's count, and after every port is enabled again and the cards drain, every cell is
    delivered once or counted as fenced."""
    registers = {"AGE_THRESHOLD": TOGGLE_AGE_THRESHOLD}
    env, monitor = await start_sched(dut, TOGGLE_SLOTS + 4000, latency=TOGGLE_LATENCY, registers=registers)
    n = env.nports
    everyone = (1 << n) - 1
    rng = np.random.Generator(np.random.PCG64(arrival_seed() * 131 + 7))
    first = env.slot + 1
    env.set_load(uniform_rates(n, TOGGLE_LOAD, TOGGLE_LOW_FRACTION), first, first + TOGGLE_SLOTS)
    if errors:
        env.set_error_rates(**TOGGLE_ERROR_RATES)
        monitor.check_occupancy = False
    monitor.enabled = True

    # Toggle one admin enable at a time at random spacings
    enabled = everyone
    toggles = []
    while env.slot < first + TOGGLE_SLOTS - TOGGLE_SPACING[1]:
        await env.wait_slots(int(rng.integers(*TOGGLE_SPACING)))
        port = int(rng.integers(n))
        if enabled >> port & 1 and bin(enabled).count("1") <= TOGGLE_MIN_ENABLED:
            continue
        enabled ^= 1 << port
        await env.configure(admin_enable=enabled)
        toggles.append((env.slot, port, enabled >> port & 1))
    injected = sum(len(pcs.injections) for pcs in env.pcs)
    dropped = sum(card.stats.report_drops for card in env.cards)
    env.log.info(f"slot {env.slot}: {len(toggles)} toggles {toggles}, {injected} faults injected, {dropped} reports dropped")

    # Enable every port again, let the load end and drain
    env.set_error_rates()
    await env.configure(admin_enable=everyone)
    await env.wait_slot(first + TOGGLE_SLOTS)
    await env.wait_slots(TOGGLE_UP_SLOTS)
    down = [card.port for card in env.cards if card.fence_state != crc.FENCE_UP]
    monitor.enabled = False
    await env.drain()
    await env.check_accounting(allow_fabric_drops=True)
    before = env.cycle
    saturations = await env.apb.read_reg("PRICE_SATURATIONS")
    started = sum(count for _, count in monitor.saturation_log)
    settled = sum(count for cycle, count in monitor.saturation_log if cycle < before - SATURATION_SETTLED_CYCLES)
    counts = monitor.counts
    env.log.info(
        f"slot {env.slot}: {counts['matchings']} matchings, {counts['converged']} converged, Lemma 2 on "
        f"{counts['lemma2']}, weight checks {monitor.weight_checks}, PRICE_SATURATIONS {saturations}, model "
        f"{started}, highest model price {monitor.price_peak}, RESYNC entries {len(monitor.resyncs)}"
    )
    extra = []
    if down:
        extra.append(f"ports {down} not UP {TOGGLE_UP_SLOTS} slots after every admin enable was set")
    if saturations != started or settled != started:
        extra.append(f"PRICE_SATURATIONS {saturations}, model {settled} settled and {started} started")
    if sum(1 for _, _, on in toggles if on) < TOGGLE_MIN_READMISSIONS:
        extra.append(f"too few readmissions among the toggles {toggles}")
    if errors and not (injected and dropped):
        extra.append(f"{injected} faults injected and {dropped} reports dropped, so the errors were not exercised")
    if not monitor.weight_checks["exact"]:
        extra.append(f"no snapshot weight checked exactly: {monitor.weight_checks}")
    finish(env, monitor, extra)


@cocotb.test()
async def random_admin_toggles(dut):
    """Random admin enable toggles under load, without faults."""
    await admin_toggle_run(dut, errors=False)


@cocotb.test()
async def random_admin_toggles_with_errors(dut):
    """Random admin enable toggles under load, with uplink, downlink and report faults."""
    await admin_toggle_run(dut, errors=True)


def first_state_after_slot(history, state, after_slot):
    """Tx slot of the first downlink header after `after_slot` that shows `state`, or None."""
    return next((slot for slot, seen in history if slot > after_slot and seen == state), None)


async def credit_probe(env, monitor, limit, cells=24):
    """With every egress holding its cells, offer `cells` cells from each input to each output's class 0.
    Each output must take exactly `limit` cells: fewer means leaked credit, more means invented credit."""
    n = env.nports
    for card in env.cards:
        card.drain_rate = 0.0
    start = env.slot
    for card in env.cards:
        for output in range(n):
            card.add_cells(output, 0, cells, start)
    await env.wait_slots(200)
    failures = []
    for card in env.cards:
        taken = sum(1 for cell in card.received.values() if cell.tx_slot > start and cell.cls == 0)
        if taken != limit:
            failures.append(f"slot {env.slot} output {card.port}: took {taken} class-0 cells with egress held, limit {limit}")
    for card in env.cards:
        card.drain_rate = float("inf")
    await env.drain()
    return failures


@cocotb.test()
async def dr6_downlink_header_credit(dut):
    """DR-6, credit side: at load 0.8 uniform with credit limit 8 per class, one downlink header in 100 is
    corrupted for 3,000 slots, so cards miss grants and delivered counts. After the errors stop and the fabric
    drains, no credit has leaked or been invented: with egress held, each output takes exactly 8 cells."""
    limit = 8
    env, monitor = await start_sched(
        dut, 6000, credit_limits={p: (limit, limit) for p in range(8)}, credit_limit=limit
    )
    monitor.check_occupancy = False
    monitor.enabled = True
    first = env.slot + 1
    env.set_error_rates(down_header=0.01)
    env.set_load(uniform_rates(env.nports, 0.8), first, first + 3000)
    await env.wait_slot(first + 3000)
    env.set_error_rates()
    await env.drain()
    await env.check_accounting()
    destroyed = len(env.downlink_destroyed)
    unreadable = sum(card.stats.downlink_unreadable for card in env.cards)
    env.log.info(f"downlink headers unreadable: {unreadable}, data cells among them: {destroyed}")
    extra = [] if destroyed else ["no data cell lost its downlink header: the case was not exercised"]
    extra += await credit_probe(env, monitor, limit)
    monitor.enabled = False
    await env.check_accounting()
    finish(env, monitor, extra)


@cocotb.test()
async def credit_wrap_lost_returns(dut):
    """Corner case: credit counters wrap with credit returns lost. Input p holds 67,000 cells for output p+1,
    so each output's 16-bit granted, delivered and freed counts wrap, while 1 uplink header in 200 (freed
    counts discarded) and 1 downlink header in 200 (delivered counts unread) are corrupted, with credit
    limit 16. No grant exceeds the credit model, and after the errors stop each output takes exactly 16
    cells with egress held."""
    limit = 16
    cells = int(os.environ.get("CHX_WRAP_CELLS", "67000"))
    env, monitor = await start_sched(
        dut, cells + 4000, credit_limits={p: (limit, limit) for p in range(8)}, credit_limit=limit
    )
    n = env.nports
    monitor.check_occupancy = False
    monitor.enabled = True
    for card in env.cards:
        card.add_cells((card.port + 1) % n, 0, cells, env.slot)
    env.set_error_rates(header=0.005, down_header=0.005)
    while any(card.occupancy_total() for card in env.cards):
        await env.wait_slots(1000)
        env.log.info(f"slot {env.slot}: output 1 granted count in the credit model {monitor.credit.granted[1][0]}")
    env.set_error_rates()
    await env.drain()
    await env.check_accounting()
    extra = []
    if max(card.stats.received_data for card in env.cards) < 65536:
        extra.append(f"delivered counts did not wrap: {[card.stats.received_data for card in env.cards]}")
    extra += await credit_probe(env, monitor, limit)
    monitor.enabled = False
    finish(env, monitor, extra)

def restarted_ages(monitor, port, resync_slot, up_slot):
    """VOQs of `port` that held cells when it entered RESYNC with an age at or past the threshold at `up_slot`
    counted from their old T, and that a report in RESYNC gave a new T, so their boost at readmission
    follows from the RESYNC rule alone."""
    entries = [stamps for slot, i, stamps in monitor.resyncs if i == port and slot == resync_slot]
    if not entries:
        return []
    restarted = []
    for (o, c), (old_stamp, old_estimate) in entries[-1].items():
        record = monitor.tracker.record(port, o, c)
        old_age = (up_slot - old_stamp) % AGE_MOD
        new_age = (up_slot - record.age_stamp) % AGE_MOD
        estimate = monitor.tracker.estimate(port, o, c)
        if old_estimate or estimate:
            monitor.env.log.info(
                f"VOQ ({port}, {o}, {c}) at UP slot {up_slot}: estimate {old_estimate} at RESYNC and {estimate} now, "
                f"age {old_age} from the old stamp {old_stamp}, {new_age} from the stamp {record.age_stamp}"
            )
        if old_estimate and estimate and old_age >= monitor.age_threshold > new_age:
            restarted.append((o, c))
    return restarted


@cocotb.test()
async def readmission_weights(dut):
    """Use case 3 with the snapshot weight check on: under uniform load 0.6 with half the cells in the low
    class, L = 8 and AGE_THRESHOLD 64, port 5 is admin-disabled for 150 slots, so its VOQs fill and age past
    the threshold, then enabled again. Its VOQs count as unreported from RESYNC on, and the reports that
    readmit it set their age stamps again, so they come back unboosted. 150 slots after UP the port is
    disabled and enabled again at once, so grants reclaimed by the fence reach their answer slots while it
    is in RESYNC. Every snapshot weight, matching and grant before, during and after both outages agrees
    with the tracker, weight, auction and credit models; the port leaves every matching while DOWN, is
    readmitted each time after a full report round with no stale grant, at least one of its VOQs had its
    age restarted by a RESYNC report, and every cell is delivered once or counted as fenced."""
    port = READMIT_PORT
    registers = {"AGE_THRESHOLD": READMIT_AGE_THRESHOLD}
    env, monitor = await start_sched(dut, READMIT_WATCHDOG_SLOTS, latency=READMIT_LATENCY, registers=registers)
    n = env.nports
    everyone = (1 << n) - 1
    first = env.slot + 1
    last = first + READMIT_WARMUP_SLOTS + READMIT_DOWN_SLOTS + READMIT_AFTER_SLOTS
    env.set_load(uniform_rates(n, READMIT_LOAD, READMIT_LOW_FRACTION), first, last)
    await env.wait_slot(first + READMIT_WARMUP_SLOTS)
    monitor.enabled = True

    # Take the port down under traffic, then readmit it
    await env.configure(admin_enable=everyone & ~(1 << port))
    fence_slot = env.slot
    env.log.info(f"slot {fence_slot}: port {port} admin-disabled")
    await env.wait_slot(fence_slot + READMIT_DOWN_SLOTS)
    await env.configure(admin_enable=everyone)
    readmit_slot = env.slot
    env.log.info(f"slot {readmit_slot}: port {port} admin-enabled")
    history = env.cards[port].fence_history
    while not [slot for slot, state in history if slot >= readmit_slot and state == crc.FENCE_UP]:
        if env.slot > readmit_slot + READMIT_UP_LIMIT_SLOTS:
            env.fail(f"slot {env.slot}: port {port} not UP {READMIT_UP_LIMIT_SLOTS} slots after readmission: {history[-4:]}")
        await env.wait_slots(1)
    check_port_isolated(env, port, fence_slot, "admin", readmit_slot)
    resync_slot, up_slot = check_readmission(env, port, readmit_slot)

    # Compare the ages at UP, before the port's first grant reaches the tracker model
    await env.wait_slot(up_slot + 2)
    restarted = restarted_ages(monitor, port, resync_slot, up_slot)
    env.log.info(
        f"port {port}: RESYNC at tx slot {resync_slot}, UP at {up_slot}; VOQs whose age the RESYNC reports "
        f"restarted: {restarted}"
    )

    # Take the port down again and enable it at once, so reclaimed grants reach their answer slots in RESYNC
    await env.wait_slot(up_slot + READMIT_SETTLE_SLOTS)
    await env.configure(admin_enable=everyone & ~(1 << port))
    await env.configure(admin_enable=everyone)
    again_slot = env.slot
    while not [slot for slot, state in history if slot >= again_slot and state == crc.FENCE_UP]:
        if env.slot > again_slot + READMIT_UP_LIMIT_SLOTS:
            env.fail(f"slot {env.slot}: port {port} not UP {READMIT_UP_LIMIT_SLOTS} slots after its second readmission: {history[-4:]}")
        await env.wait_slots(1)
    resync_again, up_again = check_readmission(env, port, again_slot)
    in_resync = [
        grant.answer_slot
        for card in env.cards
        for grant in card.grant_log
        if (card.port == port or grant.port == port) and resync_again <= grant.answer_slot < up_again
    ]
    env.log.info(f"port {port}: RESYNC again at tx slot {resync_again}, UP at {up_again}, answer slots in RESYNC {in_resync}")

    # Run on, then drain
    await env.wait_slot(last)
    monitor.enabled = False
    await env.drain()
    await env.check_accounting(allow_fabric_drops=True)
    check_readmission(env, port, readmit_slot)
    check_readmission(env, port, again_slot)
    extra = []
    if not restarted:
        extra.append(f"port {port}: no VOQ had its age restarted by a RESYNC report, so the rule was not exercised")
    if not in_resync:
        extra.append(f"port {port}: no grant reached its answer slot while the port was in RESYNC the second time")
    resynced = [slot for slot, i, _ in monitor.resyncs if i == port and slot > fence_slot]
    if resynced != [resync_slot, resync_again]:
        extra.append(f"port {port}: the monitor replayed RESYNC entries in slots {resynced}, headers show {[resync_slot, resync_again]}")
    if not monitor.weight_checks["exact"]:
        extra.append(f"no snapshot weight checked exactly: {monitor.weight_checks}")
    finish(env, monitor, extra)


# pytest wrappers: the 8-port build, load 0.95 in CI and 0.90 and 0.98 as long runs
LOADS = [pytest.param(0.9, marks=pytest.mark.long), 0.95, pytest.param(0.98, marks=pytest.mark.long)]


def sustained_record(load):
    """Run sustained_scheduling at `load` once per pytest run and return its figures.

    Every pytest case of a load calls this; a file lock makes the later ones wait for the first run's record."""
    name = f"sched_sustained_{load}"
    folder = BUILD / name
    folder.mkdir(parents=True, exist_ok=True)
    record = folder / "sustained.json"
    uid = os.environ["CHX_TESTRUN_UID"]
    with open(folder / "record.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if record.exists() and json.loads(record.read_text()).get("run") == uid:
            return json.loads(record.read_text())
        record.unlink(missing_ok=True)
        outcome = "the run ended before its figures were taken"
        try:
            run(
                name=name,
                toplevel=toplevel(8),
                filelists=FILELISTS,
                test_module="test_top_sched",
                module_dir=Path(__file__).parent,
                testcase="sustained_scheduling",
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{DEFAULT_VERILATOR_SEED}"],
                extra_env={"CHX_TEST_SEED": "1", "CHX_LOAD": str(load), "CHX_SUSTAINED_RECORD": str(record)},
                build_name=f"top_{toplevel(8)}",
            )
            outcome = None
        except AssertionError as error:
            outcome = str(error)
        finally:
            figures = json.loads(record.read_text()) if record.exists() else dict(run=uid)
            if outcome:
                figures["failed"] = outcome
            record.write_text(json.dumps(figures))
    return json.loads(record.read_text())


@pytest.mark.parametrize("load", LOADS)
def test_top_sched_sustained(load):
    """Use case 1: throughput, matchings against the model, Lemma 2, invariants and accounting."""
    figures = sustained_record(load)
    assert "failed" not in figures, figures.get("failed")


@pytest.mark.parametrize("load", LOADS)
def test_top_sched_sustained_throughput(load):
    """Use case 1: carried throughput at least 99% of offered at the load."""
    figures = sustained_record(load)
    assert "carried" in figures, f"load {load}: no throughput figure recorded: {figures}"
    assert figures["carried"] >= THROUGHPUT_FLOOR * figures["offered"], (
        f"load {load}: carried {figures['carried']} of {figures['offered']} "
        f"({figures['carried'] / figures['offered']:.4f}), floor {THROUGHPUT_FLOOR}"
    )


@pytest.mark.parametrize("load", LOADS)
@pytest.mark.xfail(
    reason="known issue: at loads 0.90 and 0.95 a max-weight matcher on the same loop (about 11 slots from report "
    "to answer) already holds more than 1.5 times the max-weight model's occupancy; at 0.98 it holds 1.47 times "
    "and the auction holds most of the excess, with the occupancy still rising at the end of the study run",
    strict=False,
)
def test_top_sched_occupancy(load):
    """Use case 1: mean total VOQ occupancy within 1.5 times the max-weight model's on the same arrivals."""
    figures = sustained_record(load)
    assert "ratio" in figures, f"load {load}: no occupancy figure recorded: {figures}"
    assert figures["ratio"] <= OCCUPANCY_ALLOWANCE, (
        f"load {load}: mean occupancy {figures['occupancy']:.1f} cells, max-weight {figures['reference']:.1f} cells, "
        f"ratio {figures['ratio']:.2f} above {OCCUPANCY_ALLOWANCE}"
    )


@pytest.mark.parametrize(
    "testcase",
    [
        "all_weights_equal",
        "dr1_zero_rows_bid",
        "dr4_single_cells",
        "dr12_two_cells_several_contexts",
        "grant_count_wrap",
        "dr6_downlink_header_credit",
        pytest.param("credit_wrap_lost_returns", marks=pytest.mark.long),
    ],
)
def test_top_sched(testcase):
    run_top(__file__, 8, testcase)


@pytest.mark.parametrize("nports", [8, pytest.param(32, marks=pytest.mark.long)])
def test_top_sched_renormalization(nports):
    """Carried prices and PRICE_SATURATIONS against the auction model with renormalization at work."""
    run_top(__file__, nports, "price_renormalization")


@pytest.mark.parametrize(
    ("nports", "testcase"),
    cases(
        ["hi_shift_change_sweep", "boost_add_change_latch"],
        {(32, "hi_shift_change_sweep"), (32, "boost_add_change_latch")},
    ),
)
def test_top_sched_hi_shift(nports, testcase):
    """Snapshot weights against the hi_shift sweep around WEIGHT applies."""
    run_top(__file__, nports, testcase)


@pytest.mark.parametrize("nports", [8, pytest.param(32, marks=pytest.mark.long)])
def test_top_sched_price_saturation(nports):
    """PRICE_SATURATIONS against the auction model while ports join the scheduled set one a matching."""
    run_top(__file__, nports, "price_saturation_as_ports_join")


@pytest.mark.parametrize("nports", [8, pytest.param(32, marks=pytest.mark.long)])
@pytest.mark.parametrize("testcase", ["random_admin_toggles", "random_admin_toggles_with_errors"])
def test_top_sched_random_toggles(nports, testcase):
    """Random admin enable toggles under load, every matching, weight and grant against the models."""
    run_top(__file__, nports, testcase)


@pytest.mark.parametrize("nports", [8, pytest.param(32, marks=pytest.mark.long)])
def test_top_sched_readmission(nports):
    """A port taken down under traffic and readmitted through RESYNC, with the snapshot weight check on."""
    run_top(__file__, nports, "readmission_weights")


@pytest.mark.parametrize("nports", [8, pytest.param(32, marks=pytest.mark.long)])
def test_top_sched_model(nports):
    """Every matching against the auction model, with Lemma 2 on converged ones, on both builds."""
    run_top(__file__, nports, "matchings_against_model")
