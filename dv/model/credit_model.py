"""Credit reference model per the interface specification, section Credit."""

# Import as part of the model package or as a flat module on the path
try:
    from .params import CREDIT_MOD, NCLASSES
except ImportError:
    from params import CREDIT_MOD, NCLASSES

DEFAULT_LIMIT = 64


def ahead(first, second):
    """Return True if wrapping count `first` is ahead of `second` (signed 16-bit difference above zero)."""
    difference = (first - second) % CREDIT_MOD
    return 0 < difference < CREDIT_MOD // 2


class CreditModel:
    """Per output and class: granted, delivered and freed, 16-bit wrapping, and a limit."""

    def __init__(self, nports, limit=DEFAULT_LIMIT):
        self.nports = nports
        self.limit = [[limit] * NCLASSES for _ in range(nports)]
        self.granted = [[0] * NCLASSES for _ in range(nports)]
        self.delivered = [[0] * NCLASSES for _ in range(nports)]
        self.freed = [[0] * NCLASSES for _ in range(nports)]
        self.refused = [0] * nports

    def outstanding(self, output, cls):
        """Return (granted - freed) mod 65536."""
        return (self.granted[output][cls] - self.freed[output][cls]) % CREDIT_MOD

    def available(self, output, cls):
        """Return limit - ((granted - freed) mod 65536), signed."""
        return self.limit[output][cls] - self.outstanding(output, cls)

    def has_credit(self, output, cls):
        """Return True while the available credit is positive."""
        return self.available(output, cls) > 0

    def has_credit_two(self, output, cls):
        """Return True while the available credit is at least two cells."""
        return self.available(output, cls) >= 2

    def credit_matrix(self):
        """Return [output][class] booleans of credit."""
        return [[self.has_credit(o, c) for c in range(NCLASSES)] for o in range(self.nports)]

    def grant(self, output, cls):
        """Count a grant to `output`."""
        self.granted[output][cls] = (self.granted[output][cls] + 1) % CREDIT_MOD

    def answer(self, output, cls, forwarded):
        """Count a forwarded cell as delivered, or return the credit of a granted cell that was not forwarded."""
        if forwarded:
            self.delivered[output][cls] = (self.delivered[output][cls] + 1) % CREDIT_MOD
        else:
            self.granted[output][cls] = (self.granted[output][cls] - 1) % CREDIT_MOD

    def freed_report(self, output, counts):
        """Take the freed counts of a good uplink header of egress card `output`; refuse a count ahead of granted."""
        refused = False
        for cls in range(NCLASSES):
            if ahead(counts[cls], self.granted[output][cls]):
                refused = True
            else:
                self.freed[output][cls] = counts[cls] % CREDIT_MOD
        if refused:
            self.refused[output] += 1
        return not refused
