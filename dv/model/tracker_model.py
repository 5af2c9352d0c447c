"""VOQ tracker reference model"""

from dataclasses import dataclass, fields

# Import as part of the model package or as a flat module on the path
try:
    from .params import AGE_MOD, NCLASSES, OCC_MOD
except ImportError:
    from params import AGE_MOD, NCLASSES, OCC_MOD

# The tracker unit shows an event's estimate update this many cycles after it applies the event, one cycle
# before weight makes it live, and its report-round flag one cycle after the event
UPDATE_LATENCY = 2
ROUND_LATENCY = 1


@dataclass
class VoqRecord:
    """Fabric state of one VOQ (input, output, class)."""

    occupancy: int = 0
    report_count: int = 0
    charged: int = 0
    in_flight: int = 0
    age_stamp: int = 0
    boost: bool = False
    unreported: bool = False
    held: int = 0

    def estimate(self):
        """Return the live estimate max(0, Q - ((G - C) mod 4096)). While the VOQ waits for its first report
        after its input entered RESYNC, the live value is the one the last event left."""
        if self.unreported:
            return self.held
        return max(0, self.occupancy - (self.charged - self.report_count) % OCC_MOD)

    def seen_by_event(self):
        """Return the estimate an event starts from: zero while the VOQ is unreported."""
        return 0 if self.unreported else self.estimate()


@dataclass
class TrackerEvents:
    """Counts the tracker raises per ingress port."""

    reconciles: int = 0
    occupancy_clamps: int = 0
    bad_report_ports: int = 0
    write_offs: int = 0


@dataclass(frozen=True)
class Update:
    """Estimate and boost flag that an event leaves on one VOQ, as the tracker sends them to weight."""

    output: int
    cls: int
    estimate: int
    boost: bool


@dataclass(frozen=True)
class ReportOutcome:
    """What one report field did: accepted, and the reconcile, clamp or bad-port event it raised."""

    accepted: bool
    reconcile: bool = False
    clamp: bool = False
    bad_port: bool = False


class TrackerModel:
    """Per VOQ Q, C, G, F, T and boost, updated in the specified event order.

    The age threshold and VOQ limit are attributes, so a caller sets the values live when each event applies."""

    def __init__(self, nports, age_threshold=256, voq_limit=OCC_MOD - 1):
        self.nports = nports
        self.age_threshold = age_threshold
        self.voq_limit = voq_limit
        self.reset()

    def reset(self):
        """Clear every record and count, as a reset of the block does."""
        n = self.nports
        self.records = [[[VoqRecord() for _ in range(NCLASSES)] for _ in range(n)] for _ in range(n)]
        self.events = [TrackerEvents() for _ in range(n)]
        self.reported = [set() for _ in range(n)]

    def totals(self):
        """Return the event counts summed over every ingress port."""
        return TrackerEvents(**{f.name: sum(getattr(e, f.name) for e in self.events) for f in fields(TrackerEvents)})

    def round_done(self, ingress):
        """True once every VOQ of `ingress` has been reported since reset or since the port entered RESYNC."""
        return len(self.reported[ingress]) == self.nports * NCLASSES

    def update(self, ingress, output, cls):
        """Return the estimate and boost flag that the last event left on VOQ (ingress, output, cls)."""
        record = self.records[ingress][output][cls]
        return Update(output, cls, record.estimate(), record.boost)

    def record(self, ingress, output, cls):
        """Return the record of VOQ (ingress, output, cls)."""
        return self.records[ingress][output][cls]

    def estimate(self, ingress, output, cls):
        """Return the estimate of VOQ (ingress, output, cls)."""
        return self.records[ingress][output][cls].estimate()

    def _age(self, record, before, now, stamp):
        """Apply the age rule after an event that moved the estimate from `before`: set T where the event
        sets it, then compute the boost flag again from the values the event leaves."""
        after = record.estimate()
        if stamp or (before == 0 and after > 0):
            record.age_stamp = now % AGE_MOD
        record.boost = after > 0 and (now - record.age_stamp) % AGE_MOD >= self.age_threshold

    def answer(self, ingress, output, cls, forwarded, now):
        """Apply the answer slot of a grant: F falls, and G falls unless the cell was forwarded."""
        record = self.records[ingress][output][cls]
        before = record.seen_by_event()
        record.in_flight -= 1
        if not forwarded:
            record.charged = (record.charged - 1) % OCC_MOD
            self.events[ingress].write_offs += 1
        record.held = 0
        self._age(record, before, now, stamp=False)

    def resync(self, ingress):
        """Mark every VOQ of `ingress` unreported as its port enters RESYNC. The records are kept and the live
        estimate and boost stay as the last event left them, and every event takes the estimate as zero
        until the VOQ's next accepted report. An answer or grant in that time leaves an estimate of zero.
        The port's report round starts again."""
        self.reported[ingress].clear()
        for output in range(self.nports):
            for record in self.records[ingress][output]:
                if not record.unreported:
                    record.held = record.estimate()
                    record.unreported = True

    def report(self, ingress, output, cls, occupancy, grant_count, now):
        """Apply one report field: clamp, reconcile G to C + F, take Q and C. Return a ReportOutcome."""
        if output >= self.nports:
            self.events[ingress].bad_report_ports += 1
            return ReportOutcome(False, bad_port=True)
        record = self.records[ingress][output][cls]
        before = record.seen_by_event()
        clamp = occupancy > self.voq_limit
        if clamp:
            occupancy = self.voq_limit
            self.events[ingress].occupancy_clamps += 1
        reconcile = (record.charged - grant_count) % OCC_MOD != record.in_flight % OCC_MOD
        if reconcile:
            record.charged = (grant_count + record.in_flight) % OCC_MOD
            self.events[ingress].reconciles += 1
        record.occupancy = occupancy
        record.report_count = grant_count % OCC_MOD
        record.unreported = False
        self.reported[ingress].add((output, cls))
        self._age(record, before, now, stamp=False)
        return ReportOutcome(True, reconcile=reconcile, clamp=clamp)

    def grant(self, ingress, output, cls, now):
        """Charge a grant: G and F rise and the age stamp restarts."""
        record = self.records[ingress][output][cls]
        before = record.seen_by_event()
        record.charged = (record.charged + 1) % OCC_MOD
        record.in_flight += 1
        record.held = 0
        self._age(record, before, now, stamp=True)

    def apply_slot(self, now, answers, reports, grants, resyncs=()):
        """Apply the events of slot `now` in the specified order: answer, report A, report B, grant.
        The answer and report A fall in slot `now`, report B and the grant in its next slot. The ports in
        `resyncs` entered RESYNC at the start of slot `now`, so their VOQs are unreported before the answer.

        answers: per ingress None or (output, cls, forwarded).
        reports: per ingress [A, B], each None or (output, cls, occupancy, grant_count); a field left out
        of a shorter list is not valid.
        grants: per ingress None or (output, cls)."""
        for ingress in resyncs:
            self.resync(ingress)
        for ingress in range(self.nports):
            if answers[ingress] is not None:
                self.answer(ingress, *answers[ingress], now)
            for field, slot in zip(reports[ingress], (now, now + 1)):
                if field is not None:
                    self.report(ingress, *field, slot)
            if grants[ingress] is not None:
                self.grant(ingress, *grants[ingress], now + 1)
