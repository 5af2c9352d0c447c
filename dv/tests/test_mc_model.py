"""Multicast model tests: the fabric's MC state and the cards' MC queues driven together."""

import random

import pytest

from model.credit_model import CreditModel, ahead
from model.mc_model import (
    CELL_MC,
    DEGRADED,
    DELIVERED,
    DOWN,
    EMPTY,
    FENCED,
    GROUP_CONFLICT,
    HEADER_ERROR,
    LEARNED,
    LOST_REASONS,
    MC_KNOWN,
    MISMATCH,
    NOT_JUDGED,
    PASS_DECIDED,
    PASS_GRANTED,
    PASS_TRACK,
    PAST_RANGE,
    PAST_SPAN_PROTO,
    PAST_SPAN_TRACK,
    REPEATED,
    RESYNC,
    SEQ_CHECK_MASK,
    STALE,
    UP,
    McGrantError,
    McTrackCycles,
    McTrackModel,
    UplinkCell,
    bits,
    scheduled_mask,
)
from tb import crc
from tb.mc_card import McCardQueues
from tb.mc_header import McDownHeader, McReport, McUpHeader

ALL_CLASSES = (0, 1)
PHASES = 4


def expect(label, seen, expected):
    """Fail with the label, the expected and the seen values."""
    assert seen == expected, f"{label}: expected {expected}, seen {seen}"


