"""Unit tests of the multicast tracker.

Every output of the unit is compared in every cycle with the reference model (mc_bench.py). The directed
tests also check hand-worked values of the interface specification's multicast tracking rules, and the
random tests check that every copy of every cell is either granted once or counted as lost, while the
bound checkers watch order per output, residues and the released count."""

import random
from pathlib import Path

import cocotb
import pytest

from mc_bench import DEGRADED, DOWN, NCLASSES, RESYNC, UP, WINDOW, McBench

HIGH, LOW = 0, 1


async def started_bench(dut, seed=1, scheduled=None):
    """Bench out of reset with the listed ports (every port by default) UP from slot 1."""
    bench = McBench(dut, seed=seed)
    await bench.start()
    ports = range(bench.nports) if scheduled is None else scheduled
    for port in ports:
        bench.set_fence(port, UP)
    await bench.slots(2)
    return bench


async def report_cells(bench, port, cls, cells):
    """Report (seq, group) pairs, one a slot, and wait until the last one is learned."""
    for seq, group in cells:
        await bench.to_phase(3)
        bench.report(port, cls, seq, group)
        await bench.to_phase(0)
    await bench.to_phase(3)
    await bench.cycles(1)


async def grant_at_phase3(bench, port, cls, seq, outputs):
    """Strobe one MC grant at the next phase 3 and return its cycle."""
    await bench.to_phase(2)
    bench.grant(port, cls, seq % WINDOW, seq, outputs)
    await bench.cycles(1)
    return bench.cycle


def grantable_cells(bench, port, cls):
    """Output -> sequence number of the grantable cell, read from the window entries."""
    result = {}
    for output, window in bench.now.grantable(port, cls).items():
        active, seq, _ = bench.now.cell(port, cls, window)
        assert active, f"input {port} class {cls}: output {output} names inactive entry {window}"
        result[output] = seq
    return result


@cocotb.test()
async def release_in_order(dut):
    """Copies leave one output at a time in sequence order, and a cell is released when its residue empties."""
    bench = await started_bench(dut)
    port = 2
    bench.write_group(5, {1, 3})
    bench.write_group(9, {2})
    await report_cells(bench, port, HIGH, [(0, 5), (1, 5), (2, 9), (3, 5)])
    await bench.slots(5)

    expected = {1: 0, 3: 0, 2: 2}
    assert grantable_cells(bench, port, HIGH) == expected, f"grantable {grantable_cells(bench, port, HIGH)}"
    for seq in range(4):
        active, shown, age = bench.now.cell(port, HIGH, seq % WINDOW)
        assert active and shown == seq, f"window entry {seq}: active {active} seq {shown}"
    assert bench.now.released(port, HIGH) == 0
    dut._log.info("four cells active, grantable at the oldest cell of each output")

    # Grant cell 0 to output 1 only; the flags change two cycles after the grant is applied
    strobe = await grant_at_phase3(bench, port, HIGH, 0, {1})
    await bench.cycles(2)
    assert bench.cycle == strobe + 2
    assert grantable_cells(bench, port, HIGH) == expected, "flags changed before cycle 4s + 2"
    await bench.cycles(1)
    assert grantable_cells(bench, port, HIGH) == {1: 1, 3: 0, 2: 2}, f"{grantable_cells(bench, port, HIGH)}"

    # Grant cell 0 to output 3: it is released in 4s + 1 and shown from 4s + 2
    strobe = await grant_at_phase3(bench, port, HIGH, 0, {3})
    await bench.cycles(2)
    assert bench.now.released(port, HIGH) == 0, "released count moved before cycle 4s + 2"
    await bench.cycles(1)
    assert bench.now.released(port, HIGH) == 1, "cell 0 not released in cycle 4s + 1"
    assert grantable_cells(bench, port, HIGH) == {1: 1, 3: 1, 2: 2}, f"{grantable_cells(bench, port, HIGH)}"
    assert bench.lost_total[port] == 0

    # Cell 2 (group 9) goes before cell 1 finishes, because they share no output
    await grant_at_phase3(bench, port, HIGH, 2, {2})
    await bench.slots(2)
    assert grantable_cells(bench, port, HIGH) == {1: 1, 3: 1}, f"{grantable_cells(bench, port, HIGH)}"
    assert bench.now.released(port, HIGH) == 1, "cell 2 released ahead of cell 1"
    await grant_at_phase3(bench, port, HIGH, 1, {1, 3})
    await bench.slots(2)
    assert bench.now.released(port, HIGH) == 3, "cells 1 and 2 not released after cell 1's last copy"
    assert grantable_cells(bench, port, HIGH) == {1: 3, 3: 3}
    for other in range(bench.nports):
        if other != port:
            for cls in range(NCLASSES):
                assert bench.now.grantable(other, cls) == {}, f"input {other} class {cls} has grantable copies"
    dut._log.info("cells 0 to 2 released in order")


