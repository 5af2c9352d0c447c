"""Commit reference model per the interface specification, section Commit."""

# Import as part of the model package or as a flat module on the path
try:
    from .params import CLASS_HI, CLASS_LO
except ImportError:
    from params import CLASS_HI, CLASS_LO

FILL_ITERATIONS = 2
CLASS_ORDER = (CLASS_HI, CLASS_LO)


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
