"""Unit tests of the slot controller against the cycle model in slot_ctl_model.py.

Every cycle, every output of every port is compared with the model: slot phase and count, routes, answers
and their strobe, forward decisions, counter events and the in-flight idle flags."""

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from slot_ctl_model import (CELL_DATA, CELL_IDLE, CELL_RSVD2, FATE_FENCED, FATE_FENCED_SERVED, FATE_FORWARDED,
                            FATE_NAMES, FATE_NONE, NO_GRANT, Answer, Cell, Grant, SlotCtlModel)

PORT_W = 5
STAMP_W = 8
CFG_W = 89
LATENCY_W = 7
CLOCK_NS = 2
WATCHDOG_MARGIN_CYCLES = 64

# Bit layouts of the packed structs, most significant field first
CELL_FIELDS = [("present", 1), ("header_ok", 1), ("cell_type", 2), ("dest", PORT_W), ("cls", 1),
               ("stamp", STAMP_W)]
GRANT_FIELDS = [("valid", 1), ("port", PORT_W), ("cls", 1)]
ROUTE_FIELDS = [("valid", 1), ("source", PORT_W), ("cls", 1)]
ANSWER_FIELDS = [("granted", 1), ("port", PORT_W), ("cls", 1), ("fate", 3)]
EVENT_FATES = [FATE_FORWARDED, 2, 3, 4, 5, FATE_FENCED]  # forwarded, empty, mismatch, header, unexpected, fenced


def event_bit(fate):
    """Counter event bit of a fate; a served cell that the fence dropped counts as fenced."""
    if fate == FATE_NONE:
        return 0
    if fate == FATE_FENCED_SERVED:
        fate = FATE_FENCED
    return 1 << (5 - EVENT_FATES.index(fate))


def width(fields):
    return sum(bits for _, bits in fields)