class McLoop:
    """Fabric MC model with its cycle timing, credit, and one MC card per port, run slot by slot.

    Every copy is checked as its fate is decided: one fate per copy, the cell forwarded is the cell
    granted, order per output and source class, and only outputs of the cell's group. finish() drains
    the loop and checks that every cell the card did not lose in a reset has one fate per output of
    its group, and that the counters, credit and released counts agree.

    The header of tx slot t carries the released counts of cycle 4t + 1. link_delay: slots from the fabric to the
    card and back each way, so the card builds the uplink cell of slot s in slot s - link_delay and reads
    the header of tx slot t in slot t + link_delay."""

    def __init__(self, nports=4, latency=5, seed=1, mc_rate=0.5, credit_limit=16, report_loss=0.0,
                 up_header_error=0.0, down_header_error=0.0, answer_mismatch=0.0, busy_rate=0.2,
                 partial_rate=0.2, known_range=MC_KNOWN, pass_rule=PASS_DECIDED, learn_in_down=False,
                 act_on_first_down=False, groups=None, queue_cap=48, sources=None,
                 link_delay=0, classes=ALL_CLASSES):
        assert 2 * link_delay < latency, "the card needs a slot to answer"
        self.nports = nports
        self.latency = latency
        self.link_delay = link_delay
        self.rng = random.Random(seed)
        self.mc_rate = mc_rate
        self.report_loss = report_loss
        self.up_header_error = up_header_error
        self.down_header_error = down_header_error
        self.answer_mismatch = answer_mismatch
        self.busy_rate = busy_rate
        self.partial_rate = partial_rate
        self.queue_cap = queue_cap
        self.credit = CreditModel(nports, credit_limit)
        self.model = McTrackModel(nports, latency, credit=self.credit, known_range=known_range,
                                  pass_rule=pass_rule, learn_in_down=learn_in_down)
        self.cycles = McTrackCycles(self.model)
        self.cards = [
            McCardQueues(p, latency, fail=self.fail, known_range=known_range,
                         act_on_first_down=act_on_first_down)
            for p in range(nports)
        ]
        all_ports = (1 << nports) - 1
        self.groups = dict(groups) if groups else {g: self.rng.randrange(1, all_ports + 1) for g in range(8)}
        for group, outputs in self.groups.items():
            self.model.write_group(group, outputs)
        self.sources = list(range(nports)) if sources is None else list(sources)
        self.state = [DOWN] * nports
        self.slot = 0
        self.uid = 0
        self.cells = {}
        self.fates = {}
        self.last_delivered = {}
        self.fate_position = 0
        self.delivered_read = [[0, 0] for _ in range(nports)]
        self.events = {}
        self.silent_until = [0] * nports
        self.deaf_until = [0] * nports
        self.readmit_at = {}
        self.arrivals_on = [True] * nports
        self.checks = dict(copies=0, orders=0, answers=0)
        self.uplink_pipe = {}
        self.header_pipe = {}
        self.classes = classes
        self.arrival_groups = {}
        self.report_filter = None
        self.exempt = set()
        self.block_resets = 0
        self.retired = []

    def fail(self, message):
        raise AssertionError(f"slot {self.slot}: {message}")

    # Scenario

    def at(self, slot, action, *args):
        """Schedule a fence transition ("fence", port, state), a card reset ("reset", port) or a call
        ("call", function) at `slot`."""
        self.events.setdefault(slot, []).append((action,) + args)

    def bring_up(self, ports, slot=0):
        """Take ports through RESYNC to UP from `slot`."""
        for port in ports:
            self.at(slot, "fence", port, RESYNC)
            self.at(slot + 1, "fence", port, UP)

    def readmit(self, port, slot):
        """Take a RESYNC port to UP at `slot` or once nothing is in flight to or from it."""
        self.readmit_at[port] = slot

    # Slot

    def step(self):
        slot = self.slot
        model = self.model
        first = slot * PHASES
        self._arrivals(slot)

        # Build each card's uplink cell for the slot it enters in
        entering = slot + self.link_delay
        pipe = self.uplink_pipe.setdefault(entering, {})
        for port in range(self.nports):
            if slot < self.silent_until[port]:
                continue
            uplink = self.cards[port].uplink(entering)
            cell = UplinkCell(header_ok=self.rng.random() >= self.up_header_error)
            if uplink.cell is not None:
                cell.cell_type = CELL_MC
                cell.dest = uplink.cell.seq & SEQ_CHECK_MASK
                cell.cls = uplink.cell.cls
                cell.stamp = uplink.stamp
                if self.rng.random() < self.answer_mismatch:
                    cell.stamp ^= 1
            pipe[port] = (uplink, cell)

        # Judge the answers with the fence states of cycle 4s
        uplinks = {}
        for port, (uplink, cell) in self.uplink_pipe.pop(slot, {}).items():
            position = len(model.fates)
            model.answer(port, slot, cell, scheduled_mask(self.state))
            for fate in model.fates[position:]:
                self.checks["answers"] += 1
                if fate.reason == DELIVERED and (uplink.cell is None or fate.tag != uplink.cell.uid):
                    self.fail(f"input {port} forwarded cell {fate.tag} of the grant, but sent "
                              f"{None if uplink.cell is None else uplink.cell.uid}")
            uplinks[port] = (uplink, cell.header_ok)
            if cell.header_ok:
                self._freed(port, uplink.freed_cls, self.delivered_read[port][uplink.freed_cls])
        for port in range(self.nports):
            if port not in uplinks:
                model.answer(port, slot, None, scheduled_mask(self.state))

        # Apply the slot's fence transitions and card resets, shown from cycle 4s + 1
        old_state = list(self.state)
        for event in self.events.pop(slot, []):
            if event[0] == "fence":
                self.state[event[1]] = event[2]
            elif event[0] == "reset":
                self._card_reset(event[1], slot)
            elif event[0] == "call":
                event[1]()
            elif event[0] == "block_reset":
                self._block_reset(slot)
                old_state = list(self.state)
        for port, when in list(self.readmit_at.items()):
            if slot >= when and self.state[port] == RESYNC and model.in_flight(port) == (0, 0):
                self.state[port] = UP
                del self.readmit_at[port]
        self.cycles.clock(old_state)
        outputs = self.cycles.clock(self.state)

        # Send each downlink header with the released counts of its cycle
        self._send_headers(slot, outputs.released)
        reports = [None] * self.nports
        for port, (uplink, header_ok) in uplinks.items():
            report = uplink.report
            if header_ok and report.valid and self.rng.random() >= self.report_loss:
                if self.report_filter is None or self.report_filter(slot, port, report):
                    reports[port] = (report.cls, report.seq, report.group, uplink.report_uid)
        outputs = self.cycles.clock(self.state, reports=reports)

        # Grant from the flags that commit reads, masked with the fence states of this slot
        grants = self._schedule(outputs)
        self.cycles.clock(self.state, grants=grants)
        self._check_fates()

        # Deliver the headers that reach the cards in this slot
        for port, args in self.header_pipe.pop(slot, []):
            readable = slot >= self.deaf_until[port] and self.rng.random() >= self.down_header_error
            self.cards[port].downlink(args[0], readable, *args[1:4])
            if readable:
                self.delivered_read[port] = list(args[-1])
        for port, card in enumerate(self.cards):
            if card.needs_down and slot >= self.silent_until[port]:
                card.needs_down = False
                self._silence(port, slot + 1)
        self.slot += 1

    def _send_headers(self, slot, released):
        issued = self.model.issued.get(slot, {})
        arrival = self.header_pipe.setdefault(slot + self.link_delay, [])
        for port in range(self.nports):
            record = issued.get(port)
            grant = None if record is None else (record.cls, record.seq, record.stamp)
            arrival.append((port, (slot, self.state[port], tuple(released[port]), grant,
                                   tuple(self.credit.delivered[port]))))

    def _arrivals(self, slot):
        for port in self.sources:
            card = self.cards[port]
            if not self.arrivals_on[port] or card.held() >= self.queue_cap:
                continue
            if self.rng.random() >= self.mc_rate:
                continue
            cls = self.rng.choice(self.classes)
            group = self.rng.choice(self.arrival_groups.get(port, sorted(self.groups)))
            self.add_cell(port, cls, group)

    def add_cell(self, port, cls, group):
        """Queue one MC cell at a card and return its id."""
        uid = self.uid
        self.cells[uid] = (port, cls, group, self.groups[group])
        self.cards[port].arrive(cls, group, self.slot, uid)
        self.uid += 1
        return uid

    def _block_reset(self, slot):
        """Reset the fabric: a new model, credit and tracker timing with every port DOWN. The cards keep
        their cells, and those they hold now need not reach every output afterwards."""
        self._check_fates()
        old = self.model
        self.retired.append(old)
        self.credit = CreditModel(self.nports, self.credit.limit[0][0])
        self.model = McTrackModel(self.nports, self.latency, credit=self.credit, known_range=old.known_range,
                                  pass_rule=old.pass_rule, learn_in_down=old.learn_in_down)
        for group, outputs in self.groups.items():
            self.model.write_group(group, outputs)
        self.cycles = McTrackCycles(self.model, first_cycle=slot * PHASES)
        self.fate_position = 0
        self.state = [DOWN] * self.nports
        self.readmit_at = {}
        for card in self.cards:
            self.exempt.update(cell.uid for queue in card.queues for cell in queue)
            self.exempt.update(uid for uid, *_ in card.unnumbered)
        self.block_resets += 1

    def _freed(self, port, cls, count):
        """Take a freed count of one class unless it is ahead of granted."""
        if not ahead(count, self.credit.granted[port][cls]):
            self.credit.freed[port][cls] = count

    def _card_reset(self, port, slot):
        """Reset the card: it loses its MC queue and reads headers again from the next slot."""
        self.cards[port].reset()
        self.deaf_until[port] = slot + 1
        self._silence(port, slot)

    def _silence(self, port, slot):
        """Send no cell for three slots, so that the port goes DOWN two slots after the first gap."""
        self.silent_until[port] = slot + 3
        if self.state[port] != DOWN:
            self.at(slot + self.link_delay + 2, "fence", port, DOWN)

    def _schedule(self, outputs):
        """Grant MC cells from the grantable flags: each input its oldest grantable cell, high class
        first, to the free outputs with credit; some outputs are busy with unicast and some grants
        take one output of the set."""
        scheduled = scheduled_mask(self.state)
        busy = sum(1 << j for j in range(self.nports) if self.rng.random() < self.busy_rate)
        grants = [None] * self.nports
        inputs = list(range(self.nports))
        self.rng.shuffle(inputs)
        for port in inputs:
            if not scheduled >> port & 1:
                continue
            for cls in ALL_CLASSES:
                flags = outputs.grantable[port][cls]
                credit = sum(1 << j for j in range(self.nports) if self.credit.has_credit(j, cls))
                free = sum(1 << j for j in range(self.nports) if flags[j]) & credit & scheduled & ~busy
                if not free:
                    continue
                windows = {outputs.window[port][cls][j] for j in bits(free)}
                oldest = min(windows, key=lambda w: (w - self.model.queue(port, cls).base) % PHASES)
                seq = outputs.cells[port][cls][oldest][1]
                free &= sum(1 << j for j in bits(free) if outputs.window[port][cls][j] == oldest)
                if self.rng.random() < self.partial_rate and len(bits(free)) > 1:
                    free = 1 << self.rng.choice(bits(free))
                grants[port] = (cls, seq, free)
                busy |= free
                break
        return grants

    def _check_fates(self):
        for fate in self.model.fates[self.fate_position:]:
            key = (fate.tag, fate.output)
            port, cls, group, outputs = self.cells[fate.tag]
            self.checks["copies"] += 1
            if key in self.fates:
                self.fail(f"copy of cell {fate.tag} to output {fate.output}: {fate.reason} after {self.fates[key]}")
            if (port, cls) != (fate.port, fate.cls) or not outputs >> fate.output & 1:
                self.fail(f"copy of cell {fate.tag} (input {port} class {cls} group {group} outputs {outputs:#x}) "
                          f"to output {fate.output} from input {fate.port} class {fate.cls}")
            self.fates[key] = fate.reason
            if fate.reason == DELIVERED:
                order = (fate.output, fate.port, fate.cls)
                last = self.last_delivered.get(order)
                self.checks["orders"] += 1
                if last is not None and last > fate.tag:
                    self.fail(f"output {fate.output} got cell {fate.tag} of input {fate.port} class {fate.cls} "
                              f"after cell {last}")
                self.last_delivered[order] = fate.tag
        self.fate_position = len(self.model.fates)

    # Runs

    def run(self, slots):
        for _ in range(slots):
            self.step()

    def drain(self, limit=4000):
        """Stop arrivals and errors, bring every port UP and run until every card is empty and
        nothing is in flight."""
        self.arrivals_on = [False] * self.nports
        self.down_header_error = 0.0
        self.up_header_error = 0.0
        self.report_loss = 0.0
        self.answer_mismatch = 0.0
        pending = set(range(self.nports))
        for _ in range(limit):
            for port in list(pending):
                if self.slot < self.silent_until[port] or any(
                    e[1] == port for events in self.events.values() for e in events
                ):
                    continue
                if self.state[port] == DOWN:
                    self.at(self.slot + 1, "fence", port, RESYNC)
                    self.readmit(port, self.slot + 4)
                elif self.state[port] == RESYNC and port not in self.readmit_at:
                    self.readmit(port, self.slot)
                elif self.state[port] == DEGRADED:
                    self.at(self.slot + 1, "fence", port, UP)
                else:
                    pending.discard(port)
            if not pending and self._empty():
                return
            self.step()
        held = [card.held() for card in self.cards]
        self.fail(f"MC loop did not drain in {limit} slots: cards hold {held}, states {self.state}, "
                  f"grants in flight {[self.model.in_flight(p) for p in range(self.nports)]}")

    def _empty(self):
        return (all(card.held() == 0 for card in self.cards) and not self.model.history and not self.events
                and not any(up.cell for pipe in self.uplink_pipe.values() for up, _ in pipe.values()))

    def finish(self):
        """Drain, then check every cell's copies, the counters, credit and the released counts."""
        self.drain()
        self.run(self.link_delay + 4)
        model = self.model
        lost_by_card = set()
        for card in self.cards:
            lost_by_card.update(card.lost)
        for uid, (port, cls, group, outputs) in self.cells.items():
            if uid in lost_by_card or uid in self.exempt:
                continue
            fated = sum(1 << j for j in range(self.nports) if (uid, j) in self.fates)
            if fated != outputs:
                self.fail(f"cell {uid} of input {port} class {cls} group {group}: copies to {outputs:#x}, "
                          f"fates for {fated:#x}")
        counters = [c for m in self.retired + [model] for c in m.counters]
        delivered = sum(1 for reason in self.fates.values() if reason == DELIVERED)
        expect("copies forwarded", sum(c.copies_forwarded for c in counters), delivered)
        expect("copies delivered", sum(c.copies_delivered for c in counters), delivered)
        for reason in LOST_REASONS:
            counted = sum(c.copies_lost[reason] for c in counters)
            expect(f"copies lost ({reason})", counted, sum(1 for r in self.fates.values() if r == reason))
        expect("conflicts", sum(c.conflicts for c in counters), 0)
        expect("reports past the range", sum(c.past_range for c in counters), 0)
        for output in range(self.nports):
            expect(f"output {output} granted minus delivered", self.credit.granted[output], self.credit.delivered[output])
        for port, card in enumerate(self.cards):
            for cls in ALL_CLASSES:
                base = model.queue(port, cls).base
                expect(f"port {port} class {cls} released count at the card", card.released_index[cls] % 256, base)
                expect(f"port {port} class {cls} released count read", card.read_released[cls], base)
        stale_deepest = max(c.stale_deepest for c in counters)
        assert stale_deepest <= MC_KNOWN, f"a stale report lay {stale_deepest} below the base"
        return dict(cells=len(self.cells), delivered=delivered, lost=len(self.fates) - delivered,
                    lost_by_card=len(lost_by_card), slots=self.slot, stale_deepest=stale_deepest, **self.checks)