@cocotb.test()
async def learning_rules(dut):
    """Reports in the known range are learned, conflicts and reports past the range count, stale ones do not,
    and reports from an input in DOWN are not judged."""
    bench = await started_bench(dut, scheduled=[])
    port = 5
    bench.write_group(3, {0})
    bench.write_group(4, {1})

    # A port in DOWN learns nothing, so its reports cannot conflict
    for group in (4, 3):
        await bench.to_phase(3)
        bench.report(port, LOW, 0, group)
        await bench.cycles(1)
    await bench.slots(2)
    assert bench.conflicts[port] == 0, "a report from a port in DOWN was judged"
    bench.set_fence(port, RESYNC)

    checks = [
        # (seq, group, conflict, past range)
        (0, 3, 0, 0),
        (0, 3, 0, 0),
        (0, 4, 1, 0),
        (63, 4, 0, 0),
        (63, 3, 1, 0),
        (64, 3, 0, 1),
        (127, 3, 0, 1),
        (128, 3, 0, 0),
        (255, 3, 0, 0),
    ]
    for seq, group, conflict, past in checks:
        await bench.to_phase(3)
        bench.report(port, LOW, seq, group)
        conflicts = bench.conflicts[port]
        pasts = bench.past_ranges[port]
        # Learned in 4s + 3 and flagged in 4s + 4
        await bench.cycles(1)
        await bench.to_phase(3)
        assert bench.conflicts[port] == conflicts, "error flag before cycle 4s + 4"
        await bench.cycles(1)
        assert bench.conflicts[port] - conflicts == conflict, f"seq {seq} group {group}: conflict count"
        assert bench.past_ranges[port] - pasts == past, f"seq {seq} group {group}: past-range count"
    dut._log.info("conflict, past-range and stale reports judged at base 0")

    # The stored group is the first one: cell 0 activates with group 3 once the port is UP
    bench.set_fence(port, UP)
    bench.set_fence(0, UP)
    bench.set_fence(1, UP)
    await bench.slots(3)
    assert grantable_cells(bench, port, LOW) == {0: 0}, f"{grantable_cells(bench, port, LOW)}"
    assert sum(bench.conflicts) == 2 and sum(bench.past_ranges) == 2