def pack(fields, values):
    word = 0
    for name, bits in fields:
        word = (word << bits) | (int(values[name]) & ((1 << bits) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, bits in reversed(fields):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


def pack_array(fields, items):
    item_width = width(fields)
    return sum(pack(fields, vars(item)) << (index * item_width) for index, item in enumerate(items))


def unpack_array(fields, word, count):
    item_width = width(fields)
    return [unpack(fields, (word >> (index * item_width)) & ((1 << item_width) - 1)) for index in range(count)]


def cfg_word(latency):
    return latency << (CFG_W - LATENCY_W)


class Bench:
    """Drives chx_slot_ctl cycle by cycle and checks every output against SlotCtlModel."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.nports = int(os.environ.get("CHX_NPORTS", "8"))
        self.random = random.Random(seed)
        self.model = SlotCtlModel(self.nports)
        self.latency = 8
        self.cells = [Cell()] * self.nports
        self.scheduled = [True] * self.nports
        self.fates = {}
        self.forwarded_ports = set()
        self.cycle_budget = 0
        self.cycles_run = 0

    async def start(self, cycle_budget):
        """Start the clock and the watchdog, then reset."""
        self.cycle_budget = cycle_budget
        # Hold reset from time zero: the flops start from random values
        self.dut.rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.watchdog())
        await self.reset()

    async def watchdog(self):
        """Fail the test when it runs past its cycle budget."""
        cycles = 0
        while True:
            await RisingEdge(self.dut.clk)
            cycles += 1
            if cycles > self.cycle_budget + WATCHDOG_MARGIN_CYCLES:
                raise AssertionError(f"watchdog: test still running after {cycles} cycles")

    def drive_idle(self):
        self.dut.cfg.value = cfg_word(self.latency)
        self.dut.cfg_latency_apply.value = 0
        self.dut.rx_slot_cell.value = 0
        self.dut.commit_slot_grant.value = 0
        self.dut.commit_grant_strobe.value = 0
        self.dut.fence_scheduled.value = (1 << self.nports) - 1

    async def reset(self, cycles=3):
        """Assert rst_n in the middle of a cycle and release it after a rising edge: that cycle is cycle 0."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.cells = [Cell()] * self.nports
        self.scheduled = [True] * self.nports

    def random_grants(self, density):
        outputs = list(range(self.nports))
        self.random.shuffle(outputs)
        return [Grant(True, outputs[i], self.random.randrange(2)) if self.random.random() < density else NO_GRANT
                for i in range(self.nports)]

    def garbage_grants(self):
        return [Grant(bool(self.random.randrange(2)), self.random.randrange(self.nports), self.random.randrange(2))
                for _ in range(self.nports)]

    def answer_cell(self, slot, grant, mix):
        """A cell for a granted input, drawn from `mix` (case name -> weight)."""
        case = self.random.choices(list(mix), weights=list(mix.values()))[0]
        stamp = slot % 256
        if case == "forward":
            return Cell(True, True, CELL_DATA, grant.port, grant.cls, stamp)
        if case == "absent":
            return Cell()
        if case == "idle":
            return Cell(True, True, CELL_IDLE, 0, 0, 0)
        if case == "bad_header":
            return Cell(True, False, CELL_DATA, grant.port, grant.cls, stamp)
        if case == "wrong_dest":
            return Cell(True, True, CELL_DATA, (grant.port + 1 + self.random.randrange(self.nports - 1))
                        % self.nports, grant.cls, stamp)
        if case == "wrong_class":
            return Cell(True, True, CELL_DATA, grant.port, 1 - grant.cls, stamp)
        if case == "wrong_stamp":
            return Cell(True, True, CELL_DATA, grant.port, grant.cls, (stamp + 1 + self.random.randrange(255)) % 256)
        if case == "reserved_type":
            return Cell(True, True, CELL_RSVD2, grant.port, grant.cls, stamp)
        raise ValueError(case)

    def stray_cell(self, mix):
        """A cell for an input without a grant."""
        case = self.random.choices(list(mix), weights=list(mix.values()))[0]
        dest, cls, stamp = self.random.randrange(self.nports), self.random.randrange(2), self.random.randrange(256)
        if case == "absent":
            return Cell()
        if case == "idle":
            return Cell(True, True, CELL_IDLE, 0, 0, 0)
        if case == "data":
            return Cell(True, True, CELL_DATA, dest, cls, stamp)
        if case == "bad_header":
            return Cell(True, False, CELL_DATA, dest, cls, stamp)
        raise ValueError(case)

    async def run(self, slots, grant_density=0.7, strobe_rate=1.0, granted_mix=None, stray_mix=None,
                  fence_rate=0.0, apply_at=None, new_latency=None, stop_grants_after=None, check_slot=None,
                  grant_plan=None, scheduled_plan=None):
        """Run `slots` slots of traffic, checking every cycle.

        apply_at: cycle (from reset) at which cfg_latency_apply pulses with `new_latency`.
        stop_grants_after: slot from which no grant is strobed.
        grant_plan: called with the slot of the strobe; returns the grants, or None for no strobe.
        scheduled_plan: called with the slot; returns the scheduled mask, in place of the random one.
        check_slot: called with (slot, answers) at every answer strobe."""
        granted_mix = granted_mix or {"forward": 1}
        stray_mix = stray_mix or {"absent": 1}
        grants = [NO_GRANT] * self.nports
        for _ in range(slots * 4):
            cycle = self.model.cycle
            slot, phase = divmod(cycle, 4)
            expected = self.model.expect()

            # Cells and scheduled mask of the slot
            if phase == 0:
                slot_grants = self.model.history.get(slot, [NO_GRANT] * self.nports)
                self.cells = [self.answer_cell(slot, grant, granted_mix) if grant.valid else self.stray_cell(stray_mix)
                              for grant in slot_grants]
            if scheduled_plan is not None:
                self.scheduled = scheduled_plan(slot)
            elif self.random.random() < fence_rate:
                self.scheduled = [self.random.random() > 0.25 for _ in range(self.nports)]
            elif self.random.random() < 0.2:
                self.scheduled = [True] * self.nports

            # Grant strobe in the last phase; other cycles carry stale garbage
            strobe = phase == 3 and self.random.random() < strobe_rate
            if stop_grants_after is not None and slot >= stop_grants_after:
                strobe = False
            if strobe and grant_plan is not None:
                planned = grant_plan(slot)
                strobe = planned is not None
                grants = planned if strobe else grants
            elif strobe:
                grants = self.random_grants(grant_density)
            driven_grants = grants if strobe else self.garbage_grants()

            apply = apply_at is not None and cycle == apply_at
            if apply:
                self.latency = new_latency

            self.dut.cfg.value = cfg_word(self.latency)
            self.dut.cfg_latency_apply.value = int(apply)
            self.dut.rx_slot_cell.value = pack_array(CELL_FIELDS, self.cells)
            self.dut.commit_slot_grant.value = pack_array(GRANT_FIELDS, driven_grants)
            self.dut.commit_grant_strobe.value = int(strobe)
            self.dut.fence_scheduled.value = sum(int(bit) << port for port, bit in enumerate(self.scheduled))

            await FallingEdge(self.dut.clk)
            self.check(cycle, expected)
            if expected["answer_strobe"]:
                for answer in expected["answer"]:
                    self.fates[answer.fate] = self.fates.get(answer.fate, 0) + 1
                if check_slot is not None:
                    check_slot(slot, expected["answer"])
            self.model.step(self.latency, strobe, grants, self.cells, self.scheduled, apply)
            await RisingEdge(self.dut.clk)
            self.cycles_run += 1

    def check(self, cycle, expected):
        """Compare every output of the current cycle with the model."""
        dut = self.dut
        nports = self.nports
        slot = cycle // 4
        where = f"cycle {cycle} (slot {slot}, phase {cycle % 4})"

        phase = int(dut.slot_phase.value)
        count = int(dut.slot_count.value)
        assert phase == expected["phase"], f"{where}: slot_phase {phase}, expected {expected['phase']}"
        assert count == expected["slot"], f"{where}: slot_count {count}, expected {expected['slot']}"

        routes = unpack_array(ROUTE_FIELDS, int(dut.slot_xbar_route.value), nports)
        for output, (valid, source, cls) in enumerate(expected["route"]):
            seen = routes[output]
            got = (bool(seen["valid"]), seen["source"] if seen["valid"] else 0, seen["cls"] if seen["valid"] else 0)
            want = (valid, source if valid else 0, cls if valid else 0)
            assert got == want, f"{where}: route of slot {slot + 1} output {output}: {got}, expected {want}"

        strobe = int(dut.slot_answer_strobe.value)
        assert strobe == int(expected["answer_strobe"]), f"{where}: answer strobe {strobe}"

        answers = unpack_array(ANSWER_FIELDS, int(dut.slot_answer.value), nports)
        for port, want in enumerate(expected["answer"]):
            got = Answer(bool(answers[port]["granted"]), answers[port]["port"], answers[port]["cls"],
                         answers[port]["fate"])
            assert got == want, (f"{where}: answer of input {port} for slot {(cycle - 1) // 4}: "
                                 f"{got} ({FATE_NAMES[got.fate]}), expected {want} ({FATE_NAMES[want.fate]})")

        forward = int(dut.slot_xbar_forward.value)
        for output, want in enumerate(expected["forward"]):
            assert (forward >> output) & 1 == int(want), f"{where}: forward of output {output} {(forward >> output) & 1}"

        events = int(dut.slot_csr_events.value)
        for port, fate in enumerate(expected["events"]):
            got = (events >> (6 * port)) & 0x3F
            want = event_bit(fate)
            assert got == want, f"{where}: events of input {port} {got:06b}, expected {want:06b}"

        idle_in = int(dut.slot_fence_idle_in.value)
        idle_out = int(dut.slot_fence_idle_out.value)
        for port in range(nports):
            assert (idle_in >> port) & 1 == int(expected["idle_in"][port]), (
                f"{where}: idle_in of port {port} {(idle_in >> port) & 1}, in flight {self.model.in_flight_in[port]}")
            assert (idle_out >> port) & 1 == int(expected["idle_out"][port]), (
                f"{where}: idle_out of port {port} {(idle_out >> port) & 1}, in flight {self.model.in_flight_out[port]}")
        none = int(dut.slot_none_in_flight.value)
        assert none == int(expected["none_in_flight"]), f"{where}: none_in_flight {none}"


ALL_GRANTED = {"forward": 40, "absent": 8, "idle": 8, "bad_header": 8, "wrong_dest": 6, "wrong_class": 6,
               "wrong_stamp": 6, "reserved_type": 3}
ALL_STRAY = {"absent": 40, "idle": 20, "data": 25, "bad_header": 15}


@cocotb.test()
async def test_every_classification(dut):
    """Random grants and cells reach every fate; answers, routes, forwards and events match the model."""
    bench = Bench(dut, seed=11)
    slots = 600
    await bench.start(slots * 4)
    await bench.run(slots, grant_density=0.7, strobe_rate=0.9, granted_mix=ALL_GRANTED, stray_mix=ALL_STRAY,
                    fence_rate=0.1)
    for fate in range(1, len(FATE_NAMES)):
        seen = bench.fates.get(fate, 0)
        assert seen >= 20, f"fate {FATE_NAMES[fate]} seen {seen} times in {slots} slots"
    dut._log.info("fates over %d slots: %s", slots,
                  {FATE_NAMES[fate]: count for fate, count in sorted(bench.fates.items())})


@cocotb.test()
async def test_one_fate_event_per_granted_slot(dut):
    """Every granted slot raises exactly one of the forwarded, empty, mismatch, header-error and fenced events,
    which csr counts in FORWARDED, EMPTY_SLOTS, MISMATCHES, HEADER_LOSSES and FENCED, and a slot without a grant
    raises none of the first four, so a port's grants equal the sum of its five counts while it is scheduled."""
    bench = Bench(dut, seed=17)
    slots = 400
    granted_bits = event_bit(FATE_FORWARDED) | event_bit(2) | event_bit(3) | event_bit(4) | event_bit(FATE_FENCED)
    grant_only_bits = granted_bits & ~event_bit(FATE_FENCED)
    header_bit = event_bit(4)
    grants = [0] * bench.nports
    header_losses = [0]

    def check_slot(slot, answers):
        events = int(dut.slot_csr_events.value)
        for port, answer in enumerate(answers):
            bits = (events >> (6 * port)) & 0x3F
            if answer.granted:
                assert bin(bits & granted_bits).count("1") == 1 and bits == bits & granted_bits, (
                    f"slot {slot} input {port}: granted slot with events {bits:06b}")
                grants[port] += 1
                header_losses[0] += bool(bits & header_bit)
            else:
                assert bits & grant_only_bits == 0, f"slot {slot} input {port}: no grant, events {bits:06b}"

    await bench.start(slots * 4)
    await bench.run(slots, grant_density=0.7, strobe_rate=0.9, granted_mix=ALL_GRANTED, stray_mix=ALL_STRAY,
                    fence_rate=0.1, check_slot=check_slot)
    assert sum(grants) > 0 and header_losses[0] >= 10, f"{sum(grants)} granted slots, {header_losses[0]} header losses"
    dut._log.info("granted slots %s, header losses %d", grants, header_losses[0])


@cocotb.test()
async def test_history_wrap_at_l64(dut):
    """At L = 64 with a full permutation granted on every slot, every answer slot finds its own grant."""
    bench = Bench(dut, seed=12)
    bench.latency = 64
    slots = 420
    first_answer_slot = 1 + bench.latency
    checked = []

    def check_slot(slot, answers):
        if slot < first_answer_slot:
            return
        for port, answer in enumerate(answers):
            assert answer.granted and answer.fate == FATE_FORWARDED, (
                f"slot {slot} input {port}: expected a forwarded grant, model has {answer}")
        checked.append(slot)

    await bench.start(slots * 4)
    bench.latency = 64
    await bench.run(slots, grant_density=1.0, strobe_rate=1.0, check_slot=check_slot)
    expected_slots = slots - first_answer_slot
    assert len(checked) == expected_slots, f"checked {len(checked)} answer slots, expected {expected_slots}"
    dut._log.info("L=64: %d answer slots of %d inputs each forwarded, history wrapped %d times",
                  len(checked), bench.nports, slots // 128)


@cocotb.test()
async def test_latency_apply_clears_history(dut):
    """A latency apply at a slot boundary drops the grants in flight and zeroes the in-flight counts."""
    bench = Bench(dut, seed=13)
    slots_per_round = 60
    rounds = [(30, 64), (31, 5), (29, 2), (33, 33)]
    await bench.start(len(rounds) * 4 * (2 * slots_per_round + 8))
    for apply_slot, new_latency in rounds:
        await bench.reset()
        bench.latency = 8
        await bench.run(slots_per_round, grant_density=0.8, granted_mix={"forward": 1},
                        apply_at=4 * apply_slot, new_latency=new_latency)
        assert bench.model.dropped > 0, f"apply in slot {apply_slot} dropped no grant"
        await bench.run(slots_per_round, grant_density=0.8, granted_mix={"forward": 1})
        dut._log.info("apply in slot %d to L=%d dropped %d grants", apply_slot, new_latency, bench.model.dropped)


@cocotb.test()
async def test_fenced_served_cell(dut):
    """A granted cell that matches its grant but meets a fenced output is marked served, and one that does
    not match is plain fenced; both count as fenced."""
    bench = Bench(dut, seed=15)
    bench.latency = 6
    await bench.start(4 * 80)
    source, output = 1, 2
    single = [NO_GRANT] * bench.nports
    single[source] = Grant(True, output, 0)

    for case, want in (("forward", FATE_FENCED_SERVED), ("wrong_stamp", FATE_FENCED), ("bad_header", FATE_FENCED)):
        grant_slot = bench.model.cycle // 4 + 2
        answer_slot = grant_slot + 1 + bench.latency
        seen = []
        dut._log.info("fenced answer with a %s cell: grant in slot %d, answer slot %d", case, grant_slot,
                      answer_slot)

        def plan(slot, grant_slot=grant_slot):
            return single if slot == grant_slot else None

        def scheduled(slot, answer_slot=answer_slot):
            return [port != output or slot != answer_slot for port in range(bench.nports)]

        def watch(slot, answers, answer_slot=answer_slot, seen=seen):
            if slot == answer_slot:
                seen.append(answers[source].fate)

        await bench.run(bench.latency + 6, grant_plan=plan, granted_mix={case: 1}, scheduled_plan=scheduled,
                        check_slot=watch)
        assert seen == [want], f"{case} cell at a fenced output: fates {[FATE_NAMES[f] for f in seen]}, " \
                               f"expected {FATE_NAMES[want]}"


# Slot cells that link_rx presents for a cell cut after its slot began: the cell keeps its own header, and a
# fragment that a stray start-of-cell opened stands in the slot with a header that fails its check
LATE_CUT_FORMS = (
    ("data cell", "forward", "scheduled", FATE_FORWARDED),
    ("idle cell", "idle", "scheduled", 2),
    ("cell with a bad header", "bad_header", "scheduled", 4),
    ("fragment", "bad_header", "scheduled", 4),
    ("data cell, grant reclaimed", "forward", "fenced", FATE_FENCED_SERVED),
    ("fragment, grant reclaimed", "bad_header", "fenced", FATE_FENCED),
    ("data cell, grant dropped by a latency apply", "forward", "apply", 5),
)


@cocotb.test()
async def test_late_cut_fates(dut):
    """Every late-cut form gives its slot exactly one fate and one counter event: a cut data cell is
    forwarded, a cut idle cell leaves the slot empty, a cut cell or fragment with a bad header is a header
    error, a reclaimed grant is fenced and a grant dropped by a latency apply leaves an unexpected cell."""
    bench = Bench(dut, seed=16)
    bench.latency = 6
    await bench.start(4 * len(LATE_CUT_FORMS) * (bench.latency + 6))
    source, output = 1, 2
    single = [NO_GRANT] * bench.nports
    single[source] = Grant(True, output, 0)

    for name, case, slot_kind, want in LATE_CUT_FORMS:
        grant_slot = bench.model.cycle // 4 + 2
        answer_slot = grant_slot + 1 + bench.latency
        seen = []
        dut._log.info("late cut of a %s: grant in slot %d, answer slot %d", name, grant_slot, answer_slot)

        def plan(slot, grant_slot=grant_slot):
            return single if slot == grant_slot else None

        def scheduled(slot, answer_slot=answer_slot, slot_kind=slot_kind):
            return [port != output or slot != answer_slot or slot_kind != "fenced" for port in range(bench.nports)]

        def watch(slot, answers, answer_slot=answer_slot, seen=seen):
            if slot == answer_slot:
                events = (int(dut.slot_csr_events.value) >> (6 * source)) & 0x3F
                seen.append((answers[source].fate, events))

        apply_at = 4 * answer_slot if slot_kind == "apply" else None
        await bench.run(bench.latency + 6, grant_plan=plan, granted_mix={case: 1},
                        scheduled_plan=scheduled, check_slot=watch, apply_at=apply_at, new_latency=bench.latency)
        assert seen == [(want, event_bit(want))], (
            f"late cut of a {name}: fates and events {[(FATE_NAMES[fate], f'{events:06b}') for fate, events in seen]}, "
            f"expected {FATE_NAMES[want]} with events {event_bit(want):06b}")


@cocotb.test()
async def test_in_flight_counters(dut):
    """In-flight counts rise with grants, fall with answers and reach zero when grants stop."""
    bench = Bench(dut, seed=14)
    bench.latency = 20
    await bench.start(4 * 140)
    bench.latency = 20
    await bench.run(60, grant_density=0.9, granted_mix=ALL_GRANTED, stray_mix=ALL_STRAY, fence_rate=0.1,
                    stop_grants_after=36)
    busy = bench.model.in_flight_in + bench.model.in_flight_out
    assert all(count == 0 for count in busy), f"in-flight counts {busy} after the last answer slot"
    assert int(dut.slot_none_in_flight.value) == 1, "slot_none_in_flight low with no grant in flight"

    # Grant input 1 to output 2 once; the flags of both ports follow it over the loop
    source, output = 1, 2
    grant_slot = bench.model.cycle // 4 + 3
    single = [NO_GRANT] * bench.nports
    single[source] = Grant(True, output, 1)
    busy_cycles = []

    def plan(slot):
        return single if slot == grant_slot else None

    def watch(slot, answers):
        busy_cycles.append((slot, bench.model.in_flight_in[source], bench.model.in_flight_out[output]))

    await bench.run(40, grant_plan=plan, granted_mix={"forward": 1}, check_slot=watch)
    answer_slot = grant_slot + 1 + bench.latency
    busy_slots = [slot for slot, count_in, count_out in busy_cycles if count_in == 1 and count_out == 1]
    assert busy_slots == list(range(grant_slot + 1, answer_slot + 1)), (
        f"input {source} / output {output} busy in slots {busy_slots}, expected {grant_slot + 1}..{answer_slot}")


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset in mid-traffic returns every output to its reset value and drops the history."""
    bench = Bench(dut, seed=15)
    await bench.start(4 * 220)
    for slots_before in (37, 52):
        bench.latency = 12
        await bench.run(slots_before, grant_density=0.8, granted_mix=ALL_GRANTED, stray_mix=ALL_STRAY)
        await bench.reset(cycles=2)
        # The first cycle after reset is checked inside run, then traffic resumes
        await bench.run(50, grant_density=0.8, granted_mix=ALL_GRANTED, stray_mix=ALL_STRAY)


def test_slot_ctl():
    from tb import runner
    here = Path(__file__).resolve().parent
    for nports in (8, 32):
        runner.run(
            name=f"d3_slot_ctl_{nports}p",
            toplevel="chx_slot_ctl",
            filelists=["rtl/common/common.f", "rtl/slot_ctl/slot_ctl.f", "rtl/slot_ctl/slot_ctl_checkers.f"],
            test_module="test_slot_ctl",
            module_dir=here,
            parameters={"NPORTS": nports},
            extra_env={"CHX_NPORTS": str(nports)},
        )