def lost_counts(loop):
    """Return the lost copies per reason."""
    return {reason: sum(1 for r in loop.fates.values() if r == reason) for reason in LOST_REASONS}


# Loop runs


def test_clean_loop_delivers_every_copy():
    """Every port UP, no errors: every copy of every cell is delivered, none lost."""
    print("MC loop, 4 ports, no errors, 3,000 slots")
    loop = McLoop(seed=1)
    loop.bring_up(range(4))
    loop.run(3000)
    result = loop.finish()
    print(result)
    expect("lost copies", result["lost"], 0)
    assert result["delivered"] > 3000, result


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_errors_keep_order_and_count_every_copy(seed):
    """Lost reports, uplink and downlink header errors and mismatched answers: no copy is delivered
    twice or out of order, and every copy is delivered or counted with its reason."""
    print(f"MC loop with errors, seed {seed}")
    loop = McLoop(seed=seed, report_loss=0.05, up_header_error=0.02, down_header_error=0.02, answer_mismatch=0.02)
    loop.bring_up(range(4))
    loop.run(4000)
    result = loop.finish()
    lost = lost_counts(loop)
    print(result, lost)
    for reason in (EMPTY, HEADER_ERROR, MISMATCH):
        assert lost[reason] > 0, f"no copy lost as {reason}: the run does not reach that fate"


def fence_scenario(loop, seed, nports, first, last, kinds):
    """Schedule one fence or card reset event every 350 slots on a random port."""
    rng = random.Random(seed)
    for start in range(first, last, 350):
        port = rng.randrange(nports)
        kind = rng.choice(kinds)
        if kind == "down":
            loop.at(start, "fence", port, DOWN)
            loop.at(start + 30, "fence", port, RESYNC)
            loop.readmit(port, start + 60)
        elif kind == "degraded":
            loop.at(start, "fence", port, DEGRADED)
            loop.at(start + 50, "fence", port, UP)
        elif kind == "reset":
            loop.at(start, "reset", port)
            loop.at(start + 20, "fence", port, RESYNC)
            loop.readmit(port, start + 50)
        else:
            loop.at(start, "fence", port, DOWN)
            loop.at(start + 10, "reset", port)
            loop.at(start + 40, "fence", port, RESYNC)
            loop.readmit(port, start + 70)


@pytest.mark.parametrize("seed", [5, 6, 7])
def test_fences_and_card_resets_under_errors(seed):
    """Ports flap through DOWN, DEGRADED and back, and cards reset, all under errors."""
    print(f"MC loop with fences and card resets, seed {seed}")
    loop = McLoop(nports=6, seed=seed, report_loss=0.03, up_header_error=0.01, down_header_error=0.01,
                  answer_mismatch=0.01)
    loop.bring_up(range(6))
    fence_scenario(loop, seed, 6, 200, 5000, ["down", "degraded", "reset", "reset_down"])
    loop.run(5200)
    result = loop.finish()
    lost = lost_counts(loop)
    print(result, lost)
    assert lost[FENCED] > 0, "no copy lost as fenced"
    assert result["lost_by_card"] > 0, "no cell lost in a card reset"


@pytest.mark.xfail(strict=True, reason="The first header that shows DOWN carries B from before the input fence "
                   "moves it, so a card that acts on it numbers its kept cells from that B and the next header "
                   "drops them unsent")
@pytest.mark.parametrize("seed", [5])
def test_fences_with_cards_acting_on_the_first_down_header(seed):
    """Fences under errors with cards that act on the first header that shows DOWN."""
    print(f"MC loop with fences, cards acting on the first DOWN header, seed {seed}")
    loop = McLoop(nports=6, seed=seed, report_loss=0.03, up_header_error=0.01, down_header_error=0.01,
                  answer_mismatch=0.01, act_on_first_down=True)
    loop.bring_up(range(6))
    fence_scenario(loop, seed, 6, 200, 5000, ["down", "degraded"])
    loop.run(5200)
    result = loop.finish()
    print(result, lost_counts(loop))
    assert lost_counts(loop)[FENCED] > 0, "no copy lost as fenced"


# Tracker timing


