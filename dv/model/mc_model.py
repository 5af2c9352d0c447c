"""Multicast tracking reference model.

McTrackModel holds the fabric's MC state: the group table, and per input and class the base B (the
released count, mod 256), the known groups of B to B + 63 and the active window B to B + 3 with
residues, granted flags and ages. Its event methods are named and ordered as in the specification's
multicast tracking table, and within one cycle they are applied in this order so that each reads the
state that the specification says it reads:

    learn(port, cls, seq, group)        phase 3, the MC report of the slot's uplink cell
    release()                           every cycle, one base cell per input and class
    age()                               phase 0
    grant(port, cls, seq, outputs)      phase 0, the grants commit strobed in the cycle before
    fence(port, before, after)          phase 2, input and output fences, DOWN
    activate(port, choice, ...)         phase port mod 4, candidate chosen two cycles before

answer(port, slot, cell, scheduled) gives every copy of the slot's MC grant its fate. McTrackCycles
applies the events at their cycles from the block's inputs and returns its outputs with their
delays, one call a cycle.
"""

from dataclasses import dataclass, field

# Import as part of the model package or as a flat module on the path
try:
    from . import params
    from .params import CLASS_LO, NCLASSES, PORT_W, STAMP_W
except ImportError:
    import params
    from params import CLASS_LO, NCLASSES, PORT_W, STAMP_W

MC_SEQ_W = params._PKG["MC_SEQ_W"]
MC_GROUPS = params._PKG["MC_GROUPS"]
MC_KNOWN = params._PKG["MC_KNOWN"]
MC_WINDOW = params._PKG["MC_WINDOW"]
SEQ_MOD = 1 << MC_SEQ_W
SEQ_CHECK_MASK = (1 << PORT_W) - 1
STAMP_MOD = 1 << STAMP_W
AGE_MAX = 4095
PHASES = 4

# Offsets from MC_KNOWN up to MC_KNOWN + past_span - 1 are past the known range, the rest are stale.
# The loop rules and the tracker section of the specification give different spans.
PAST_SPAN_PROTO = 64
PAST_SPAN_TRACK = 32

DOWN, RESYNC, UP, DEGRADED = 0, 1, 2, 3
SCHEDULED_STATES = (UP, DEGRADED)

CELL_IDLE, CELL_DATA, CELL_MC = 0, 1, 2

DELIVERED = "delivered"
FENCED = "fenced"
EMPTY = "empty"
HEADER_ERROR = "header_error"
MISMATCH = "mismatch"
UNEXPECTED = "unexpected"
LOST_REASONS = (FENCED, EMPTY, HEADER_ERROR, MISMATCH)

LEARNED = "learned"
REPEATED = "repeated"
STALE = "stale"
PAST_RANGE = "past_range"
GROUP_CONFLICT = "group_conflict"
NOT_JUDGED = "not_judged"

# Where B moves when an input leaves the scheduled set: past the youngest cell with a copy granted or
# counted lost; past the youngest cell with a granted copy and the cells after it that the output
# fence of the same cycle emptied; or past the youngest cell with a granted copy only
PASS_DECIDED = "decided"
PASS_TRACK = "granted_then_emptied"
PASS_GRANTED = "granted"


class McGrantError(Exception):
    """A grant that the MC state does not allow."""


def bits(mask):
    """Return the set bit positions of `mask`, lowest first."""
    return [j for j in range(mask.bit_length()) if mask >> j & 1]


def scheduled_mask(states):
    """Return the mask of ports whose fence state is UP or DEGRADED."""
    return sum(1 << port for port, state in enumerate(states) if state in SCHEDULED_STATES)


@dataclass
class UplinkCell:
    """What the fabric reads of an uplink cell: header check, type, dest (MC: low sequence bits), class
    and stamp. None stands for no cell."""

    header_ok: bool = True
    cell_type: int = CELL_IDLE
    dest: int = 0
    cls: int = 0
    stamp: int = 0


@dataclass
class KnownCell:
    """A learned cell of B to B + 63."""

    group: int
    tag: object = None


