"""Commit reference model"""

# Import as part of the model package or as a flat module on the path
try:
    from .params import CLASS_HI, CLASS_LO, COMMIT_CYCLES, COMMIT_TX_SLOT_AHEAD, GRANT_EST_MAX, SLOT_CYCLES
except ImportError:
    from params import CLASS_HI, CLASS_LO, COMMIT_CYCLES, COMMIT_TX_SLOT_AHEAD, GRANT_EST_MAX, SLOT_CYCLES

FILL_ITERATIONS = 2
CLASS_ORDER = (CLASS_HI, CLASS_LO)
DELIVERY_PHASE = 3

# Commit reads the estimates, credit and scheduled set in the cycle after the delivery
READ_AFTER_DELIVERY = 1

# Commit captures the boost flags with the matching, before the grant of the slot before clears them
BOOST_READ_AFTER_DELIVERY = 0

# Commit decides tx slot t on the reports of slot t - VIEW_SLOTS, less its own grants of the tx slots between
VIEW_SLOTS = COMMIT_TX_SLOT_AHEAD + 1


def delivery_cycle(slot):
    """Return the cycle in which the matching of `slot` reaches commit."""
    return SLOT_CYCLES * slot + DELIVERY_PHASE


def read_cycle(slot):
    """Return the cycle whose estimates, credit and scheduled set the edge check and fill of the matching of
    `slot` use."""
    return delivery_cycle(slot) + READ_AFTER_DELIVERY


def boost_read_cycle(slot):
    """Return the cycle whose boost flags the edge check and fill of the matching of `slot` use."""
    return delivery_cycle(slot) + BOOST_READ_AFTER_DELIVERY


def strobe_cycle(slot):
    """Return the cycle in which the grants of the matching of `slot` are strobed and traced."""
    return delivery_cycle(slot) + COMMIT_CYCLES


def mask_cycle(slot):
    """Return the cycle whose scheduled set masks the grants of the matching of `slot` again."""
    return strobe_cycle(slot) - 1


def tx_slot_of(slot):
    """Return the tx slot that carries the grants of the matching delivered in `slot`."""
    return slot + COMMIT_TX_SLOT_AHEAD


def delivery_slot_of(tx_slot):
    """Return the slot whose matching gives the grants of `tx_slot`."""
    return tx_slot - COMMIT_TX_SLOT_AHEAD


def eligible_classes(i, o, effective, credit_available, scheduled):
    """Return the classes of VOQ pair (i, o) with cells left, credit at o, and both ports scheduled.

    effective: [input][output][class], the live estimate less commit's grants it does not yet include."""
    if not (scheduled[i] and scheduled[o]):
        return []
    return [c for c in CLASS_ORDER if effective[i][o][c] > 0 and credit_available[o][c]]


def choose_class(classes, boost, i, o):
    """Return a boosted eligible class first, then high, then low; None if none is eligible."""
    for c in classes:
        if boost[i][o][c]:
            return c
    return classes[0] if classes else None


def first_at_or_after(candidates, pointer, nports):
    """Return the first candidate port at or after `pointer` in rotating order."""
    return min(candidates, key=lambda p: (p - pointer) % nports)


class CommitModel:
    """Edge check and two-iteration round-robin fill with per-output grant and per-input accept pointers."""

    def __init__(self, nports):
        self.nports = nports
        self.grant_pointer = [0] * nports
        self.accept_pointer = [0] * nports

    def commit(self, assigned, effective, boost, credit_available, scheduled):
        """Turn one pre-fill matching into grants.

        assigned: output or None per input. Returns dict(grants=[(output, cls) or None per input],
        dropped=[bool per input], filled=[bool per input])."""
        n = self.nports
        grants = [None] * n
        dropped = [False] * n
        filled = [False] * n
        output_busy = [False] * n

        # Check each matched edge
        for i, o in enumerate(assigned):
            if o is None:
                continue
            c = choose_class(eligible_classes(i, o, effective, credit_available, scheduled), boost, i, o)
            if c is None:
                dropped[i] = True
                continue
            grants[i] = (o, c)
            output_busy[o] = True

        # Fill idle pairs by round-robin request, grant and accept
        for iteration in range(FILL_ITERATIONS):
            requests = {
                o: [
                    i
                    for i in range(n)
                    if grants[i] is None and eligible_classes(i, o, effective, credit_available, scheduled)
                ]
                for o in range(n)
                if not output_busy[o]
            }
            offers = {}
            for o, inputs in requests.items():
                if inputs:
                    winner = first_at_or_after(inputs, self.grant_pointer[o], n)
                    offers.setdefault(winner, []).append(o)
            for i, outputs in offers.items():
                o = first_at_or_after(outputs, self.accept_pointer[i], n)
                c = choose_class(eligible_classes(i, o, effective, credit_available, scheduled), boost, i, o)
                grants[i] = (o, c)
                filled[i] = True
                output_busy[o] = True
                if iteration == 0:
                    self.grant_pointer[o] = (i + 1) % n
                    self.accept_pointer[i] = (o + 1) % n
        return dict(grants=grants, dropped=dropped, filled=filled)