class CycleBench:
    """McTrackCycles on 4 ports, every port UP unless set, one call a cycle."""

    def __init__(self, groups, nports=4, **options):
        self.model = McTrackModel(nports, latency=5, **options)
        for group, outputs in groups.items():
            self.model.write_group(group, outputs)
        self.cycles = McTrackCycles(self.model)
        self.state = [UP] * nports
        self.trace = []

    def run_to(self, cycle, reports=None, grants=None, group_write=None):
        """Clock up to and including `cycle`; reports go in at phase 2, grants at phase 3 and a group
        write in any phase of it."""
        while self.cycles.cycle < cycle:
            x = self.cycles.cycle + 1
            last = x == cycle
            outputs = self.cycles.clock(self.state, reports=reports if last else None,
                                        grants=grants if last else None, group_write=group_write if last else None)
            self.trace.append(outputs)
        return self.trace[-1]


def entry(outputs, port, cls, seq):
    """Return the window entry (active, seq, age) of cell `seq`."""
    return outputs.cells[port][cls][seq % 4]


def test_cycles_learn_activate_grant_release():
    """One cell of group {1, 2} at input 0: learned in cycle 3, chosen in 6, activated in 8 and shown from
    10; grants strobed in 11 and 15 are seen from 14 and 18, and the release in 17 shows from 18."""
    print("MC tracker timing: learn, activate, grant, release")
    bench = CycleBench({1: 0b0110})
    report = [(0, 0, 1, "cell 0"), None, None, None]
    out = bench.run_to(2, reports=report)
    out = bench.run_to(4)
    expect("conflict pulse", out.conflict, [False] * 4)
    expect("learned", bench.model.queue(0, 0).known[0].group, 1)
    out = bench.run_to(9)
    expect("entry in cycle 9", entry(out, 0, 0, 0), (False, 0, 0))
    out = bench.run_to(10)
    expect("entry in cycle 10", entry(out, 0, 0, 0), (True, 0, 0))
    expect("grantable in cycle 10", out.grantable[0][0], [False, True, True, False])
    out = bench.run_to(11, grants=[(0, 0, 0b0010), None, None, None])
    out = bench.run_to(13)
    expect("grantable in cycle 13", out.grantable[0][0], [False, True, True, False])
    out = bench.run_to(14)
    expect("grantable in cycle 14", out.grantable[0][0], [False, False, True, False])
    expect("age in cycle 14", entry(out, 0, 0, 0), (True, 0, 1))
    expect("grant history", [(g.tx_slot, g.answer_slot, g.stamp, g.outputs) for g in bench.model.history[8].values()],
           [(3, 8, 8, 0b0010)])
    out = bench.run_to(15, grants=[(0, 0, 0b0100), None, None, None])
    out = bench.run_to(17)
    expect("released in cycle 17", out.released[0], [0, 0])
    out = bench.run_to(18)
    expect("released in cycle 18", out.released[0], [1, 0])
    expect("entry in cycle 18", entry(out, 0, 0, 0), (True, 0, 2))
    expect("grantable in cycle 18", out.grantable[0][0], [False] * 4)
    out = bench.run_to(19)
    expect("entry 0 in cycle 19", out.cells[0][0][0], (False, 4, 0))


def test_cycles_activation_phase_and_class_turns():
    """Input 2 learns two cells of each class in RESYNC (cycles 3 to 15) and is UP from cycle 17. It
    activates one cell a slot at phase 2 from cycle 18, the high class first and then the classes in
    turn, each candidate chosen from the state two cycles before."""
    print("MC tracker timing: activation phase and class turns")
    bench = CycleBench({3: 0b1000})
    bench.state[2] = RESYNC
    for slot, (cls, seq) in enumerate([(1, 0), (0, 0), (0, 1), (1, 1)]):
        bench.run_to(4 * slot + 2, reports=[None, None, (cls, seq, 3, f"{cls}.{seq}"), None])
    bench.run_to(16)
    expect("active cells in RESYNC", [bench.model.queue(2, c).active_count() for c in ALL_CLASSES], [0, 0])
    bench.state[2] = UP
    activations = []
    seen = {0: 0, 1: 0}
    for cycle in range(17, 40):
        bench.run_to(cycle)
        for cls in ALL_CLASSES:
            count = bench.model.queue(2, cls).active_count()
            if count > seen[cls]:
                activations.append((cycle, cls))
                seen[cls] = count
    expect("activations (cycle, class)", activations, [(18, 0), (22, 1), (26, 0), (30, 1)])


@pytest.mark.parametrize("write_cycle, residue", [(13, 0b0100), (14, 0b0010)])
def test_cycles_group_write_reaches_activation_three_cycles_on(write_cycle, residue):
    """Input 0 is UP from cycle 13 and activates its cell in cycle 16. A group write strobed in cycle 13
    sets the residue; one strobed in cycle 14 comes too late."""
    bench = CycleBench({1: 0b0010})
    bench.state[0] = RESYNC
    bench.run_to(2, reports=[(0, 0, 1, "cell 0"), None, None, None])
    bench.run_to(12)
    bench.state[0] = UP
    bench.run_to(write_cycle, group_write=(1, 0b0100))
    bench.run_to(15)
    expect("active before cycle 16", bench.model.queue(0, 0).active_count(), 0)
    bench.run_to(16)
    expect("residue", bench.model.queue(0, 0).active[0].residue, residue)


def test_cycles_fence_masks_and_lost_pulse():
    """Output 2 leaving at the start of slot 5 is taken in cycle 22, masks the flags from cycle 23 and
    shows its lost copies in mc_csr_lost in cycle 24."""
    print("MC tracker timing: output fence")
    bench = CycleBench({1: 0b0110})
    bench.run_to(2, reports=[(0, 0, 1, "cell 0"), None, None, None])
    out = bench.run_to(20)
    expect("grantable before the fence", out.grantable[0][0], [False, True, True, False])
    bench.state[2] = DOWN
    out = bench.run_to(21)
    out = bench.run_to(22)
    expect("grantable in cycle 22", out.grantable[0][0], [False, True, True, False])
    out = bench.run_to(23)
    expect("grantable in cycle 23", out.grantable[0][0], [False, True, False, False])
    expect("lost pulse in cycle 23", out.lost, [0, 0, 0, 0])
    out = bench.run_to(24)
    expect("lost pulse in cycle 24", out.lost, [1, 0, 0, 0])
    expect("fate", [(f.cycle, f.output, f.reason) for f in bench.model.fates], [(22, 2, FENCED)])


# Learning


def model_with_base(base, **options):
    """Return a 4-port model whose input 0 class 0 has released `base` cells."""
    model = McTrackModel(4, latency=5, **options)
    queue = model.queue(0, 0)
    queue.base = base % 256
    queue.released_total = base
    return model