@dataclass
class ActiveCell:
    """A cell of the active window after activation."""

    residue: int
    age: int = 0
    granted: bool = False
    lost: bool = False


@dataclass
class McGrant:
    """One MC grant in the grant history."""

    port: int
    cls: int
    seq: int
    index: int
    outputs: int
    tx_slot: int
    answer_slot: int
    stamp: int
    tag: object = None


@dataclass
class Fate:
    """The fate of one copy, delivered or lost with its reason, and the cycle it was decided in."""

    cycle: int
    port: int
    cls: int
    seq: int
    index: int
    output: int
    reason: str
    tag: object = None


@dataclass
class McCounters:
    """MC counts of one port: copies of its cells, slot fates, and learning."""

    copies_forwarded: int = 0
    copies_delivered: int = 0
    copies_lost: dict = field(default_factory=lambda: {reason: 0 for reason in LOST_REASONS})
    slot_fates: dict = field(default_factory=lambda: {r: 0 for r in (DELIVERED, UNEXPECTED) + LOST_REASONS})
    conflicts: int = 0
    past_range: int = 0

    # Model-only figures
    learned: int = 0
    stale: int = 0
    stale_deepest: int = 0
    released: int = 0
    activated: int = 0


class McQueueState:
    """Fabric state of one input and class."""

    def __init__(self):
        self.base = 0
        self.released_total = 0
        self.known = {}
        self.active = {}

    def offset(self, seq):
        """Return (seq - B) mod 256."""
        return (seq - self.base) % SEQ_MOD

    def index(self, seq):
        """Return the running number of cell `seq` of the known range (model only, never wraps)."""
        return self.released_total + self.offset(seq)

    def window(self):
        """Return the sequence numbers B to B + 3."""
        return [(self.base + k) % SEQ_MOD for k in range(MC_WINDOW)]

    def active_count(self):
        """Return n, the active cells, which are always B to B + n - 1."""
        n = 0
        while n < MC_WINDOW and (self.base + n) % SEQ_MOD in self.active:
            n += 1
        return n