@cocotb.test()
async def output_fence(dut):
    """An output that leaves the scheduled set leaves every residue, and each copy removed counts as lost."""
    bench = await started_bench(dut)
    nports = bench.nports
    bench.write_group(7, {3, 4})
    bench.write_group(8, {3})
    await report_cells(bench, 0, HIGH, [(0, 7), (1, 8)])
    await report_cells(bench, 1, LOW, [(0, 8)])
    await bench.slots(3)
    assert grantable_cells(bench, 0, HIGH) == {3: 0, 4: 0}
    assert grantable_cells(bench, 1, LOW) == {3: 0}

    # Port 3 goes DOWN at the start of the next slot; the flags drop in 4s + 3 and the count comes in 4s + 4
    await bench.to_phase(0)
    bench.set_fence(3, DOWN)
    await bench.to_phase(2)
    assert 3 in bench.now.grantable(0, HIGH), "flag dropped before cycle 4s + 3"
    await bench.cycles(1)
    assert bench.now.grantable(0, HIGH).keys() == {4}, f"{bench.now.grantable(0, HIGH)}"
    assert bench.now.grantable(1, LOW) == {}
    await bench.cycles(1)
    lost = [bench.now.lost(port) for port in range(nports)]
    assert lost[0] == 2 and lost[1] == 1 and sum(lost) == 3, f"lost counts {lost} in cycle 4s + 4"
    dut._log.info("output 3 fenced: input 0 lost 2 copies, input 1 lost 1")

    # Cell 1 of input 0 (group 8) and cell 0 of input 1 are released without a copy
    await bench.slots(2)
    assert bench.now.released(0, HIGH) == 0 and bench.now.released(1, LOW) == 1
    await grant_at_phase3(bench, 0, HIGH, 0, {4})
    await bench.slots(2)
    assert bench.now.released(0, HIGH) == 2, "cell 1 of input 0 not released after cell 0"

    # A cell activated while output 3 is DOWN loses that copy at activation
    await report_cells(bench, 0, HIGH, [(2, 7)])
    await bench.slots(2)
    assert grantable_cells(bench, 0, HIGH) == {4: 2}
    assert bench.lost_total[0] == 3 and bench.lost_total[1] == 1, f"lost totals {bench.lost_total}"


@cocotb.test()
async def input_fence_and_readmission(dut):
    """A fenced input passes its cells up to the youngest with a copy granted or lost and forgets its groups,
    and the cells it keeps are learned again."""
    bench = await started_bench(dut)
    port = 2
    bench.write_group(5, {1, 3})
    bench.write_group(9, {2})
    bench.write_group(11, {4})
    await report_cells(bench, port, HIGH, [(0, 5), (1, 9), (2, 5), (3, 11), (4, 5)])
    await bench.slots(5)
    assert grantable_cells(bench, port, HIGH) == {1: 0, 3: 0, 2: 1, 4: 3}

    # Cell 1 is granted ahead of cell 0, which shares no output with it
    await grant_at_phase3(bench, port, HIGH, 1, {2})
    await bench.slots(2)
    assert bench.now.released(port, HIGH) == 0

    # Port 2 goes DOWN: cells 0 and 1 are passed and cell 0 loses two copies, cells 2 and 3 stay with the card
    await bench.to_phase(0)
    bench.set_fence(port, DOWN)
    await bench.to_phase(2)
    await bench.cycles(1)
    assert bench.now.released(port, HIGH) == 2, f"released {bench.now.released(port, HIGH)} in cycle 4s + 3"
    await bench.cycles(1)
    assert bench.now.lost(port) == 2, f"lost {bench.now.lost(port)} in cycle 4s + 4"
    await bench.cycles(1)
    for window in range(WINDOW):
        assert not bench.now.cell(port, HIGH, window)[0], f"entry {window} still active after DOWN"

    # Readmission: cell 2 comes back with another group, which is no conflict, and cell 4 must be learned again
    bench.set_fence(port, RESYNC)
    await report_cells(bench, port, HIGH, [(2, 11), (3, 11)])
    bench.set_fence(port, UP)
    await bench.slots(4)
    assert grantable_cells(bench, port, HIGH) == {4: 2}, f"{grantable_cells(bench, port, HIGH)}"
    assert bench.conflicts[port] == 0
    active = [bench.now.cell(port, HIGH, window)[0] for window in range(WINDOW)]
    assert active == [0, 0, 1, 1], f"active entries {active}: cell 4 must be reported again"

    # Output 4 goes DOWN: cells 2 and 3 lose their only copies and are released
    await report_cells(bench, port, HIGH, [(4, 5), (5, 9)])
    await bench.slots(3)
    bench.set_fence(4, DOWN)
    await bench.slots(2)
    assert bench.lost_total[port] == 4 and bench.now.released(port, HIGH) == 4

    # The copy to output 2 that the input's own fence removes makes the pass go past cell 5
    bench.set_fence(port, DOWN)
    await bench.slots(2)
    assert bench.now.released(port, HIGH) == 6, f"released {bench.now.released(port, HIGH)}: cell 5 was spent"
    assert bench.lost_total[port] == 7, f"lost {bench.lost_total[port]}: cell 4's two copies and cell 5's one"