def test_mr6_stale_reports_never_alias():
    """MR-6: B = 150. Offsets 0 and 63 are learned, and 64 and 127 are past the range and counted.
    Reports 64 and 128 below B are stale: no count, no group stored and the known range unchanged."""
    print("MC learning by offset from the base")
    model = model_with_base(150)
    queue = model.queue(0, 0)
    counters = model.counters[0]
    expect("offset 0", model.learn(0, 0, 150, 5), LEARNED)
    expect("offset 63", model.learn(0, 0, (150 + 63) % 256, 6), LEARNED)
    known = dict((seq, cell.group) for seq, cell in queue.known.items())
    expect("64 below", model.learn(0, 0, 150 - 64, 9), STALE)
    expect("128 below", model.learn(0, 0, 150 - 128, 9), STALE)
    expect("known after the stale reports", dict((s, c.group) for s, c in queue.known.items()), known)
    expect("protocol errors after the stale reports", (counters.conflicts, counters.past_range), (0, 0))
    expect("offset 64", model.learn(0, 0, (150 + 64) % 256, 1), PAST_RANGE)
    expect("offset 127", model.learn(0, 0, (150 + 127) % 256, 1), PAST_RANGE)
    expect("reports past the range", counters.past_range, 2)
    expect("stale reports", counters.stale, 2)
    expect("known", dict((s, c.group) for s, c in queue.known.items()), known)


@pytest.mark.parametrize("past_span, outcome", [(PAST_SPAN_TRACK, STALE), (PAST_SPAN_PROTO, PAST_RANGE)])
def test_mr6_report_140_below_base(past_span, outcome):
    """A report 140 below B (offset 116) is stale with the tracker section's split (64 to 95 past the
    range) and past the range with the loop rules' split (64 to 127), so the two sections disagree on
    it. A card that follows the loop rules never sends it: its stale reports lie at most 64 below B,
    which every loop run in this file checks."""
    model = model_with_base(150, past_span=past_span)
    expect("140 below", model.learn(0, 0, 10, 9), outcome)
    expect("known", model.queue(0, 0).known, {})


def test_learning_repeat_conflict_and_down():
    """A repeat changes nothing, another group is a conflict that keeps the stored group, and a report
    while the input shows DOWN is not judged."""
    model = model_with_base(0)
    expect("first", model.learn(0, 0, 3, 7), LEARNED)
    expect("repeat", model.learn(0, 0, 3, 7), REPEATED)
    expect("conflict", model.learn(0, 0, 3, 8), GROUP_CONFLICT)
    expect("stored group", model.queue(0, 0).known[3].group, 7)
    expect("conflicts", model.counters[0].conflicts, 1)
    expect("DOWN", model.learn(0, 0, 4, 7, state=DOWN), NOT_JUDGED)
    expect("known after DOWN report", sorted(model.queue(0, 0).known), [3])
    expect("RESYNC", model.learn(0, 0, 4, 7, state=RESYNC), LEARNED)


# Grants


def test_mr1_copy_granted_once():
    """MR-1: input 3 holds cell 9 with residue {5, 6}. A grant of {5} and then {6} empties it; a second
    grant of {6} is refused, and so is a grant of a younger cell to an output the older cell still needs."""
    print("MC grants: no copy twice, order per output")
    model = McTrackModel(8, latency=5)
    model.queue(3, 0).base = 9
    model.queue(3, 0).released_total = 9
    model.write_group(1, 0b0110_0000)
    model.learn(3, 0, 9, 1)
    model.learn(3, 0, 10, 1)
    every = 0xFF
    model.activate(3, (0, 9), every)
    model.activate(3, (0, 10), every)
    expect("eligible", model.eligible(3, 0, every), {9: 0b0110_0000})
    with pytest.raises(McGrantError):
        model.grant(3, 0, 10, 0b0100_0000, tx_slot=1)
    model.grant(3, 0, 9, 0b0010_0000, tx_slot=1)
    expect("eligible after {5}", model.eligible(3, 0, every), {9: 0b0100_0000, 10: 0b0010_0000})
    model.grant(3, 0, 9, 0b0100_0000, tx_slot=2)
    with pytest.raises(McGrantError):
        model.grant(3, 0, 9, 0b0100_0000, tx_slot=3)
    expect("released", model.release(), [(3, 0)])
    expect("base", model.queue(3, 0).base, 10)