class McTrackModel:
    """MC state of one fabric, its grant history and the fate of every copy."""

    def __init__(self, nports, latency, credit=None, known_range=MC_KNOWN, past_span=PAST_SPAN_PROTO,
                 pass_rule=PASS_DECIDED, learn_in_down=False, strict=True):
        self.nports = nports
        self.latency = latency
        self.credit = credit
        self.known_range = known_range
        self.past_span = past_span
        self.pass_rule = pass_rule
        self.learn_in_down = learn_in_down
        self.strict = strict
        self.groups = [0] * MC_GROUPS
        self.queues = [[McQueueState() for _ in range(NCLASSES)] for _ in range(nports)]
        # Start as if the low class went last, so the first choice between both is the high class
        self.last_class = [CLASS_LO] * nports
        self.history = {}
        self.issued = {}
        self.counters = [McCounters() for _ in range(nports)]
        self.fates = []
        self.cycle = 0
        self.lost_now = [0] * nports
        self.conflict_now = [False] * nports
        self.past_range_now = [False] * nports

    # State

    def queue(self, port, cls):
        """Return the MC state of one input and class."""
        return self.queues[port][cls]

    def released(self, port):
        """Return B of each class, the released counts that link_tx sends."""
        return tuple(queue.base for queue in self.queues[port])

    def in_flight(self, port):
        """Return (MC grants in flight from the input, MC copies in flight to the output)."""
        as_input = sum(1 for grants in self.history.values() for p in grants if p == port)
        as_output = sum(1 for grants in self.history.values() for g in grants.values() if g.outputs >> port & 1)
        return as_input, as_output

    def _lose(self, port, cls, seq, output, reason):
        queue = self.queues[port][cls]
        known = queue.known.get(seq)
        self._fate(port, cls, seq, queue.index(seq), output, reason, None if known is None else known.tag)
        self.lost_now[port] += 1

    def _fate(self, port, cls, seq, index, output, reason, tag):
        self.fates.append(Fate(self.cycle, port, cls, seq, index, output, reason, tag))
        if reason == DELIVERED:
            self.counters[port].copies_forwarded += 1
            self.counters[output].copies_delivered += 1
        else:
            self.counters[port].copies_lost[reason] += 1

    def begin_cycle(self, cycle):
        """Start cycle `cycle` and clear the per-cycle pulses."""
        self.cycle = cycle
        self.lost_now = [0] * self.nports
        self.conflict_now = [False] * self.nports
        self.past_range_now = [False] * self.nports

    # Events

    def write_group(self, group, outputs):
        """Set the output set of a group."""
        self.groups[group] = outputs

    def learn(self, port, cls, seq, group, state=UP, tag=None):
        """Judge an MC report of a good header by its offset from B. `state` is the input's fence state
        shown in cycle 4s + 1. Return the outcome."""
        if state == DOWN and not self.learn_in_down:
            return NOT_JUDGED
        queue = self.queues[port][cls]
        counters = self.counters[port]
        offset = queue.offset(seq)
        if offset >= self.known_range + self.past_span:
            counters.stale += 1
            counters.stale_deepest = max(counters.stale_deepest, SEQ_MOD - offset)
            return STALE
        if offset >= self.known_range:
            counters.past_range += 1
            self.past_range_now[port] = True
            return PAST_RANGE
        known = queue.known.get(seq)
        if known is None:
            queue.known[seq] = KnownCell(group, tag)
            counters.learned += 1
            return LEARNED
        if known.group != group:
            counters.conflicts += 1
            self.conflict_now[port] = True
            return GROUP_CONFLICT
        return REPEATED

    def release(self):
        """Release the base cell of every input and class that is active with an empty residue."""
        released = []
        for port in range(self.nports):
            for cls in range(NCLASSES):
                queue = self.queues[port][cls]
                cell = queue.active.get(queue.base)
                if cell is not None and cell.residue == 0:
                    self._release_base(port, cls)
                    released.append((port, cls))
        return released

    def _release_base(self, port, cls):
        queue = self.queues[port][cls]
        queue.active.pop(queue.base, None)
        queue.known.pop(queue.base, None)
        queue.base = (queue.base + 1) % SEQ_MOD
        queue.released_total += 1
        self.counters[port].released += 1

    def age(self):
        """Age every active cell by one slot, up to 4095."""
        for port_queues in self.queues:
            for queue in port_queues:
                for cell in queue.active.values():
                    cell.age = min(AGE_MAX, cell.age + 1)

    def eligible(self, port, cls, scheduled, credit=None):
        """Return {seq: outputs} of the copies of one input and class that can be granted.

        scheduled: mask of scheduled ports; credit: [output][class] booleans, or None for every class."""
        if not scheduled >> port & 1:
            return {}
        allowed = scheduled
        if credit is not None:
            allowed &= sum(1 << j for j in range(self.nports) if credit[j][cls])
        queue = self.queues[port][cls]
        result = {}
        older = 0
        for seq in queue.window():
            cell = queue.active.get(seq)
            if cell is None:
                break
            outputs = cell.residue & ~older & allowed
            if outputs:
                result[seq] = outputs
            older |= cell.residue
        return result

    def grant(self, port, cls, seq, outputs, tx_slot):
        """Apply an MC grant of cell `seq` and output set `outputs` for tx slot `tx_slot`.

        A grant that names an inactive cell is ignored. With `strict` set it raises McGrantError
        instead, and also when the set is empty or holds a copy that is not grantable apart from
        the fence and credit masks (out of the residue, or held back by an older cell).
        Return the history record or None."""
        queue = self.queues[port][cls]
        cell = queue.active.get(seq)
        if cell is None or queue.offset(seq) >= MC_WINDOW:
            if self.strict:
                raise McGrantError(f"cycle {self.cycle} input {port} class {cls}: grant of inactive cell {seq}")
            return None
        allowed = self.eligible(port, cls, (1 << self.nports) - 1).get(seq, 0)
        if self.strict and (outputs == 0 or outputs & ~allowed):
            raise McGrantError(
                f"cycle {self.cycle} input {port} class {cls} cell {seq}: outputs {outputs:#x}, grantable {allowed:#x}"
            )
        cell.residue &= ~outputs
        cell.granted = True
        answer_slot = tx_slot + self.latency
        known = queue.known[seq]
        record = McGrant(port, cls, seq, queue.index(seq), outputs, tx_slot, answer_slot, answer_slot % STAMP_MOD,
                         known.tag)
        grants = self.history.setdefault(answer_slot, {})
        if port in grants:
            raise McGrantError(f"input {port}: two MC grants for answer slot {answer_slot}")
        grants[port] = record
        self.issued.setdefault(tx_slot, {})[port] = record
        self.issued.pop(tx_slot - 2, None)
        if self.credit is not None:
            for output in bits(outputs):
                self.credit.grant(output, cls)
        return record

    def fence(self, port, before, after):
        """Apply the fence transition of `port` from state `before` to `after`."""
        self.fences({port: (before, after)})

    def fences(self, transitions):
        """Apply the fence transitions of one cycle, {port: (before, after)}: every output that leaves the
        scheduled set first, then the input passes, then the groups forgotten on entry to DOWN."""
        leaving = [port for port, (before, after) in sorted(transitions.items())
                   if before in SCHEDULED_STATES and after not in SCHEDULED_STATES]
        emptied = set()
        for port in leaving:
            emptied |= self._output_leaves(port)
        for port in leaving:
            self._input_leaves(port, emptied)
        for port, (before, after) in sorted(transitions.items()):
            if after == DOWN and before != DOWN:
                for queue in self.queues[port]:
                    queue.known.clear()
                    queue.active.clear()

    def _output_leaves(self, output):
        """Remove the output from every residue; return the cells whose residue it emptied."""
        emptied = set()
        for port in range(self.nports):
            for cls, queue in enumerate(self.queues[port]):
                for seq, cell in queue.active.items():
                    if cell.residue >> output & 1:
                        cell.residue &= ~(1 << output)
                        cell.lost = True
                        self._lose(port, cls, seq, output, FENCED)
                        if cell.residue == 0:
                            emptied.add((port, cls, seq))
        return emptied

    def _input_leaves(self, port, emptied):
        """Move B of each class past the cells the pass rule names; their residues are lost."""
        for cls, queue in enumerate(self.queues[port]):
            window = queue.window()[: queue.active_count()]
            passed = 0
            for k, seq in enumerate(window):
                cell = queue.active[seq]
                if cell.granted or self.pass_rule == PASS_DECIDED and cell.lost:
                    passed = k + 1
            if self.pass_rule == PASS_TRACK:
                while passed < len(window) and (port, cls, window[passed]) in emptied:
                    passed += 1
            for _ in range(passed):
                seq = queue.base
                for output in bits(queue.active[seq].residue):
                    self._lose(port, cls, seq, output, FENCED)
                self._release_base(port, cls)
            queue.active.clear()

    def choose(self, port):
        """Return the activation candidate (cls, seq) of an input, or None: cell B + n of each class
        when known, the class other than the last activated one when both have a candidate."""
        candidates = {}
        for cls in range(NCLASSES):
            queue = self.queues[port][cls]
            n = queue.active_count()
            seq = (queue.base + n) % SEQ_MOD
            if n < MC_WINDOW and seq in queue.known:
                candidates[cls] = seq
        if not candidates:
            return None
        cls = 1 - self.last_class[port] if len(candidates) == NCLASSES else next(iter(candidates))
        return cls, candidates[cls]

    def activate(self, port, choice, scheduled, groups=None):
        """Activate the chosen cell if the input is scheduled; copies to outputs that are not scheduled
        are lost. `groups` is the group table as the activation reads it."""
        if choice is None or not scheduled >> port & 1:
            return False
        cls, seq = choice
        queue = self.queues[port][cls]
        known = queue.known.get(seq)
        if known is None or seq in queue.active or queue.offset(seq) >= MC_WINDOW:
            return False
        fanout = (groups or self.groups)[known.group]
        cell = ActiveCell(fanout & scheduled)
        queue.active[seq] = cell
        for output in bits(fanout & ~scheduled):
            cell.lost = True
            self._lose(port, cls, seq, output, FENCED)
        self.last_class[port] = cls
        self.counters[port].activated += 1
        return True

    def answer(self, port, slot, cell, scheduled):
        """Give every copy of the MC grant of answer slot `slot` its fate, from the cell that entered and
        the scheduled mask of cycle 4 * slot. Return (slot fate or None, mask of outputs copied to)."""
        grants = self.history.get(slot, {})
        grant = grants.pop(port, None)
        if not grants:
            self.history.pop(slot, None)
        counters = self.counters[port]
        input_scheduled = scheduled >> port & 1
        if grant is None:
            if cell is not None and cell.header_ok and cell.cell_type == CELL_MC:
                fate = UNEXPECTED if input_scheduled else FENCED
                counters.slot_fates[fate] += 1
                return fate, 0
            return None, 0

        # Judge the cell once for the copies whose ports are scheduled
        if cell is None or cell.header_ok and cell.cell_type == CELL_IDLE:
            reason = EMPTY
        elif not cell.header_ok:
            reason = HEADER_ERROR
        elif (cell.cell_type == CELL_MC and cell.cls == grant.cls and cell.dest == grant.seq & SEQ_CHECK_MASK
              and cell.stamp == grant.stamp):
            reason = DELIVERED
        else:
            reason = MISMATCH

        # Give every copy its fate and settle its credit
        delivered = 0
        for output in bits(grant.outputs):
            copy = reason if input_scheduled and scheduled >> output & 1 else FENCED
            self._fate(port, grant.cls, grant.seq, grant.index, output, copy, grant.tag)
            if copy == DELIVERED:
                delivered |= 1 << output
            if self.credit is not None:
                self.credit.answer(output, grant.cls, copy == DELIVERED)
        fate = FENCED if not input_scheduled or not grant.outputs & scheduled else reason
        counters.slot_fates[fate] += 1
        return fate, delivered

    def window_entries(self, port, cls):
        """Return the window entries by index (seq mod 4): (active, seq, age)."""
        queue = self.queues[port][cls]
        entries = [None] * MC_WINDOW
        for seq in queue.window():
            cell = queue.active.get(seq)
            entries[seq % MC_WINDOW] = (cell is not None, seq, 0 if cell is None else cell.age)
        return entries