@cocotb.test()
async def down_forgets_groups(dut):
    """Groups learned in RESYNC are forgotten when the port drops back to DOWN."""
    bench = await started_bench(dut, scheduled=[0, 1, 2, 3])
    port = 5
    bench.write_group(20, {0})
    bench.write_group(21, {1})
    bench.set_fence(port, RESYNC)
    await report_cells(bench, port, LOW, [(0, 20), (1, 20), (2, 20)])
    bench.set_fence(port, DOWN)
    await bench.slots(2)
    bench.set_fence(port, RESYNC)
    await report_cells(bench, port, LOW, [(0, 21), (1, 21)])
    assert bench.conflicts[port] == 0, "reports after the DOWN entry met the forgotten groups"
    bench.set_fence(port, DEGRADED)
    await bench.slots(4)
    assert grantable_cells(bench, port, LOW) == {1: 0}, f"{grantable_cells(bench, port, LOW)}"
    active = [bench.now.cell(port, LOW, window)[0] for window in range(WINDOW)]
    assert active == [1, 1, 0, 0], f"active entries {active}: cell 2 must be reported again"


@cocotb.test()
async def two_ports_fenced_together(dut):
    """Two ports leave the scheduled set in one cycle: every output fence of the cycle is counted before the
    input passes, so the copy to the other port spends its cell and the input's base passes it."""
    bench = await started_bench(dut)
    port, other = 2, 5
    bench.write_group(30, {other})
    bench.write_group(31, {1})
    await report_cells(bench, port, HIGH, [(0, 30), (1, 31)])
    await bench.slots(3)
    assert grantable_cells(bench, port, HIGH) == {other: 0, 1: 1}

    await bench.to_phase(0)
    bench.set_fence(port, DOWN)
    bench.set_fence(other, DOWN)
    await bench.slots(2)
    assert bench.lost_total[port] == 1, f"lost {bench.lost_total[port]}: the copy of cell 0 to port {other}"
    assert bench.now.released(port, HIGH) == 1, f"released {bench.now.released(port, HIGH)}: cell 0 was spent"


class Card:
    """MC queues of one line card, numbered from 0 without wrap, and the copies granted to them."""

    def __init__(self, rng, groups, released):
        self.random = rng
        self.groups = groups
        self.arrived = list(released)
        self.released = list(released)
        self.group_of = [dict() for _ in range(NCLASSES)]
        self.reported = list(released)
        self.copies = 0

    def arrive(self, cls):
        group = self.random.choice(sorted(self.groups))
        self.group_of[cls][self.arrived[cls]] = group
        self.copies += len(self.groups[group])
        self.arrived[cls] += 1

    def held(self, cls):
        return self.arrived[cls] - self.released[cls]

    def read_released(self, cls, count):
        """Follow the 8-bit released count."""
        self.released[cls] += (count - self.released[cls]) % 256
        assert self.released[cls] <= self.arrived[cls], f"class {cls}: released {self.released[cls]} cells of "\
            f"{self.arrived[cls]}"

    def next_report(self, slot):
        """The oldest cell not yet reported, the classes taking turns."""
        for cls in (slot % 2, 1 - slot % 2):
            seq = max(self.reported[cls], self.released[cls])
            if seq < self.arrived[cls]:
                self.reported[cls] = seq + 1
                return cls, seq, self.group_of[cls][seq]
        return None


