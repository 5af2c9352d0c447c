"""Reference model of commit, written from the Commit section of the interface specification."""

HIGH, LOW = 0, 1


class CommitModel:
    """Edge check and two-iteration round-robin fill with grant pointers per output and accept pointers per input.

    Both iterations of a fill arbitrate with the pointers held when the fill starts; first-iteration accepts
    move them for the next fill."""

    def __init__(self, nports, nclasses=2):
        self.nports = nports
        self.nclasses = nclasses
        self.grant_pointer = [0] * nports
        self.accept_pointer = [0] * nports

    def eligible(self, i, o, remaining, credit_ok, scheduled):
        """Classes of VOQ (i, o) with cells left after commit's own grants, credit at o, and both ports scheduled."""
        if not (scheduled[i] and scheduled[o]):
            return []
        return [c for c in range(self.nclasses) if remaining[i][o][c] > 0 and credit_ok[o][c]]

    @staticmethod
    def pick_class(classes, boost_flags):
        boosted = [c for c in classes if boost_flags[c]]
        return min(boosted) if boosted else min(classes)

    def first_at_or_after(self, candidates, pointer):
        return min(candidates, key=lambda port: (port - pointer) % self.nports)

    def commit(self, assigned, output, remaining, credit_ok, scheduled, boost):
        """Return (grants, dropped): grants[i] is None or (output, class); dropped is the set of inputs whose
        matching edge was dropped."""
        n = self.nports
        grants = [None] * n
        dropped = set()
        for i in range(n):
            if assigned[i]:
                o = output[i]
                classes = self.eligible(i, o, remaining, credit_ok, scheduled)
                if classes:
                    grants[i] = (o, self.pick_class(classes, boost[i][o]))
                else:
                    dropped.add(i)

        idle_in = {i for i in range(n) if grants[i] is None}
        idle_out = set(range(n)) - {g[0] for g in grants if g is not None}
        requests = {(i, o) for i in idle_in for o in idle_out if self.eligible(i, o, remaining, credit_ok, scheduled)}

        first_pairs = []
        for iteration in range(2):
            offers = {}
            for o in sorted(idle_out):
                requesters = [i for i in idle_in if (i, o) in requests]
                if requesters:
                    chosen = self.first_at_or_after(requesters, self.grant_pointer[o])
                    offers.setdefault(chosen, []).append(o)
            for i, outputs in offers.items():
                o = self.first_at_or_after(outputs, self.accept_pointer[i])
                grants[i] = (o, self.pick_class(self.eligible(i, o, remaining, credit_ok, scheduled), boost[i][o]))
                idle_in.discard(i)
                idle_out.discard(o)
                if iteration == 0:
                    first_pairs.append((i, o))

        for i, o in first_pairs:
            self.grant_pointer[o] = (i + 1) % n
            self.accept_pointer[i] = (o + 1) % n
        return grants, dropped