def release_rate(latency, known_range, slots=2400, warmup=800):
    """Run one input's class 0 MC stream at 0.7 cells a slot to output 1, with half the loop latency on
    each link, and return the cells released a slot."""
    loop = McLoop(latency=latency, known_range=known_range, mc_rate=0.7, busy_rate=0.0, partial_rate=0.0,
                  groups={0: 0b0010}, sources=[0], classes=(0,), queue_cap=120, credit_limit=4 * latency,
                  link_delay=(latency - 1) // 2)
    loop.bring_up(range(4))
    loop.run(warmup)
    before = loop.model.counters[0].released
    loop.run(slots)
    return (loop.model.counters[0].released - before) / slots, loop.link_delay


@pytest.mark.parametrize("latency", [32, 64])
def test_mr2_known_range_keeps_the_input_fed(latency):
    """MR-2: with 64 known cells one queue releases its 0.7 cells a slot at L = 32 and L = 64; with 16
    known cells it is held to 16 cells in each round trip of the released count and the report."""
    rate_64, delay = release_rate(latency, 64)
    rate_16, _ = release_rate(latency, 16)
    print(f"L = {latency}: {rate_64:.3f} cells a slot with 64 known, {rate_16:.3f} with 16")
    assert rate_64 >= 0.66, f"L = {latency}: {rate_64:.3f} cells a slot with 64 known cells"
    assert rate_16 <= 17 / (2 * delay), f"L = {latency}: {rate_16:.3f} cells a slot with 16 known cells"


# Fences and card resets


def mr4_loop(learn_in_down, reset_while_down):
    """Port 5 of 8 sends MC cells of groups 0 to 3, goes DOWN at slot 300 and its card resets; the new
    card's cells name groups 4 to 7, which map to other outputs."""
    groups = {0: 0b0000_0011, 1: 0b0000_0110, 2: 0b0000_1100, 3: 0b0100_1000,
              4: 0b1001_0000, 5: 0b1000_0001, 6: 0b0110_0000, 7: 0b0000_0101}
    loop = McLoop(nports=8, sources=[5], mc_rate=0.6, groups=groups, learn_in_down=learn_in_down, busy_rate=0.3)
    loop.arrival_groups[5] = [0, 1, 2, 3]
    loop.bring_up(range(8))

    def new_groups():
        loop.arrival_groups[5] = [4, 5, 6, 7]

    loop.at(300, "fence", 5, DOWN)
    if reset_while_down:
        loop.at(340, "reset", 5)
    else:
        loop.at(320, "fence", 5, RESYNC)
        loop.at(360, "reset", 5)
    loop.at(341 if reset_while_down else 361, "call", new_groups)
    loop.at(400, "fence", 5, RESYNC)
    loop.readmit(5, 430)
    return loop


def test_mr4_card_reset_in_resync_learns_the_new_groups():
    """MR-4: port 5 goes DOWN, learns cells again in RESYNC, and its card resets (RESYNC to DOWN). The
    new card numbers its cells from the released count; no report conflicts and every copy of a new
    cell goes to the outputs of its own group."""
    print("MR-4: card reset in RESYNC")
    loop = mr4_loop(learn_in_down=False, reset_while_down=False)
    loop.run(359)
    known = sum(len(loop.model.queue(5, cls).known) for cls in ALL_CLASSES)
    assert known > 0, "the fabric learned no cell in RESYNC before the card reset"
    loop.run(700)
    result = loop.finish()
    print(result)
    assert result["lost_by_card"] > 0, "the card reset lost no cell"


def test_mr4_card_reset_while_down_with_reports_judged_in_down_only_by_rule():
    """A card reset while the port is already DOWN: reports are not judged in DOWN, so nothing the old
    card reported survives into the new card's numbering."""
    print("MR-4: card reset while DOWN, reports not judged in DOWN")
    loop = mr4_loop(learn_in_down=False, reset_while_down=True)
    loop.run(1000)
    print(loop.finish())


@pytest.mark.xfail(strict=True, reason="Reports learned in every fence state survive a card reset while the port "
                   "is DOWN, because no DOWN entry forgets them, and the new card's cells conflict with them")
def test_mr4_card_reset_while_down_with_reports_learned_in_down():
    """The same card reset while DOWN with every report learned in every fence state."""
    print("MR-4: card reset while DOWN, reports learned in DOWN")
    loop = mr4_loop(learn_in_down=True, reset_while_down=True)
    loop.run(1000)
    print(loop.finish())


def pass_rule_loop(pass_rule):
    """One cell of input 0 with group {2, 3}: output 2 is DOWN at activation and output 3 has no credit,
    so no copy is granted. Input 0 then goes DOWN, outputs 2 and 3 come back and input 0 is readmitted."""
    loop = McLoop(mc_rate=0.0, groups={0: 0b1100}, pass_rule=pass_rule, busy_rate=0.0)
    loop.bring_up([0, 1, 3])
    loop.credit.limit[3] = [0, 0]
    loop.run(2)
    uid = loop.add_cell(0, 0, 0)
    loop.run(40)
    assert loop.fates.get((uid, 2)) == FENCED, "the copy to output 2 was not lost at activation"

    def credit_back():
        loop.credit.limit[3] = [16, 16]

    loop.at(60, "fence", 0, DOWN)
    loop.at(70, "fence", 2, RESYNC)
    loop.at(71, "fence", 2, UP)
    loop.at(75, "call", credit_back)
    loop.at(80, "fence", 0, RESYNC)
    loop.readmit(0, 100)
    loop.run(100)
    return loop.finish()


def test_input_fence_passes_cells_with_lost_copies():
    """B moves past the youngest cell with a copy granted or counted lost, so the cell whose copy to
    output 2 was lost at activation is passed, its copy to 3 is lost, and no copy gets a second fate."""
    print("Input fence, pass rule: granted or counted")
    result = pass_rule_loop(PASS_DECIDED)
    print(result)
    expect("delivered", result["delivered"], 0)
    expect("lost", result["lost"], 2)


@pytest.mark.xfail(strict=True, reason="B moved only past cells with a granted copy leaves a cell whose copy was "
                   "lost at activation, so it is learned again and the lost copy is delivered")
@pytest.mark.parametrize("pass_rule", [PASS_GRANTED, PASS_TRACK])
def test_input_fence_passes_only_granted_cells(pass_rule):
    """The same case with B moved past granted cells only (and the cells emptied by the output fence)."""
    print(f"Input fence, pass rule {pass_rule}")
    print(pass_rule_loop(pass_rule))


def down_header_loop(act_on_first_down):
    """Input 0 holds cell a (group {1, 2}) and cell b (group {2}); output 2 has no credit, so a is granted
    to output 1 only and b waits behind it. Input 0 goes DOWN, so B passes a but not b."""
    loop = McLoop(mc_rate=0.0, groups={0: 0b0110, 1: 0b0100}, busy_rate=0.0, act_on_first_down=act_on_first_down)
    loop.bring_up(range(4))
    loop.credit.limit[2] = [0, 0]
    loop.run(2)
    loop.add_cell(0, 0, 0)
    loop.add_cell(0, 0, 1)
    loop.run(40)
    expect("base before the fence", loop.model.queue(0, 0).base, 0)

    def credit_back():
        loop.credit.limit[2] = [16, 16]

    loop.at(50, "fence", 0, DOWN)
    loop.at(55, "call", credit_back)
    loop.at(70, "fence", 0, RESYNC)
    loop.readmit(0, 90)
    loop.run(100)
    return loop.finish()


def test_down_header_pair_keeps_the_waiting_cell():
    """The header of the slot in which input 0 enters DOWN carries B = 0 from before the input fence and
    the next one B = 1. The card acts on the second only, keeps cell b under its number, and b is
    delivered after readmission."""
    print("DOWN headers, card acting on the second of two")
    result = down_header_loop(act_on_first_down=False)
    print(result)
    expect("delivered", result["delivered"], 2)
    expect("lost", result["lost"], 1)


@pytest.mark.xfail(strict=True, reason="A card that acts on the first DOWN header numbers cell b from the B of "
                   "cycle 4t + 1, which the input fence then passes, so the next header drops b unsent")
def test_down_header_acting_on_the_first():
    """The same case with a card that acts on the first header that shows DOWN."""
    print("DOWN headers, card acting on the first")
    print(down_header_loop(act_on_first_down=True))


def test_mr5_lost_report_of_the_base_cell_repeats_within_8_slots():
    """MR-5: one class-0 queue waits on its base cell while new cells of both classes keep arriving.
    The report of the base cell is lost, and the fabric learns it within 8 slots of the loss."""
    print("MR-5: lost report of the base cell")
    loop = McLoop(nports=4, sources=[0], mc_rate=0.7, busy_rate=0.0, groups={0: 0b0010, 1: 0b0100})
    loop.bring_up(range(4))
    loop.run(200)
    lost = {}

    def drop_base(slot, port, report):
        queue = loop.model.queue(port, report.cls)
        if not lost and port == 0 and report.cls == 0 and report.seq == queue.base and queue.base not in queue.known:
            lost.update(slot=slot, seq=report.seq)
            return False
        return True

    # Hold output 1 for 20 slots, then lose the first report of a base cell that is not yet known
    loop.model.credit.limit[1] = [0, 0]
    loop.run(20)
    loop.model.credit.limit[1] = [16, 16]
    loop.report_filter = drop_base
    for _ in range(60):
        loop.step()
        if lost:
            break
    assert lost, "no report of the base cell to lose"
    learned = None
    for _ in range(20):
        loop.step()
        if lost["seq"] in loop.model.queue(0, 0).known or loop.model.queue(0, 0).base != lost["seq"]:
            learned = loop.slot - 1
            break
    assert learned is not None, f"base cell {lost['seq']} not learned 20 slots after its report was lost"
    print(f"report lost in slot {lost['slot']}, learned in slot {learned}")
    assert learned - lost["slot"] <= 8, f"learned {learned - lost['slot']} slots after the loss"
    loop.report_filter = None
    loop.finish()


# Card


def card_with_cells(counts, latency=5):
    """Return a card holding counts[cls] cells of each class, group 1, every one arrived in turn."""
    card = McCardQueues(0, latency)
    uid = 0
    for k in range(max(counts)):
        for cls in ALL_CLASSES:
            if k < counts[cls]:
                card.arrive(cls, 1, uid, uid)
                uid += 1
    return card


def reported(card, count, start_slot=0):
    """Send `count` uplink cells and return the (cls, index) each one reports."""
    names = []
    for slot in range(start_slot, start_slot + count):
        uplink = card.uplink(slot)
        names.append(None if not uplink.report.valid else (uplink.report.cls, card.report_log[-1][2][1]))
    return names


def test_card_report_choice():
    """Every fourth uplink cell reports the oldest unreleased cell of a class, the classes in turn; the
    others report unreported cells by arrival, then walk each class round-robin, the classes in turn."""
    print("Card MC report choice")
    card = card_with_cells([3, 2])
    names = reported(card, 12)
    expect("reports", names, [
        (0, 0), (1, 0), (0, 1), (1, 1),
        (1, 0), (0, 2), (0, 0), (1, 0),
        (0, 0), (0, 1), (1, 1), (0, 2),
    ])


def test_card_reports_stay_in_the_known_range():
    """The card reports no cell 64 or more past its released count."""
    card = card_with_cells([100, 0])
    names = reported(card, 400)
    expect("highest index reported", max(name[1] for name in names), 63)
    card.downlink(0, True, UP, (10, 0))
    names = reported(card, 400, start_slot=400)
    expect("highest index reported after 10 releases", max(name[1] for name in names), 73)


def test_mr5_card_repeats_each_oldest_cell_within_8_cells():
    """MR-5: with 16 unreleased cells of each class and new cells arriving, each class's oldest
    unreleased cell is reported at least once in every 8 consecutive uplink cells."""
    card = card_with_cells([16, 16])
    uid = 100
    gaps = {0: [], 1: []}
    last = {0: None, 1: None}
    for slot in range(400):
        if slot % 2 == 0:
            card.arrive(slot % 4 // 2, 1, slot, uid)
            uid += 1
        card.uplink(slot)
        name = card.report_log[-1][2]
        for cls in ALL_CLASSES:
            if name == (cls, card.released_index[cls]):
                if last[cls] is not None:
                    gaps[cls].append(slot - last[cls])
                last[cls] = slot
    print("largest gaps", {cls: max(g) for cls, g in gaps.items()})
    for cls in ALL_CLASSES:
        assert gaps[cls] and max(gaps[cls]) <= 8, f"class {cls}: oldest cell reported with gaps up to {max(gaps[cls])}"


def test_card_answer_and_drop_rules():
    """The card answers with the named cell if it holds it, else idle; it drops a cell once released and
    every grant it received for it is answered, taking a grant before the released count of its header."""
    card = card_with_cells([3, 0])
    card.downlink(10, True, UP, (1, 0), grant=(0, 0, 15))
    expect("cell 0 kept for its grant", [c.index for c in card.queues[0]], [0, 1, 2])
    card.downlink(11, True, UP, (1, 0), grant=(0, 9, 16))
    uplink = card.uplink(15)
    expect("answer to cell 0", (uplink.cell.index, uplink.stamp), (0, 15))
    expect("cell 0 dropped after its answer", [c.index for c in card.queues[0]], [1, 2])
    expect("answer to cell 9", card.uplink(16).cell, None)
    card.downlink(12, True, UP, (3, 0))
    expect("cells dropped at release", [c.index for c in card.queues[0]], [])
    expect("dropped", card.dropped, [0, 1, 2])


def test_card_freed_class_alternates_and_restarts_at_reset():
    """The freed count alternates its class cell by cell from class 0, and again after a reset."""
    card = card_with_cells([1, 1])
    expect("classes", [card.uplink(slot).freed_cls for slot in range(5)], [0, 1, 0, 1, 0])
    card.reset()
    expect("classes after reset", [card.uplink(slot).freed_cls for slot in range(5, 8)], [0, 1, 0])


def test_card_reset_numbers_from_a_down_header_pair():
    """A reset card holds its cells unnumbered and reports nothing until it reads two good headers of
    consecutive tx slots that show DOWN, asks for DOWN again on a RESYNC header, and numbers from the
    released count of the second DOWN header."""
    card = card_with_cells([5, 5])
    card.reset()
    expect("lost", len(card.lost), 10)
    card.arrive(0, 2, 20, 50)
    card.downlink(20, True, UP, (40, 7))
    expect("report before DOWN", card.uplink(21).report.valid, 0)
    card.downlink(21, True, RESYNC, (40, 7))
    expect("DOWN asked for", card.needs_down, True)
    card.downlink(22, True, DOWN, (40, 7))
    card.downlink(23, False, DOWN, (41, 7))
    card.downlink(24, True, DOWN, (41, 7))
    expect("numbered after a lost header", card.numbered, False)
    card.downlink(25, True, DOWN, (41, 7))
    card.arrive(1, 2, 26, 51)
    expect("class 0 numbers", [c.seq for c in card.queues[0]], [41])
    expect("class 1 numbers", [c.seq for c in card.queues[1]], [7])
    uplink = card.uplink(26)
    expect("first report", (uplink.report.cls, uplink.report.seq, uplink.report.group), (0, 41, 2))


def test_card_down_header_keeps_numbers_and_reports_again():
    """The first header that shows DOWN gives its grant and nothing else. The second drops the answered
    cells and those the released count passes, keeps the numbers of the rest and marks them unreported."""
    card = card_with_cells([4, 0])
    reported(card, 8)
    card.downlink(0, True, UP, (0, 0), grant=(0, 0, 5))
    card.uplink(5)
    card.downlink(6, True, DOWN, (0, 0), grant=(0, 1, 11))
    expect("after the first DOWN header", [(c.seq, c.reported, c.pending) for c in card.queues[0]],
           [(0, True, 0), (1, True, 1), (2, True, 0), (3, True, 0)])
    card.downlink(7, True, DOWN, (2, 0))
    expect("kept", [(c.seq, c.released, c.reported) for c in card.queues[0]],
           [(1, True, False), (2, False, False), (3, False, False)])


# Header layouts


def test_mc_uplink_header_layout():
    """MC fields of the uplink header: type 111:110, dest 109:105, MC report 33:17, freed class 16."""
    print("MC header layouts")
    header = McUpHeader(cell_type=CELL_MC, dest=0x15, cls=1, stamp=0xC3,
                        mc_report=McReport(1, 1, 0xA5, 0x5A), freed_cls=1, freed=200)
    value = header.pack()
    expect("type", value >> 110 & 3, 2)
    expect("dest", value >> 105 & 0x1F, 0x15)
    expect("class", value >> 104 & 1, 1)
    expect("stamp", value >> 96 & 0xFF, 0xC3)
    expect("MC report", value >> 17 & 0x1FFFF, 1 << 16 | 1 << 15 | 0xA5 << 7 | 0x5A)
    expect("MC valid bit 33", value >> 33 & 1, 1)
    expect("freed class bit 16", value >> 16 & 1, 1)
    expect("freed", value & 0xFFFF, 200)
    report_a = crc.Report(1, 3, 1, 0x123, 0x456)
    value = McUpHeader(report_a=report_a).pack()
    expect("report A at 95:65", value >> 65 & (1 << 31) - 1, report_a.pack())
    expect("round trip", McUpHeader.unpack(header.pack()).pack(), header.pack())
    expect("MC report decoded", McUpHeader.unpack(header.pack()).mc_report, McReport(1, 1, 0xA5, 0x5A))


def test_mr3_freed_count_names_its_class():
    """MR-3: a freed count of class 1 (200) reads as class 1 whatever the slot, so a restarted card's
    counts reach the right class."""
    for freed_cls, count in ((0, 5000), (1, 200)):
        header = McUpHeader.unpack(McUpHeader(freed_cls=freed_cls, freed=count).pack())
        expect(f"class {freed_cls} count", (header.freed_cls, header.freed), (freed_cls, count))


def test_mc_downlink_header_layout():
    """MC grant: flag at 95, sequence bits 4:0 in the grant port field and 7:5 at 94:92; released counts
    of class 0 at 103:96 and class 1 at 111:104; bits 91:0 as for unicast."""
    base = crc.DownHeader(cell_type=CELL_MC, source=9, cls=1, grant_valid=1, grant_cls=1, grant_stamp=0x44,
                          fence_state=2, delivered=(3, 4), freed=(5, 6))
    header = McDownHeader(base, grant_mc=1, grant_seq=0xE7, released=(0x12, 0x34))
    value = header.pack()
    expect("MC flag", value >> 95 & 1, 1)
    expect("sequence 4:0 in grant port", value >> 75 & 0x1F, 0x07)
    expect("sequence 7:5", value >> 92 & 7, 7)
    expect("released class 0", value >> 96 & 0xFF, 0x12)
    expect("released class 1", value >> 104 & 0xFF, 0x34)
    expect("type", value >> 90 & 3, 2)
    unicast = crc.DownHeader(**{**base.__dict__, "grant_port": 0x07}).pack()
    expect("bits 91:0", value & (1 << 92) - 1, unicast)
    decoded = McDownHeader.unpack(value)
    expect("round trip", (decoded.grant_mc, decoded.grant_seq, decoded.released), (1, 0xE7, (0x12, 0x34)))


@pytest.mark.parametrize("seed", [8, 9])
def test_long_links_with_fences_and_resets(seed):
    """8 ports at L = 12 with five slots on each link, fences and card resets under errors."""
    print(f"MC loop, 8 ports, L = 12, link delay 5, seed {seed}")
    loop = McLoop(nports=8, latency=12, link_delay=5, seed=seed, report_loss=0.03, up_header_error=0.01,
                  down_header_error=0.01, answer_mismatch=0.01, credit_limit=24)
    loop.bring_up(range(8))
    fence_scenario(loop, seed, 8, 300, 4000, ["down", "degraded", "reset", "reset_down"])
    loop.run(4200)
    result = loop.finish()
    lost = lost_counts(loop)
    print(result, lost)
    assert lost[FENCED] > 0 and result["lost_by_card"] > 0, "no fence or card reset took effect"


def test_cycles_input_fence_passes_the_granted_cell():
    """Input 0 holds cell 0 granted to output 1 (residue {2}), cell 1 active and cell 2 active, neither
    with a copy decided. Input 0 goes DOWN at the start of slot 5: in cycle 22 B moves past cell 0, its
    copy to output 2 is lost, cells 1 and 2 are made inactive and every known cell is forgotten."""
    print("MC tracker timing: input fence")
    bench = CycleBench({1: 0b0110, 2: 0b1000})
    for slot, (seq, group) in enumerate([(0, 1), (1, 2), (2, 2)]):
        bench.run_to(4 * slot + 2, reports=[(0, seq, group, f"cell {seq}"), None, None, None])
    bench.run_to(11, grants=[(0, 0, 0b0010), None, None, None])
    out = bench.run_to(20)
    expect("active cells", [entry(out, 0, 0, seq)[0] for seq in range(3)], [True, True, True])
    expect("grantable", out.grantable[0][0], [False, False, True, True])
    bench.state[0] = DOWN
    out = bench.run_to(22)
    expect("released in cycle 22", out.released[0], [0, 0])
    out = bench.run_to(23)
    expect("released in cycle 23", out.released[0], [1, 0])
    out = bench.run_to(24)
    expect("lost pulse in cycle 24", out.lost, [1, 0, 0, 0])
    expect("active cells in cycle 24", [e[0] for e in out.cells[0][0]], [False] * 4)
    expect("fates", [(f.cycle, f.seq, f.output, f.reason) for f in bench.model.fates], [(22, 0, 2, FENCED)])
    expect("known cells", bench.model.queue(0, 0).known, {})


def test_card_down_header_after_a_block_reset():
    """A DOWN header whose count passes no answered cell (B = 200 after a block reset) drops the answered
    cell and numbers the rest from the count, the granted cell that is not yet answered included."""
    card = card_with_cells([4, 0])
    card.downlink(0, True, UP, (0, 0), grant=(0, 0, 5))
    card.downlink(1, True, UP, (0, 0), grant=(0, 1, 6))
    card.uplink(5)
    card.downlink(2, True, DOWN, (200, 0))
    card.downlink(3, True, DOWN, (200, 0))
    expect("cells", [(c.uid, c.seq, c.released) for c in card.queues[0]], [(1, 200, False), (2, 201, False), (3, 202, False)])
    expect("dropped", card.dropped, [0])
    expect("answer to the granted cell", card.uplink(6).cell.uid, 1)


@pytest.mark.parametrize("seed", [10, 11])
def test_block_reset_under_traffic(seed):
    """The fabric resets in mid-traffic while the cards keep their cells: no copy is delivered twice or
    out of order across the reset, and every cell that arrives after it reaches every output."""
    print(f"MC loop with a block reset, seed {seed}")
    loop = McLoop(nports=6, seed=seed, report_loss=0.02, up_header_error=0.01, down_header_error=0.01)
    loop.bring_up(range(6))
    loop.at(1500, "block_reset")
    loop.bring_up(range(6), slot=1530)
    loop.run(3000)
    result = loop.finish()
    print(result, "cells held at the reset", len(loop.exempt))
    assert loop.exempt, "the cards held no cell at the reset"
    expect("block resets", loop.block_resets, 1)


@pytest.mark.long
def test_32_ports_with_fences_and_resets():
    """32 ports at L = 8 with three slots on each link, fences and card resets under errors."""
    print("MC loop, 32 ports, L = 8, link delay 3")
    loop = McLoop(nports=32, latency=8, link_delay=3, seed=3, report_loss=0.02, up_header_error=0.005,
                  down_header_error=0.005, answer_mismatch=0.005, mc_rate=0.3, credit_limit=24)
    loop.bring_up(range(32))
    fence_scenario(loop, 3, 32, 200, 1200, ["down", "degraded", "reset", "reset_down"])
    loop.run(1400)
    result = loop.finish()
    print(result, lost_counts(loop))
    assert result["lost_by_card"] > 0 and lost_counts(loop)[FENCED] > 0, "no fence or card reset took effect"


@pytest.mark.parametrize("state, known", [(DOWN, False), (RESYNC, True)])
def test_cycles_report_in_the_slot_of_a_fence_transition(state, known):
    """A report in the slot in which input 1 enters DOWN from UP is not judged; one in the slot in which
    it enters RESYNC from DOWN is learned. The state shown in cycle 4s + 1 decides."""
    bench = CycleBench({1: 0b0001})
    if state == RESYNC:
        bench.state[1] = DOWN
    bench.run_to(16)
    bench.state[1] = state
    bench.run_to(18, reports=[None, (0, 0, 1, "cell 0"), None, None])
    bench.run_to(20)
    expect("known", 0 in bench.model.queue(1, 0).known, known)
