"""Reference model of the VOQ request tracker, written from the interface specification (VOQ tracking).

Each event is applied in the cycle the unit contract gives it; its estimate update leaves the unit
UPDATE_LATENCY cycles later and the report-round flag reflects it one cycle later."""

COUNT_MOD = 4096
AGE_MOD = 4096
UPDATE_LATENCY = 2
ROUND_LATENCY = 1

FATE_FORWARDED = 1
FATE_FENCED_SERVED = 7


class Record:
    """State of one VOQ: Q, C, G, F and T."""

    def __init__(self):
        self.occupancy = 0
        self.grant_count = 0
        self.charged = 0
        self.in_flight = 0
        self.age_stamp = 0


class Update:
    """Estimate update of one VOQ as the tracker sends it to the weight unit."""

    def __init__(self, port, cls, estimate, boost):
        self.port = port
        self.cls = cls
        self.estimate = estimate
        self.boost = boost

    def __eq__(self, other):
        return (self.port, self.cls, self.estimate, self.boost) == (
            other.port, other.cls, other.estimate, other.boost)

    def __repr__(self):
        return f"(output {self.port} class {self.cls} estimate {self.estimate} boost {int(self.boost)})"


class TrackModel:
    """Tracker state for every ingress port."""

    def __init__(self, nports):
        self.nports = nports
        self.reset()

    def reset(self):
        self.records = [dict() for _ in range(self.nports)]
        self.reported = [set() for _ in range(self.nports)]
        self.reconciles = 0
        self.clamps = 0
        self.bad_ports = 0

    def voq_count(self):
        return 2 * self.nports

    def round_done(self, port):
        return len(self.reported[port]) == self.voq_count()

    def resync_start(self, port):
        self.reported[port].clear()

    def record(self, port, output, cls):
        """Return the record, created as zeros at its first event since reset."""
        return self.records[port].setdefault((output, cls), Record())

    @staticmethod
    def estimate_of(record, fresh):
        if not fresh:
            return 0
        outstanding = (record.charged - record.grant_count) % COUNT_MOD
        return record.occupancy - outstanding if record.occupancy > outstanding else 0

    def estimate(self, port, output, cls):
        """Current estimate of a VOQ, zero until it is reported after the port's resync start."""
        record = self.records[port].get((output, cls))
        if record is None:
            return 0
        return self.estimate_of(record, (output, cls) in self.reported[port])

    def _finish(self, port, output, cls, record, estimate_before, now, granted, cfg):
        fresh = (output, cls) in self.reported[port]
        estimate_after = self.estimate_of(record, fresh)
        if granted or (estimate_before == 0 and estimate_after != 0):
            record.age_stamp = now % AGE_MOD
        age = (now - record.age_stamp) % AGE_MOD
        boost = estimate_after != 0 and age >= cfg["age_threshold"]
        return Update(output, cls, estimate_after, boost)

    def answer(self, port, output, cls, fate, now, cfg):
        """Answer slot of a granted VOQ: F-1, and G-1 unless the cell was forwarded or served behind the fence."""
        record = self.record(port, output, cls)
        before = self.estimate_of(record, (output, cls) in self.reported[port])
        assert record.in_flight > 0, f"stimulus error: answer on port {port} VOQ {output}/{cls} with F = 0"
        record.in_flight -= 1
        if fate not in (FATE_FORWARDED, FATE_FENCED_SERVED):
            record.charged = (record.charged - 1) % COUNT_MOD
        return self._finish(port, output, cls, record, before, now, False, cfg)

    def grant(self, port, output, cls, now, cfg):
        """Grant: G+1, F+1, T = now."""
        record = self.record(port, output, cls)
        before = self.estimate_of(record, (output, cls) in self.reported[port])
        record.in_flight += 1
        record.charged = (record.charged + 1) % COUNT_MOD
        return self._finish(port, output, cls, record, before, now, True, cfg)

    def report(self, port, output, cls, occupancy, grant_count, now, cfg):
        """Report: refuse a bad port, clamp, reconcile G against C + F, take Q and C.

        Returns (update or None, reconcile, clamp, bad_port)."""
        if output >= self.nports:
            self.bad_ports += 1
            return None, False, False, True
        clamp = occupancy > cfg["voq_limit"]
        if clamp:
            occupancy = cfg["voq_limit"]
            self.clamps += 1
        record = self.record(port, output, cls)
        before = self.estimate_of(record, (output, cls) in self.reported[port])
        self.reported[port].add((output, cls))
        reconcile = (record.charged - grant_count) % COUNT_MOD != record.in_flight
        if reconcile:
            record.charged = (grant_count + record.in_flight) % COUNT_MOD
            self.reconciles += 1
        record.occupancy = occupancy
        record.grant_count = grant_count
        return self._finish(port, output, cls, record, before, now, False, cfg), reconcile, clamp, False
