"""Transaction-level cover points"""

import atexit
import heapq
import os

from cocotb_coverage.coverage import CoverPoint, coverage_db

from model.params import COMMIT_TX_SLOT_AHEAD
from tb import crc

GRANT_COUNT_MAX = 4095
GRANT_COUNT_HALF = 2048
# A grant of the reported VOQ in the downlink header of tx slot s to s + COMMIT_TX_SLOT_AHEAD meets the report
# entering in slot s
WRAP_GRANT_SLOTS = COMMIT_TX_SLOT_AHEAD + 1
# Grants in the last 16 tx slots make a fence transition one under traffic
TRAFFIC_SLOTS = 16
# Commit charges credit for grants that reach the pins up to COMMIT_TX_SLOT_AHEAD tx slots later
CHARGE_AHEAD_SLOTS = COMMIT_TX_SLOT_AHEAD
CLASSES = (0, 1)
_export_registered = []
FENCE_NAMES = crc.FENCE_NAMES

FATE_COUNTERS = {
    "FORWARDED": "forwarded",
    "HEADER_ERRORS": "header error",
    "MISMATCHES": "mismatch",
    "UNEXPECTED": "unexpected",
    "EMPTY_SLOTS": "empty slot",
    "PAYLOAD_ERRORS": "payload error",
    "FRAMING_ERRORS": "framing error",
    "FENCED": "fenced",
}
FENCE_TRANSITIONS = [
    (crc.FENCE_DOWN, crc.FENCE_RESYNC),
    (crc.FENCE_RESYNC, crc.FENCE_UP),
    (crc.FENCE_UP, crc.FENCE_DEGRADED),
    (crc.FENCE_DEGRADED, crc.FENCE_UP),
    (crc.FENCE_DEGRADED, crc.FENCE_DOWN),
    (crc.FENCE_UP, crc.FENCE_DOWN),
    (crc.FENCE_RESYNC, crc.FENCE_DOWN),
]
RESET_CASES = ["power-on", "alone", "mid-traffic", "access in cycle 0", "cell in cycle 0"]

# Point names and their bins, in report order
POINTS = {
    "top.fate": list(FATE_COUNTERS.values()),
    "top.report_grant_wrap": ["count 4095", "count wrapped"],
    "top.fence_under_traffic": [f"{FENCE_NAMES[old]} to {FENCE_NAMES[new]}" for old, new in FENCE_TRANSITIONS],
    "top.credit": [f"class {cls} at {level}" for cls in CLASSES for level in ("zero", "limit")],
    "top.epsilon_mode": ["fraction", "constant"],
    "top.matching": ["converged", "unconverged"],
    "top.reset": RESET_CASES,
}


@CoverPoint("top.fate", bins=POINTS["top.fate"])
def sample_fate(fate):
    pass


@CoverPoint("top.report_grant_wrap", bins=POINTS["top.report_grant_wrap"])
def sample_report_grant_wrap(kind):
    pass


@CoverPoint("top.fence_under_traffic", bins=POINTS["top.fence_under_traffic"])
def sample_fence(transition):
    pass


@CoverPoint("top.credit", bins=POINTS["top.credit"])
def sample_credit(level):
    pass


@CoverPoint("top.epsilon_mode", bins=POINTS["top.epsilon_mode"])
def sample_epsilon_mode(mode):
    pass


@CoverPoint("top.matching", bins=POINTS["top.matching"])
def sample_matching(outcome):
    pass


@CoverPoint("top.reset", bins=POINTS["top.reset"])
def sample_reset(case):
    pass


