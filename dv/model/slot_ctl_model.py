"""Slot controller reference model

A grant strobed in cycle 4t-1 names answer slot t+L. The route of answer slot s is shown during slot s-1.
The answer of slot s is classified in cycle 4s against the cell of slot s and the scheduled mask of that
cycle, shown from cycle 4s+1 to 4s+4 with the strobe in 4s+1. In-flight counts rise after the grant strobe
and fall after the answer strobe. A latency apply comes in the first cycle of a slot. An apply in cycle c
drops every grant whose answer slot s has 4s >= c, clears the routes shown after c and zeroes the
in-flight counts at the end of c."""

from dataclasses import dataclass

# Import as part of the model package or as a flat module on the path
try:
    from .params import SLOT_MOD, STAMP_W
except ImportError:
    from params import SLOT_MOD, STAMP_W

STAMP_MOD = 1 << STAMP_W

CELL_IDLE, CELL_DATA, CELL_RSVD2, CELL_RSVD3 = range(4)
(FATE_NONE, FATE_FORWARDED, FATE_EMPTY, FATE_MISMATCH, FATE_HEADER_ERROR, FATE_UNEXPECTED,
 FATE_FENCED, FATE_FENCED_SERVED) = range(8)
FATE_NAMES = ["NONE", "FORWARDED", "EMPTY", "MISMATCH", "HEADER_ERROR", "UNEXPECTED", "FENCED", "FENCED_SERVED"]

# Fates whose cell the card served, so the tracker keeps the grant charged
SERVED_FATES = (FATE_FORWARDED, FATE_FENCED_SERVED)

# Counter events of a slot, most significant bit first
EVENT_FATES = (FATE_FORWARDED, FATE_EMPTY, FATE_MISMATCH, FATE_HEADER_ERROR, FATE_UNEXPECTED, FATE_FENCED)


def event_bits(fate):
    """Return the counter event bits of a fate; a served cell that the fence dropped counts as fenced."""
    if fate == FATE_NONE:
        return 0
    if fate == FATE_FENCED_SERVED:
        fate = FATE_FENCED
    return 1 << (len(EVENT_FATES) - 1 - EVENT_FATES.index(fate))


@dataclass(frozen=True)
class Grant:
    valid: bool = False
    port: int = 0
    cls: int = 0


@dataclass(frozen=True)
class Cell:
    present: bool = False
    header_ok: bool = False
    cell_type: int = CELL_IDLE
    dest: int = 0
    cls: int = 0
    stamp: int = 0


@dataclass(frozen=True)
class Answer:
    granted: bool = False
    port: int = 0
    cls: int = 0
    fate: int = FATE_NONE


NO_GRANT = Grant()
NO_ANSWER = Answer()


class SlotCtlModel:
    """Expected outputs of chx_slot_ctl cycle by cycle; `expect` before `step` in every cycle."""

    def __init__(self, nports):
        self.nports = nports
        self.reset()

    def reset(self):
        self.cycle = 0
        self.history = {}
        self.answer = [NO_ANSWER] * self.nports
        self.forward = [False] * self.nports
        self.answer_strobe = False
        self.in_flight_in = [0] * self.nports
        self.in_flight_out = [0] * self.nports
        self.dropped = 0

    def routes(self, answer_slot):
        """Per output (valid, source, class) from the grants of `answer_slot`."""
        route = [(False, 0, 0)] * self.nports
        for source, grant in enumerate(self.history.get(answer_slot, [])):
            if grant.valid:
                route[grant.port] = (True, source, grant.cls)
        return route

    def expect(self):
        """Outputs the DUT shows in the current cycle."""
        slot = self.cycle // 4
        events = [answer.fate if self.answer_strobe else FATE_NONE for answer in self.answer]
        return dict(
            phase=self.cycle % 4,
            slot=slot % SLOT_MOD,
            route=self.routes(slot + 1),
            answer=list(self.answer),
            answer_strobe=self.answer_strobe,
            forward=list(self.forward),
            events=events,
            idle_in=[count == 0 for count in self.in_flight_in],
            idle_out=[count == 0 for count in self.in_flight_out],
            none_in_flight=all(count == 0 for count in self.in_flight_in + self.in_flight_out),
        )

    def step(self, latency, grant_strobe, grants, cells, scheduled, apply):
        """Apply the inputs of the current cycle and advance to the next."""
        slot, phase = divmod(self.cycle, 4)

        # Latency apply drops every grant not yet classified
        if apply:
            for answer_slot in [s for s in self.history if 4 * s >= self.cycle]:
                self.dropped += sum(grant.valid for grant in self.history.pop(answer_slot))

        # In-flight decrements at the answer strobe
        if self.answer_strobe:
            for source, answer in enumerate(self.answer):
                if answer.granted:
                    self.in_flight_in[source] -= 1
                    self.in_flight_out[answer.port] -= 1

        # Classification of the answer slot
        next_strobe = phase == 0
        if phase == 0:
            slot_grants = self.history.pop(slot, [NO_GRANT] * self.nports)
            answers = []
            for source in range(self.nports):
                answers.append(self.classify(slot, source, slot_grants[source], cells[source], scheduled))
            self.answer = answers
            self.forward = [False] * self.nports
            for answer in answers:
                if answer.fate == FATE_FORWARDED:
                    self.forward[answer.port] = True

        # Grant history write and in-flight increments
        if grant_strobe and not apply:
            answer_slot = slot + 1 + latency
            self.history[answer_slot] = list(grants)
            for source, grant in enumerate(grants):
                if grant.valid:
                    self.in_flight_in[source] += 1
                    self.in_flight_out[grant.port] += 1

        if apply:
            self.in_flight_in = [0] * self.nports
            self.in_flight_out = [0] * self.nports

        self.answer_strobe = next_strobe
        self.cycle += 1

    @staticmethod
    def classify(slot, source, grant, cell, scheduled):
        """Fate of input `source` at answer slot `slot`, per the fate table of the specification."""
        matches = (cell.cell_type == CELL_DATA and cell.dest == grant.port and cell.cls == grant.cls
                   and cell.stamp == slot % STAMP_MOD)
        if grant.valid:
            if not (scheduled[source] and scheduled[grant.port]):
                # A matching cell with a good header was served by the card, and its grant stays charged
                fate = FATE_FENCED_SERVED if cell.present and cell.header_ok and matches else FATE_FENCED
            elif not cell.present:
                fate = FATE_EMPTY
            elif not cell.header_ok:
                fate = FATE_HEADER_ERROR
            elif cell.cell_type == CELL_IDLE:
                fate = FATE_EMPTY
            elif matches:
                fate = FATE_FORWARDED
            else:
                fate = FATE_MISMATCH
            return Answer(True, grant.port, grant.cls, fate)
        if cell.present and cell.header_ok and cell.cell_type == CELL_DATA:
            return Answer(False, 0, 0, FATE_UNEXPECTED if scheduled[source] else FATE_FENCED)
        return NO_ANSWER