def mask_grants(outcome, scheduled):
    """Remove the grants that name a port outside `scheduled`. A removed matching edge counts as dropped and a
    removed fill grant is not filled again."""
    grants = list(outcome["grants"])
    dropped = list(outcome["dropped"])
    filled = list(outcome["filled"])
    for i, grant in enumerate(grants):
        if grant is None or (scheduled[i] and scheduled[grant[0]]):
            continue
        grants[i] = None
        dropped[i] = dropped[i] or not filled[i]
        filled[i] = False
    return dict(grants=grants, dropped=dropped, filled=filled)


class CommitPipeline:
    """Commit with its timing: each matching is decided on the boost flags of its boost read cycle and the other
    inputs of its read cycle, less the grants of earlier matchings that the estimate may not yet include, masked
    again with the scheduled set of the cycle before its strobe and strobed for its tx slot.

    A grant strobed in cycle x is in the live estimate from cycle x + GRANT_EST_MAX at the latest, so every
    grant whose strobe is later than the read cycle less GRANT_EST_MAX is taken off, those of matchings not
    yet strobed included. A grant that the second mask removes after a later read has been taken off there.

    Credit counts a grant at its strobe. A class that a matching not yet strobed has granted therefore needs
    a second credit, which credit shows as its credit of two."""

    def __init__(self, nports):
        self.nports = nports
        self.model = CommitModel(nports)
        self.decisions = {}
        self.masked_off = 0

    def effective(self, slot, estimate):
        """Return the live estimate [input][output][class] of the read cycle of `slot` less the grants of every
        earlier matching that it may not include."""
        read = read_cycle(slot)
        effective = [[list(estimate[i][o]) for o in range(self.nports)] for i in range(self.nports)]
        for decision in self.decisions.values():
            if decision["slot"] >= slot or strobe_cycle(decision["slot"]) + GRANT_EST_MAX <= read:
                continue
            for i, grant in enumerate(decision["outcome"]["grants"]):
                if grant is not None:
                    effective[i][grant[0]][grant[1]] -= 1
        return effective

    def credit(self, slot, credit_available, credit_available_two=None):
        """Return the credit [output][class] that the matching of `slot` may use: a class granted by an earlier
        matching whose strobe is not before the read cycle needs a credit of two."""
        read = read_cycle(slot)
        pending = {}
        for decision in self.decisions.values():
            if decision["slot"] >= slot or strobe_cycle(decision["slot"]) < read:
                continue
            for grant in decision["outcome"]["grants"]:
                if grant is not None:
                    pending[grant] = pending.get(grant, 0) + 1
        credit = [list(row) for row in credit_available]
        for (o, c), count in pending.items():
            if count > 1 or credit_available_two is None:
                raise ValueError(f"matching of slot {slot}: {count} grants to output {o} class {c} not yet counted "
                                 f"and {'no' if credit_available_two is None else 'only a'} credit of two")
            credit[o][c] = credit_available_two[o][c]
        return credit

    def decide(self, slot, assigned, estimate, boost, credit_available, scheduled, info=None,
               credit_available_two=None):
        """Decide the matching delivered in `slot`. `boost` holds the flags of boost_read_cycle(slot), every other
        input those of read_cycle(slot). Return its tx slot."""
        credit = self.credit(slot, credit_available, credit_available_two)
        outcome = self.model.commit(assigned, self.effective(slot, estimate), boost, credit, scheduled)
        tx_slot = tx_slot_of(slot)
        self.decisions[tx_slot] = dict(slot=slot, outcome=outcome, assigned=list(assigned), info=info, masked=False)
        self._forget(slot)
        return tx_slot

    def mask(self, cycle, scheduled):
        """Apply the scheduled set of `cycle` to the matching strobed in the next cycle, if there is one."""
        for decision in self.decisions.values():
            if mask_cycle(decision["slot"]) == cycle and not decision["masked"]:
                before = sum(grant is not None for grant in decision["outcome"]["grants"])
                decision["outcome"] = mask_grants(decision["outcome"], scheduled)
                decision["masked"] = True
                self.masked_off += before - sum(grant is not None for grant in decision["outcome"]["grants"])

    def strobed(self, tx_slot):
        """Return the decision strobed for `tx_slot` (slot, outcome, assigned, info), or None without a matching."""
        return self.decisions.get(tx_slot)

    def _forget(self, slot):
        """Drop decisions too old to reach the estimate or a strobe."""
        horizon = read_cycle(slot) - GRANT_EST_MAX - COMMIT_CYCLES - 2 * SLOT_CYCLES
        for tx_slot in [t for t, d in self.decisions.items() if strobe_cycle(d["slot"]) < horizon]:
            del self.decisions[tx_slot]