@dataclass
class McTrackOutputs:
    """The block's outputs in one cycle."""

    grantable: list
    window: list
    cells: list
    released: list
    lost: list
    conflict: list
    past_range: list


class McTrackCycles:
    """Cycle timing of the MC tracker around McTrackModel, from cycle `first_cycle` (0 out of reset).

    clock() takes the inputs of one cycle: the fence state each port shows, the MC report held for the
    slot's uplink cell (sampled at phase 2), the grants strobed at phase 3 and a group table write.
    It applies the events in their cycles and returns the outputs of that cycle."""

    def __init__(self, model, first_cycle=0):
        self.model = model
        self.n = model.nports
        self.cycle = first_cycle - 1
        self.shown = {}
        self.reports = None
        self.grants = None
        self.tables = {cycle: list(model.groups) for cycle in range(first_cycle - 3, first_cycle)}
        self.choices = {}
        self.snapshots = {}
        self.pulses = {}

    def scheduled_shown(self, cycle):
        """Return the scheduled mask that the fence shows in `cycle` (all DOWN before cycle 0)."""
        return scheduled_mask(self.shown.get(cycle, [DOWN] * self.n))

    def clock(self, fence_shown, reports=None, grants=None, group_write=None):
        """Advance one cycle.

        fence_shown: fence state per port this cycle. reports: per input None or (cls, seq, group, tag),
        read at phase 2. grants: per input None or (cls, seq, outputs), read at phase 3 and issued for
        the next slot.
        group_write: None or (group, outputs)."""
        model = self.model
        self.cycle += 1
        x = self.cycle
        phase = x % PHASES
        model.begin_cycle(x)
        self.shown[x] = list(fence_shown)

        # Choose the candidates of the activations two cycles on from the state at this cycle's start
        for port in range((phase + 2) % PHASES, self.n, PHASES):
            self.choices[(x + 2, port)] = model.choose(port)

        # Learn the slot's reports
        if phase == 3 and self.reports is not None:
            states = self.shown.get(x - 2, [DOWN] * self.n)
            for port, report in enumerate(self.reports):
                if report is not None:
                    cls, seq, group, tag = report
                    model.learn(port, cls, seq, group, states[port], tag)
            self.reports = None

        model.release()

        # Age the active cells and apply the grants strobed in the cycle before
        if phase == 0:
            model.age()
            if self.grants is not None:
                for port, grant in enumerate(self.grants):
                    if grant is not None:
                        model.grant(port, *grant, tx_slot=x // PHASES)
                self.grants = None

        # Apply the fence transitions shown since the cycle before
        if phase == 2:
            before = self.shown.get(x - 2, [DOWN] * self.n)
            after = self.shown[x - 1]
            model.fences({port: (before[port], after[port]) for port in range(self.n) if before[port] != after[port]})

        # Activate the inputs of this phase with the candidates chosen two cycles before
        table = self.tables[x - 3]
        for port in range(phase, self.n, PHASES):
            model.activate(port, self.choices.pop((x, port), None), self.scheduled_shown(x - 1), table)

        # Take this cycle's inputs for later cycles
        if phase == 2 and reports is not None:
            self.reports = list(reports)
        if phase == 3 and grants is not None:
            self.grants = list(grants)
        if group_write is not None:
            model.write_group(*group_write)
        self.tables[x] = list(model.groups)
        self.tables.pop(x - 4, None)

        self.snapshots[x] = self._snapshot(self.scheduled_shown(x))
        self.pulses[x] = (list(model.lost_now), list(model.conflict_now), list(model.past_range_now))
        for old in (x - 3,):
            self.snapshots.pop(old, None)
            self.pulses.pop(old, None)
            self.shown.pop(old - 1, None)
        return self.outputs(x)

    def _snapshot(self, scheduled):
        model = self.model
        grantable = [[[False] * self.n for _ in range(NCLASSES)] for _ in range(self.n)]
        window = [[[0] * self.n for _ in range(NCLASSES)] for _ in range(self.n)]
        cells = [[model.window_entries(port, cls) for cls in range(NCLASSES)] for port in range(self.n)]
        for port in range(self.n):
            for cls in range(NCLASSES):
                for seq, outputs in model.eligible(port, cls, scheduled).items():
                    for output in bits(outputs):
                        grantable[port][cls][output] = True
                        window[port][cls][output] = seq % MC_WINDOW
        released = [list(model.released(port)) for port in range(self.n)]
        return grantable, window, cells, released

    def outputs(self, y):
        """Return the outputs of cycle `y`: the state after cycle y - 2 (released counts after y - 1)."""
        empty = self._empty_snapshot()
        grantable, window, cells, _ = self.snapshots.get(y - 2, empty)
        released = self.snapshots.get(y - 1, empty)[3]
        lost = self.pulses.get(y - 2, ([0] * self.n, None, None))[0]
        _, conflict, past_range = self.pulses.get(y - 1, (None, [False] * self.n, [False] * self.n))
        return McTrackOutputs(grantable, window, cells, released, lost, conflict, past_range)

    def _empty_snapshot(self):
        n = self.n
        cells = [[[(False, seq, 0) for seq in range(MC_WINDOW)] for _ in range(NCLASSES)] for _ in range(n)]
        return (
            [[[False] * n for _ in range(NCLASSES)] for _ in range(n)],
            [[[0] * n for _ in range(NCLASSES)] for _ in range(n)],
            cells,
            [[0] * NCLASSES for _ in range(n)],
        )