class FunctionalCoverage:
    """Samples the cover points from what the environment drives and reads at the top's ports."""

    def __init__(self, nports):
        self.nports = nports
        self.path = os.environ.get("CHX_FUNCOV_FILE")
        self.last_grant_slot = None
        self.counters_seen = {}
        self.fabric_reset()
        # Write the points when the simulator ends, whichever test or failure ends it
        if self.path and not _export_registered:
            atexit.register(self.write)
            _export_registered.append(self.path)

    def fabric_reset(self):
        """Forget what the fabric reported before a reset: counts, grants and credit restart."""
        self.counters_seen = {}
        self.last_count = {}
        self.wrap_reports = {}
        self.in_flight = []
        self.in_flight_count = {}
        self.credit_used = {}
        self.limit_pending = []

    # Cell fate

    def counters(self, port, values):
        """Count a fate for every fate counter of `port` that rose since it was last read."""
        seen = self.counters_seen.setdefault(port, {})
        for name, fate in FATE_COUNTERS.items():
            if name not in values:
                continue
            if values[name] > seen.get(name, 0):
                sample_fate(fate)
            seen[name] = values[name]

    # Report and grant across the wrap

    def uplink_word0(self, port, slot, data, error):
        """Note a report whose grant count is 4095 or has just wrapped, from a good uplink header on the pins."""
        fields = int.from_bytes(data[: crc.HDR_FIELD_BYTES], "little")
        candidates = []
        for low in (63, 32):
            report = crc.Report.unpack((fields >> low) & ((1 << 31) - 1))
            if not report.valid:
                continue
            voq = (report.port, report.cls)
            last = self.last_count.get((port, voq))
            self.last_count[(port, voq)] = report.grant_count
            if report.grant_count == GRANT_COUNT_MAX:
                candidates.append((voq, "count 4095"))
            elif last is not None and last - report.grant_count > GRANT_COUNT_HALF:
                candidates.append((voq, "count wrapped"))
        if candidates and not error and crc.header_fields(data)[1]:
            self.wrap_reports[(port, slot)] = candidates

    def _match_wrap_reports(self, tx_slot, grants):
        for port, (output, cls) in grants.items():
            for slot in range(tx_slot - WRAP_GRANT_SLOTS + 1, tx_slot + 1):
                for voq, kind in self.wrap_reports.get((port, slot), ()):
                    if voq == (output, cls):
                        sample_report_grant_wrap(kind)
        for key in [key for key in self.wrap_reports if key[1] <= tx_slot - WRAP_GRANT_SLOTS]:
            del self.wrap_reports[key]

    # Fence

    def fence_change(self, tx_slot, old, new):
        """Count a fence transition seen in consecutive readable downlink headers while grants flow."""
        if old is None or old == new:
            return
        if self.last_grant_slot is not None and tx_slot - self.last_grant_slot <= TRAFFIC_SLOTS:
            sample_fence(f"{FENCE_NAMES[old]} to {FENCE_NAMES[new]}")

    # Credit

    def downlink_slot(self, tx_slot, grants, headers, limits, readable):
        """Sample credit per output and class at the downlink headers of `tx_slot`.

        `grants` is {input: (output, class, answer slot)} read from this slot's headers, `headers` is
        {output: DownHeader or None} and `limits` is {output: (class 0, class 1)}.
        Credit in use is delivered minus freed from the output's header plus the grants to the output
        whose answer slot has not passed. Grants committed but not yet on the pins are missing from it,
        so a zero seen here is a true zero, and a full credit is confirmed only when no grant to the
        pair follows in the next CHARGE_AHEAD_SLOTS tx slots."""
        if grants:
            self.last_grant_slot = tx_slot
        self._match_wrap_reports(tx_slot, {port: grant[:2] for port, grant in grants.items()})
        for _, (output, cls, answer_slot) in grants.items():
            heapq.heappush(self.in_flight, (answer_slot, output, cls))
            key = (output, cls)
            self.in_flight_count[key] = self.in_flight_count.get(key, 0) + 1
        while self.in_flight and self.in_flight[0][0] < tx_slot:
            _, output, cls = heapq.heappop(self.in_flight)
            self.in_flight_count[(output, cls)] -= 1

        granted_now = {(output, cls) for output, cls, _ in grants.values()}
        confirmed = []
        for pending_slot, key in self.limit_pending:
            if key in granted_now or not readable:
                continue
            if tx_slot - pending_slot >= CHARGE_AHEAD_SLOTS:
                sample_credit(f"class {key[1]} at limit")
            else:
                confirmed.append((pending_slot, key))
        self.limit_pending = confirmed

        for output, header in headers.items():
            if header is None:
                continue
            for cls in CLASSES:
                key = (output, cls)
                used = (header.delivered[cls] - header.freed[cls]) & crc.COUNT_MASK
                used += self.in_flight_count.get(key, 0)
                limit = limits[output][cls]
                before = self.credit_used.get(key, 0)
                self.credit_used[key] = used
                if limit and used >= limit:
                    sample_credit(f"class {cls} at zero")
                elif used == 0 and before and readable:
                    self.limit_pending.append((tx_slot, key))

    # Scheduler

    def matching(self, record, constant_mode):
        """Sample the epsilon mode and the convergence of a matching with a nonzero weight."""
        if not record.match_weight:
            return
        sample_epsilon_mode("constant" if constant_mode else "fraction")
        sample_matching("converged" if record.converged else "unconverged")

    # Reset

    def reset(self, case):
        sample_reset(case)

    # Export

    def write(self):
        """Write every point to the file named by CHX_FUNCOV_FILE, if set."""
        if self.path:
            coverage_db.export_to_yaml(filename=self.path)