async def random_run(dut, bench, seed, busy_slots, drain=True):
    """Random MC cells on half the inputs, random grants and fences of the other ports.

    With `drain`, the traffic stops after `busy_slots` and every copy of every cell must then have been
    granted or counted as lost. Returns the cards."""
    nports = bench.nports
    rng = random.Random(seed)
    groups = {}
    for group in range(12):
        groups[group] = set(rng.sample(range(nports), rng.randrange(0, 4)))
        bench.write_group(group, groups[group])
    senders = list(range(nports // 2))
    others = list(range(nports // 2, nports))
    cards = {port: Card(rng, groups, [bench.now.released(port, cls) for cls in range(NCLASSES)]) for port in senders}
    granted = {port: 0 for port in senders}
    lost_before = list(bench.lost_total)
    await bench.slots(8)

    drain_slots = 1000 if drain else 0
    for slot in range(busy_slots + drain_slots):
        busy = slot < busy_slots
        if not busy and all(card.released == card.arrived for card in cards.values()):
            dut._log.info(f"slot {slot}: every cell released")
            break
        # Decide in phase 2 what phase 3 and the next slot carry
        await bench.to_phase(2)
        for port in senders:
            card = cards[port]
            for cls in range(NCLASSES):
                card.read_released(cls, bench.now.released(port, cls))
                if busy and rng.random() < 0.25 and card.held(cls) < 40:
                    card.arrive(cls)
            report = card.next_report(slot)
            if report:
                cls, seq, group = report
                bench.report(port, cls, seq % 256, group)

        # Fence the ports that send no MC, then bring them all back
        if busy and rng.random() < 0.04:
            bench.set_fence(rng.choice(others), rng.choice([DOWN, RESYNC, UP, DEGRADED]))
        if not busy:
            for port in others:
                bench.set_fence(port, UP)

        # Each output takes at most one copy a slot, and only while it is scheduled
        taken = {output for output in range(nports) if bench.fence[output] not in (UP, DEGRADED)}
        for port in rng.sample(senders, len(senders)):
            options = []
            for cls in range(NCLASSES):
                by_cell = {}
                for output, seq in grantable_cells(bench, port, cls).items():
                    by_cell.setdefault(seq, set()).add(output)
                options += [(cls, seq, outputs - taken) for seq, outputs in sorted(by_cell.items())
                            if outputs - taken]
            if options and rng.random() < 0.8:
                cls, seq, outputs = rng.choice(options)
                chosen = set(rng.sample(sorted(outputs), rng.randrange(1, len(outputs) + 1)))
                taken |= chosen
                granted[port] += len(chosen)
                bench.grant(port, cls, seq % WINDOW, seq, chosen)
        await bench.cycles(1)
        if slot % 200 == 0:
            dut._log.info(f"slot {slot}: {sum(granted.values())} copies granted, lost {sum(bench.lost_total)}, "
                          f"{bench.checked_cycles} cycles checked against the model")
    if not drain:
        return cards

    await bench.slots(4)
    for port in senders:
        card = cards[port]
        lost = bench.lost_total[port] - lost_before[port]
        for cls in range(NCLASSES):
            card.read_released(cls, bench.now.released(port, cls))
            window = [bench.now.cell(port, cls, entry) for entry in range(WINDOW)]
            assert card.released[cls] == card.arrived[cls], (
                f"input {port} class {cls}: {card.released[cls]} of {card.arrived[cls]} cells released, "
                f"{card.reported[cls]} reported, window {window}, grantable {bench.now.grantable(port, cls)}, "
                f"conflicts {bench.conflicts[port]}, past range {bench.past_ranges[port]}")
        assert granted[port] + lost == card.copies, (
            f"input {port}: {granted[port]} copies granted and {lost} lost of {card.copies}")
    for port in others:
        assert bench.lost_total[port] == lost_before[port], f"input {port} sends no MC but lost copies"
    cells = sum(sum(card.arrived) for card in cards.values())
    dut._log.info(f"{cells} MC cells, {sum(granted.values())} copies granted, "
                  f"{sum(bench.lost_total) - sum(lost_before)} lost")
    assert sum(bench.lost_total) > sum(lost_before) and cells > 100, "random traffic did not reach fences and volume"
    return cards


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def random_traffic(dut):
    """Random MC cells on half the inputs, random grants and fences of the other ports.

    Every copy of a released cell must have been granted or counted as lost, and every cell must be released
    once the traffic stops."""
    bench = await started_bench(dut, seed=17)
    await random_run(dut, bench, seed=23, busy_slots=800 if bench.nports <= 8 else 200)
    dut._log.info(f"{bench.checked_cycles} cycles checked against the model")


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def reset_in_mid_traffic(dut):
    """A reset in mid-traffic empties the group table and every queue, and the unit takes a group write and
    a report in the first cycle after reset."""
    bench = await started_bench(dut, seed=5)
    await random_run(dut, bench, seed=29, busy_slots=150, drain=False)
    await bench.cycles(bench.random.randrange(1, 4))
    await bench.reset(cycles=3)

    # Cycle 0: a group write and the report of slot 0
    port = 1
    bench.write_group(40, {0, 3})
    bench.report(port, LOW, 0, 40)
    bench.set_fence(port, UP)
    bench.set_fence(0, UP)
    await bench.cycles(1)
    assert bench.cycle == 0
    lost = bench.lost_total[port]
    await bench.slots(4)
    assert grantable_cells(bench, port, LOW) == {0: 0}, f"{grantable_cells(bench, port, LOW)}"
    assert bench.lost_total[port] == lost + 1, "the copy to output 3, in DOWN at activation, was not counted"
    for other in range(bench.nports):
        for cls in range(NCLASSES):
            assert bench.now.released(other, cls) == 0, f"input {other} class {cls}: released count kept over reset"
            if (other, cls) != (port, LOW):
                assert bench.now.grantable(other, cls) == {}, f"input {other} class {cls}: copies kept over reset"
    for other in range(bench.nports):
        bench.set_fence(other, UP)
    await bench.slots(2)
    assert grantable_cells(bench, port, LOW) == {0: 0}, "an output back in the scheduled set joined a residue"
    await grant_at_phase3(bench, port, LOW, 0, {0})
    await bench.slots(2)
    assert bench.now.released(port, LOW) == 1
    await random_run(dut, bench, seed=31, busy_slots=200)


TESTCASES = ["release_in_order", "learning_rules", "output_fence", "input_fence_and_readmission",
             "down_forgets_groups", "two_ports_fenced_together", "random_traffic", "reset_in_mid_traffic"]
KNOWN_ISSUES = {}


# The 32-port simulator takes long to compile, so its cases run outside the CI test target
LONG_32 = ["release_in_order", "input_fence_and_readmission", "random_traffic"]


def case_marks(nports, name):
    marks = []
    if nports == 32:
        marks.append(pytest.mark.long)
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=f"known issue: {KNOWN_ISSUES[name]}", strict=False))
    return marks


@pytest.mark.parametrize("nports, testcase", [
    pytest.param(nports, name, marks=case_marks(nports, name))
    for nports, names in ((8, TESTCASES), (32, LONG_32)) for name in names])
def test_mc_track(nports, testcase):
    from tb import runner
    here = Path(__file__).resolve().parent
    runner.run(
        name=f"mc_track_{nports}p_{testcase}",
        build_name=f"mc_track_{nports}p",
        toplevel="chx_mc_track",
        filelists=["rtl/common/common.f", "rtl/mc_track/mc_track.f", "rtl/mc_track/mc_track_checkers.f"],
        test_module="test_mc_track",
        module_dir=here,
        parameters={"NPORTS": nports},
        testcase=testcase,
        extra_env={"CHX_NPORTS": str(nports)},
    )
