"""Top-level precedence and ordering tests."""

import os
from dataclasses import dataclass, field

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from tb import crc
from tb.apb import APPLY_LIVE_SLOTS, apply_live_cycle
from tb.env import Env
from tb.pcs import FRAMING_GAP, HEADER_BIT, PAYLOAD_BIT, PCS_HEADER
from tb.top_run import cases, run_top
from test_top_protocol_errors import record_freed

FATE_COUNTERS = (
    "EMPTY_SLOTS",
    "MISMATCHES",
    "UNEXPECTED",
    "FENCED",
    "HEADER_ERRORS",
    "PAYLOAD_ERRORS",
    "FRAMING_ERRORS",
    "PCS_ERRORS",
)
RESERVED_TYPES = (2, 3)

# Fate precedence
FATE_LATENCY = 16
FATE_INPUT = 1
FATE_OUTPUT = 2
OTHER_OUTPUT = 3
UNEXPECTED_INPUT = 5
UNEXPECTED_OUTPUT = 6
FATE_BACKLOG = 400
FATE_SETTLE_SLOTS = 4
FATE_WARMUP_SLOTS = 40
CRAFTED_SEQ = 1 << 30
PAYLOAD_FLIP_BIT = 8 * 40
HEADER_CRC_BIT = 8 * crc.HDR_FIELD_BYTES
DOWN_HOLD_SLOTS = 8
READMIT_SLOTS = 200

# Fence priority
WINDOW_CELLS = 1024
PRIORITY_DEGRADE = 2
PRIORITY_CLEAR = 3
ERROR_SPACING_SLOTS = 100
WINDOW_ERROR_OFFSETS = (300, 600)
UP_COINCIDENCE_PORT = 2
DEGRADED_COINCIDENCE_PORT = 3
THRESHOLD_OVERLAP_PORT = 4
ADMIN_ALONE_PORT = 6
RESYNC_COINCIDENCE_PORT = 5
RESYNC_LIMIT_SLOTS = 48
# Every port outside the error windows shares one phase, so their RESYNC to UP times agree
PRIORITY_PHASES = (1, 1, 2, 3, 0, 1, 1, 1)
APPLY_LEAD_SLOTS = 8
FIRST_WINDOW_LIMIT_SLOTS = 3 * WINDOW_CELLS

# VOQ limit between reports
LIMIT_INPUT = 1
LIMIT_VOQ_A = (3, 0)
LIMIT_VOQ_B = (4, 0)
LIMIT_CELLS = 6
LIMIT_LOW = 2
LIMIT_HIGH = 4095
LIMIT_QUIET_SLOTS = 28
LIMIT_RESTORE_SLOTS = 20

# Age threshold between reports
AGE_INPUT = 1
AGE_OUTPUTS = (3, 4)
AGE_HIGH_CELLS = 80
AGE_LOW_CELLS = 3
AGE_OLD_THRESHOLD = 4095
AGE_NEW_THRESHOLD = 10
AGE_LOW_WAIT_SLOTS = 40

# Freed count moving back
FREED_OUTPUT = 2
FREED_INPUTS = (1, 3)
FREED_LIMIT = 8
FREED_BACKLOG = 120
FREED_DRAIN_RATE = 0.5
FREED_BACK = 6
FREED_STEADY_SLOTS = 80
FREED_MOVES = 12
FREED_SPACING_SLOTS = 13
FREED_AFTER_SLOTS = 60
FREED_HELD_BACKLOG = 60

# Credit limit at a slot boundary
CREDIT_STEP_LIMIT = 4
CREDIT_STEP_BACKLOG = 30
CREDIT_STEP_SETTLE_SLOTS = 60
CREDIT_STEP_AFTER_SLOTS = 20


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def all_ports(env):
    return (1 << env.nports) - 1


class ApplyMonitor:
    """Cycle of the first access cycle of every APPLY write seen at the pins."""

    def __init__(self, env):
        self.env = env
        self.address = env.regs.addr("APPLY")
        self.cycles = []
        self._task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        previous = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            access = int(dut.apb_psel.value) & int(dut.apb_penable.value)
            first = access and not previous
            if first and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) == self.address:
                self.cycles.append(self.env.cycle)
            previous = access


async def apply_live_from(env, monitor, slot, registers):
    """Write the shadows, then APPLY with its first access cycle in slot - 2, so that the new values are live
    from cycle 4 slot. Fails when the access cycle missed that slot."""
    access_slot = slot - APPLY_LIVE_SLOTS
    for name, value in registers.items():
        await env.apb.write_reg(name, value)
    if env.slot >= access_slot:
        env.fail(f"slot {env.slot}: too late to place an APPLY in slot {access_slot}")
    await env.wait_slot(access_slot)
    seen = len(monitor.cycles)
    await env.apb.write_reg("APPLY", env.regs["APPLY_GO_MASK"], aligned=True)
    access = monitor.cycles[-1] if len(monitor.cycles) == seen + 1 else None
    if access is None or apply_live_cycle(access) != 4 * slot:
        env.fail(f"slot {env.slot}: APPLY access cycle {access}, expected one in slot {access_slot}")
    env.log.info(f"slot {env.slot}: APPLY of {registers} in cycle {access}, live from cycle {4 * slot}")
    return access


async def read_fate_counters(env, port):
    return (await env.read_counters(ports=[port], names=FATE_COUNTERS))[port]


def counter_delta(after, before):
    return {name: after[name] - before[name] for name in after}


def first_state_after(history, state, after_slot):
    """Tx slot of the first header at or after `after_slot` that shows `state`, or None."""
    for slot, seen in history:
        if slot >= after_slot and seen == state:
            return slot
    return None


def state_names(history):
    return [(slot, crc.FENCE_NAMES.get(state, state)) for slot, state in history]


# Fate precedence


@dataclass
class Answer:
    """One answer the card puts in a granted slot: served by the card, or an uplink cell made here (the card
    then counts the grant as answered idle). Fields differ from the grant by the given shifts."""

    name: str
    expected: dict
    serve: bool = False
    cell_type: int = crc.CELL_IDLE
    dest_shift: int = 0
    class_flip: int = 0
    stamp_shift: int = 0
    header_bad: bool = False
    payload_bad: bool = False
    faults: tuple = ()
    unstated: tuple = ()


SCHEDULED_ANSWERS = (
    Answer(
        "no cell, and its header is bad",
        {"EMPTY_SLOTS": 1, "FRAMING_ERRORS": 1},
        cell_type=crc.CELL_DATA,
        header_bad=True,
        faults=(FRAMING_GAP,),
        unstated=("HEADER_ERRORS",),
    ),
    Answer("idle cell with a bad CRC-16", {"HEADER_ERRORS": 1}, header_bad=True),
    Answer(
        "matching data cell with a PCS error on word 0",
        {"HEADER_ERRORS": 1, "PCS_ERRORS": 1},
        cell_type=crc.CELL_DATA,
        faults=(PCS_HEADER,),
    ),
    Answer("matching cell of reserved type 2", {"HEADER_ERRORS": 1}, cell_type=RESERVED_TYPES[0]),
    Answer(
        "cell of reserved type 3 with other fields",
        {"HEADER_ERRORS": 1},
        cell_type=RESERVED_TYPES[1],
        dest_shift=1,
        stamp_shift=1,
    ),
    Answer("idle cell with other fields", {"EMPTY_SLOTS": 1}, dest_shift=1, class_flip=1, stamp_shift=1),
    Answer("matching data cell with a payload error", {"PAYLOAD_ERRORS": 1}, serve=True, faults=(PAYLOAD_BIT,)),
    Answer(
        "data cell with another stamp and a payload error",
        {"MISMATCHES": 1, "PAYLOAD_ERRORS": 1},
        cell_type=crc.CELL_DATA,
        stamp_shift=1,
        payload_bad=True,
    ),
    Answer("data cell of the other class", {"MISMATCHES": 1}, cell_type=crc.CELL_DATA, class_flip=1),
    Answer("data cell for another output", {"MISMATCHES": 1}, cell_type=crc.CELL_DATA, dest_shift=1),
)

RECLAIMED_ANSWERS = (
    Answer("no cell", {"FENCED": 1, "FRAMING_ERRORS": 1}, faults=(FRAMING_GAP,)),
    Answer("idle cell with a bad CRC-16", {"FENCED": 1, "HEADER_ERRORS": 1}, header_bad=True),
    Answer("idle cell", {"FENCED": 1}),
    Answer("data cell with another stamp", {"FENCED": 1}, cell_type=crc.CELL_DATA, stamp_shift=1),
    Answer("matching data cell", {"FENCED": 1}, serve=True),
    Answer("matching cell of reserved type 2", {"FENCED": 1, "HEADER_ERRORS": 1}, cell_type=RESERVED_TYPES[0]),
)


@dataclass
class AnswerPlan:
    """Answers queued for the next granted slots of one card, each at or after its own earliest slot."""

    env: Env
    port: int
    queue: list = field(default_factory=list)
    applied: list = field(default_factory=list)

    def __post_init__(self):
        self.card = self.env.cards[self.port]
        self.pcs = self.env.pcs[self.port]
        build = self.card.build_cell
        self.card.build_cell = lambda slot: self._build(build, slot)

    def add(self, answer, earliest):
        self.queue.append((answer, earliest))

    def _build(self, build, slot):
        grant = self.card.grants.get(slot)
        if not self.queue or grant is None or slot < self.queue[0][1] or slot in self.card.late_pending:
            return build(slot)
        answer, _ = self.queue.pop(0)

        # Let the card answer, or make it answer idle and replace its cell
        if answer.serve:
            cell, cell_type = build(slot)
        else:
            self.card.answering = False
            try:
                cell, cell_type = build(slot)
            finally:
                self.card.answering = True
            cell, cell_type = self._craft(cell, grant, answer, slot)
        for kind in answer.faults:
            self.pcs.schedule(slot, kind)
        self.applied.append((slot, answer, grant))
        self.env.log.info(f"slot {slot} port {self.port}: answers the grant of tx slot {grant.tx_slot} with {answer.name}")
        return cell, cell_type

    def _craft(self, cell, grant, answer, slot):
        fields, _ = crc.header_fields(cell[: crc.HDR_BYTES])
        header = crc.UpHeader.unpack(fields)
        header.cell_type = answer.cell_type
        header.dest = (grant.port + answer.dest_shift) % self.env.nports
        header.cls = grant.cls ^ answer.class_flip
        header.stamp = (grant.stamp + answer.stamp_shift) & crc.STAMP_MASK
        payload = crc.ZERO_PAYLOAD
        if answer.cell_type != crc.CELL_IDLE:
            seq = CRAFTED_SEQ + len(self.applied)
            payload = crc.build_payload(self.port, header.dest, header.cls, seq, slot)
        if answer.payload_bad:
            payload = crc.flip_bit(payload, PAYLOAD_FLIP_BIT)
        made = crc.build_cell(header.pack(), payload)
        if answer.header_bad:
            made = crc.flip_bit(made, HEADER_CRC_BIT)
        return made, crc.CELL_IDLE if answer.cell_type == crc.CELL_IDLE else crc.CELL_DATA


def check_delta(delta, answer, where, problems, log):
    unstated = {name: delta[name] for name in answer.unstated}
    wrong = {
        name: (delta[name], answer.expected.get(name, 0))
        for name in FATE_COUNTERS
        if name not in answer.unstated and delta[name] != answer.expected.get(name, 0)
    }
    log.info(f"{where}: {answer.name}: counter changes {delta}" + (f", not stated {unstated}" if unstated else ""))
    if wrong:
        problems.append(f"{where}: {answer.name}: (seen, expected) {wrong}")


def check_cells(env, dropped, problems):
    """Every data cell a card sent is delivered once, except the ones in `dropped`, which never arrive, and
    no cell made by the test arrives. Duplicates and misroutes fail at egress."""
    received = env.received_cells()
    named, unnamed = env.corrupt_deliveries()
    sent = env.sent_cells()
    for key, cell in sent.items():
        delivered = key in received or key in named
        if key in dropped and delivered:
            problems.append(f"cell {key} sent in slot {cell.slot} should have been dropped and was delivered")
        elif key not in dropped and not delivered:
            problems.append(f"cell {key} sent in slot {cell.slot} for output {cell.dest} was never delivered")
    foreign = [key for key in list(received) + list(named) if key not in sent]
    if foreign:
        problems.append(f"cells made by the test were delivered: {foreign[:6]}")
    if any(unnamed.values()):
        problems.append(f"corrupt cells that name no source: {unnamed}")


async def reclaim_phase(env, plan, fenced_port, stray_input, problems):
    """Clear the admin enable of `fenced_port` while input 1 has grants in flight to output 2, answer the
    reclaimed slots in every way of RECLAIMED_ANSWERS, send a data cell with no grant from `stray_input`
    to the fenced port's output side, and check the fate counters. Readmits the port and returns the tx
    slots from which its header showed DOWN and then UP."""
    card = env.cards[FATE_INPUT]
    history = env.cards[fenced_port].fence_history
    stray = env.cards[stray_input]
    inputs = sorted({FATE_INPUT, stray_input})
    before = {port: await read_fate_counters(env, port) for port in inputs}
    await env.configure(admin_enable=all_ports(env) & ~(1 << fenced_port))
    cleared_slot = env.slot
    fence_slot = None
    while fence_slot is None:
        fence_slot = first_state_after(history, crc.FENCE_DOWN, cleared_slot - 4)
        if env.slot - cleared_slot > DOWN_HOLD_SLOTS:
            env.fail(f"slot {env.slot}: port {fenced_port} not DOWN {DOWN_HOLD_SLOTS} slots after its admin enable was cleared")
        await env.wait_slots(1)
    where = f"port {fenced_port} fenced from answer slot {fence_slot + 1}"
    env.log.info(f"port {fenced_port} DOWN in the header of tx slot {fence_slot}; answer slots from {fence_slot + 1} are reclaimed")

    # Answer the reclaimed slots
    for answer in RECLAIMED_ANSWERS:
        plan.add(answer, fence_slot + 2)
    await env.wait_slot(fence_slot + FATE_LATENCY + 4)
    if plan.queue:
        problems.append(f"{where}: only {len(RECLAIMED_ANSWERS) - len(plan.queue)} reclaimed slots had grants")
        plan.queue.clear()

    # Send a data cell with no grant, from the fenced input or to the fenced output
    stray_slot = env.slot + 4
    if stray_slot in stray.grants:
        env.fail(f"slot {env.slot}: port {stray_input} still has a grant for slot {stray_slot}")
    stray.unsolicited[stray_slot] = (OTHER_OUTPUT if stray_input == fenced_port else fenced_port, 0)
    await env.wait_slot(stray_slot + DOWN_HOLD_SLOTS)
    after = {port: await read_fate_counters(env, port) for port in inputs}
    if env.cards[fenced_port].fence_state != crc.FENCE_DOWN:
        problems.append(f"{where}: left DOWN before the checks ended: {state_names(history[-4:])}")

    # Count every reclaimed grant once as fenced
    reclaimed = [grant for grant in card.grant_log if grant.answer_slot > fence_slot]
    expected = {"FENCED": len(reclaimed)}
    for answer in RECLAIMED_ANSWERS:
        for name, count in answer.expected.items():
            if name != "FENCED":
                expected[name] = expected.get(name, 0) + count
    stray_fate = "FENCED" if stray_input == fenced_port else "UNEXPECTED"
    stray_expected = expected if stray_input == FATE_INPUT else {}
    stray_expected[stray_fate] = stray_expected.get(stray_fate, 0) + 1
    for port in inputs:
        phase = Answer(
            f"{len(reclaimed)} reclaimed slots" if port == FATE_INPUT else "no reclaimed slot",
            expected if port == FATE_INPUT else stray_expected,
        )
        if port == stray_input:
            phase.name += f" and a data cell with no grant counted as {stray_fate.lower()}"
        check_delta(counter_delta(after[port], before[port]), phase, f"{where}, input {port}", problems, env.log)

    # Readmit the port
    await env.configure(admin_enable=all_ports(env))
    readmit_slot = env.slot
    while first_state_after(history, crc.FENCE_UP, readmit_slot) is None:
        if env.slot > readmit_slot + READMIT_SLOTS:
            env.fail(f"slot {env.slot}: port {fenced_port} not UP {READMIT_SLOTS} slots after readmission: {state_names(history[-4:])}")
        await env.wait_slots(1)
    return fence_slot, first_state_after(history, crc.FENCE_UP, readmit_slot)


@cocotb.test()
async def fate_precedence(dut):
    """Input 1 holds a backlog for output 2 with L = 16 and answers chosen granted slots with cells that meet
    two fate rules at once. While both ports are scheduled each answer changes the fate counters of port 1
    exactly as the first applicable fate says, and a data cell with no grant from input 5 counts as
    unexpected. With input 1 fenced, and then with output 2 fenced, every reclaimed slot counts once as
    fenced whatever it carried. A data cell with no grant counts as fenced from the fenced input and as
    unexpected from input 5 to the fenced output. Every other cell is delivered once and no made-up cell
    arrives.
    HEADER_ERRORS of a cell discarded for framing is not stated and is only logged."""
    env = await start_env(dut, 3000, latency=FATE_LATENCY)
    problems = []
    plan = AnswerPlan(env, FATE_INPUT)
    card = env.cards[FATE_INPUT]
    await env.bring_up()
    card.add_cells(FATE_OUTPUT, 0, FATE_BACKLOG, env.slot)
    await env.wait_slots(FATE_WARMUP_SLOTS)

    # Answer one granted slot at a time while scheduled
    before = await read_fate_counters(env, FATE_INPUT)
    for answer in SCHEDULED_ANSWERS:
        plan.add(answer, env.slot + 2)
        while plan.queue:
            await env.wait_slots(1)
        slot = plan.applied[-1][0]
        await env.wait_slot(slot + FATE_SETTLE_SLOTS)
        after = await read_fate_counters(env, FATE_INPUT)
        check_delta(counter_delta(after, before), answer, f"answer slot {slot}", problems, env.log)
        before = after

    # Send a data cell with no grant from an idle input
    spare = env.cards[UNEXPECTED_INPUT]
    unexpected_slot = env.slot + 4
    spare.unsolicited[unexpected_slot] = (UNEXPECTED_OUTPUT, 0)
    spare_before = await read_fate_counters(env, UNEXPECTED_INPUT)
    await env.wait_slot(unexpected_slot + FATE_SETTLE_SLOTS)
    spare_after = await read_fate_counters(env, UNEXPECTED_INPUT)
    unexpected = Answer("data cell with no grant", {"UNEXPECTED": 1})
    check_delta(counter_delta(spare_after, spare_before), unexpected, f"slot {unexpected_slot} port {UNEXPECTED_INPUT}", problems, env.log)

    # Fence input 1, then output 2, each with grants in flight
    dropped = {(UNEXPECTED_INPUT, seq) for seq in spare.sent}
    for fenced_port, stray_input in ((FATE_INPUT, FATE_INPUT), (FATE_OUTPUT, UNEXPECTED_INPUT)):
        await env.wait_slots(FATE_WARMUP_SLOTS)
        fence_slot, up_slot = await reclaim_phase(env, plan, fenced_port, stray_input, problems)
        dropped |= {(FATE_INPUT, seq) for seq, sent in card.sent.items() if fence_slot < sent.slot < up_slot}
        dropped |= {(UNEXPECTED_INPUT, seq) for seq in spare.sent}
    await env.drain()
    counters = await env.read_counters(ports=[FATE_INPUT, UNEXPECTED_INPUT])

    # Check every cell and the forwarded counts
    check_cells(env, dropped, problems)
    for port in (FATE_INPUT, UNEXPECTED_INPUT):
        delivered = sum(1 for key in env.received_cells() if key[0] == port)
        delivered += sum(1 for key in env.corrupt_deliveries()[0] if key[0] == port)
        if counters[port]["FORWARDED"] != delivered:
            problems.append(f"port {port}: FORWARDED {counters[port]['FORWARDED']}, {delivered} cells delivered")
    idle = [answer.grant.tx_slot for answer in card.answers if answer.empty and answer.grant.tx_slot is not None]
    made = {slot for slot, answer, _ in plan.applied if not answer.serve}
    unplanned = [answer.grant.answer_slot for answer in card.answers if answer.empty and answer.grant.answer_slot not in made]
    env.log.info(f"slot {env.slot}: {len(idle)} grants answered idle by the card model, {len(unplanned)} of them not made by the test")
    if unplanned:
        problems.append(f"grants of port {FATE_INPUT} answered idle outside the test's answers, answer slots {unplanned[:6]}")
    if problems:
        env.fail("; ".join(problems))


# Fence priority


@cocotb.test()
async def fence_priority(dut):
    """Two fence conditions at one slot boundary, with degrade threshold 2, clear threshold 3 and
    fence-on-degrade set. An admin clear alone lands at the second boundary after its APPLY, where the new
    enable is live, and an admin enable alone gives RESYNC there and UP a fixed number of slots later. Port 5, in RESYNC, has its admin enable
    cleared at the boundary at which it would go UP and must go DOWN. Header errors every 100
    slots make ports 2, 3 and 4 DEGRADED at a window end W. At W + 1,024 port 2 returns UP (clean window),
    port 3, clean too, has its admin enable cleared at that boundary and must go DOWN, and port 4, with two
    errors that meet both thresholds, must go DOWN. At W + 2,048 port 2, UP with two errors in the window
    and its admin enable cleared at that boundary, must go DOWN and never show DEGRADED."""
    phases = [PRIORITY_PHASES[port % len(PRIORITY_PHASES)] for port in range(len(dut.pcs_rx_valid))]
    env = await start_env(dut, 5 * WINDOW_CELLS + 1000, phases=phases)
    problems = []
    monitor = ApplyMonitor(env)
    windowed = (UP_COINCIDENCE_PORT, DEGRADED_COINCIDENCE_PORT, THRESHOLD_OVERLAP_PORT)
    await env.bring_up(registers={"WINDOW": PRIORITY_DEGRADE | PRIORITY_CLEAR << 16, "FENCE_CTRL": 1})
    enabled = all_ports(env)

    # Clear one admin enable alone, then set it again and time RESYNC to UP
    history = env.cards[ADMIN_ALONE_PORT].fence_history
    live = env.slot + APPLY_LEAD_SLOTS
    await apply_live_from(env, monitor, live, {"ADMIN_ENABLE": enabled & ~(1 << ADMIN_ALONE_PORT)})
    await env.wait_slots(4)
    down = first_state_after(history, crc.FENCE_DOWN, live - APPLY_LIVE_SLOTS - 2)
    env.log.info(f"port {ADMIN_ALONE_PORT}: admin clear live from slot {live}, DOWN from tx slot {down}")
    if down != live:
        problems.append(f"port {ADMIN_ALONE_PORT}: admin clear live from slot {live} showed DOWN from tx slot {down}, expected {live}")
    live = env.slot + APPLY_LEAD_SLOTS
    await apply_live_from(env, monitor, live, {"ADMIN_ENABLE": enabled})
    await env.wait_slots(RESYNC_LIMIT_SLOTS)
    resync = first_state_after(history, crc.FENCE_RESYNC, live - APPLY_LIVE_SLOTS - 2)
    up = first_state_after(history, crc.FENCE_UP, live - APPLY_LIVE_SLOTS - 2)
    env.log.info(f"port {ADMIN_ALONE_PORT}: admin enable live from slot {live}, RESYNC from tx slot {resync}, UP from {up}")
    if resync != live or up is None:
        env.fail(f"port {ADMIN_ALONE_PORT}: admin enable live from slot {live}: RESYNC at {resync}, UP at {up}; expected RESYNC at {live}")
    resync_to_up = up - resync

    # Clear an admin enable at the boundary at which a RESYNC port would go UP
    history = env.cards[RESYNC_COINCIDENCE_PORT].fence_history
    enabled &= ~(1 << RESYNC_COINCIDENCE_PORT)
    await apply_live_from(env, monitor, env.slot + APPLY_LEAD_SLOTS, {"ADMIN_ENABLE": enabled})
    await env.wait_slots(4)
    live = env.slot + APPLY_LEAD_SLOTS
    await apply_live_from(env, monitor, live, {"ADMIN_ENABLE": enabled | 1 << RESYNC_COINCIDENCE_PORT})
    resync_end = live + resync_to_up
    await apply_live_from(env, monitor, resync_end, {"ADMIN_ENABLE": enabled})
    await env.wait_slot(resync_end + RESYNC_LIMIT_SLOTS)
    seen = [(slot, state) for slot, state in history if slot >= live - APPLY_LIVE_SLOTS]
    env.log.info(f"port {RESYNC_COINCIDENCE_PORT}: admin clear against RESYNC to UP at tx slot {resync_end}: {state_names(seen)}")
    if seen != [(live, crc.FENCE_RESYNC), (resync_end, crc.FENCE_DOWN)]:
        problems.append(
            f"port {RESYNC_COINCIDENCE_PORT}: admin clear against RESYNC to UP: expected RESYNC from tx slot "
            f"{live} and DOWN from {resync_end}, fence history {state_names(seen)}"
        )

    # Inject spaced header errors until each windowed port is DEGRADED
    first_window = {}
    start = env.slot

    def spaced_errors(slot):
        if slot % ERROR_SPACING_SLOTS == 0:
            for port in windowed:
                if port not in first_window:
                    env.pcs[port].schedule(slot + 4, HEADER_BIT)

    env.slot_hooks.append(spaced_errors)
    while len(first_window) < len(windowed):
        for port in windowed:
            degraded = first_state_after(env.cards[port].fence_history, crc.FENCE_DEGRADED, start)
            if port not in first_window and degraded is not None:
                first_window[port] = degraded
                env.log.info(f"port {port}: DEGRADED from tx slot {degraded}")
        if env.slot - start > FIRST_WINDOW_LIMIT_SLOTS:
            env.fail(f"slot {env.slot}: not every port DEGRADED within {FIRST_WINDOW_LIMIT_SLOTS} slots: {first_window}")
        await env.wait_slots(1)
    env.slot_hooks.remove(spaced_errors)

    # Plan the window errors and the admin clears
    overlap_end = first_window[THRESHOLD_OVERLAP_PORT] + WINDOW_CELLS
    up_end = first_window[UP_COINCIDENCE_PORT] + 2 * WINDOW_CELLS
    degraded_end = first_window[DEGRADED_COINCIDENCE_PORT] + WINDOW_CELLS
    for offset in WINDOW_ERROR_OFFSETS:
        env.pcs[THRESHOLD_OVERLAP_PORT].schedule(overlap_end - WINDOW_CELLS + offset, HEADER_BIT)
        env.pcs[UP_COINCIDENCE_PORT].schedule(up_end - WINDOW_CELLS + offset, HEADER_BIT)
    clears = {}
    for port, boundary in ((DEGRADED_COINCIDENCE_PORT, degraded_end), (UP_COINCIDENCE_PORT, up_end)):
        clears.setdefault(boundary, []).append(port)
    live_slots = sorted(clears)
    if any(later - earlier < 2 for earlier, later in zip(live_slots, live_slots[1:])):
        env.fail(f"admin clears needed live from adjacent slots {live_slots}; the windows do not allow this test's stimulus")
    for slot in live_slots:
        for port in clears[slot]:
            enabled &= ~(1 << port)
        await env.wait_slot(slot - APPLY_LEAD_SLOTS)
        await apply_live_from(env, monitor, slot, {"ADMIN_ENABLE": enabled})
    await env.wait_slot(max(up_end, overlap_end, degraded_end) + 8)

    # Check each port at its boundary
    def since_first_window(port):
        return [(slot, state) for slot, state in env.cards[port].fence_history if slot >= first_window[port]]

    period_end = first_state_after(env.cards[UP_COINCIDENCE_PORT].fence_history, crc.FENCE_UP, first_window[UP_COINCIDENCE_PORT] + 1)
    if period_end != first_window[UP_COINCIDENCE_PORT] + WINDOW_CELLS:
        problems.append(
            f"port {UP_COINCIDENCE_PORT}: DEGRADED at {first_window[UP_COINCIDENCE_PORT]}, UP after a clean window at "
            f"{period_end}, expected one window of {WINDOW_CELLS} cells later"
        )
    expectations = (
        (DEGRADED_COINCIDENCE_PORT, degraded_end, crc.FENCE_UP, "admin clear against a clean window"),
        (THRESHOLD_OVERLAP_PORT, overlap_end, crc.FENCE_UP, "fence-on-degrade against a window inside the clear threshold"),
        (UP_COINCIDENCE_PORT, up_end, crc.FENCE_DEGRADED, "admin clear against an errored window"),
    )
    for port, boundary, losing_state, what in expectations:
        seen = since_first_window(port)
        env.log.info(f"port {port}: {what} at tx slot {boundary}: {state_names(seen)}")
        at_boundary = [state for slot, state in seen if slot == boundary]
        if at_boundary != [crc.FENCE_DOWN]:
            problems.append(f"port {port}: {what}: expected DOWN from tx slot {boundary}, fence history {state_names(seen)}")
        losing = [slot for slot, state in seen if state == losing_state and boundary - 1 <= slot <= boundary + 1]
        if losing:
            problems.append(f"port {port}: {what}: showed {crc.FENCE_NAMES[losing_state]} at tx slot {losing}")
    others = [port for port in range(env.nports) if port not in windowed + (ADMIN_ALONE_PORT, RESYNC_COINCIDENCE_PORT)]
    for port in others:
        left = [(slot, state) for slot, state in env.cards[port].fence_history if slot > start and state != crc.FENCE_UP]
        if left:
            problems.append(f"port {port}: left UP without errors: {state_names(left)}")
    if problems:
        env.fail("; ".join(problems))


# Applies close together


def access_cycles(env, count):
    """First access cycles of the last `count` APB transfers."""
    return [entry[6] for entry in env.apb.log[-count:]]


async def back_to_back_case(env, port, slot, write_phase, problems, what, expected):
    """Write a cleared ADMIN_ENABLE bit of `port`, APPLY with its access in cycle 4 slot + write_phase - 3,
    then write the bit set again with its access in cycle 4 slot + write_phase. With `write_phase` 3 the write
    lands at the staging edge and nothing else follows; with 4 (phase 0 of the next slot) a second APPLY
    follows in the last cycle of that slot. `expected` is the whole fence history from slot `slot` on, as
    (tx slot or None for any, state)."""
    dut = env.dut
    everyone = all_ports(env)
    history = env.cards[port].fence_history
    await env.apb.write_reg("ADMIN_ENABLE", everyone & ~(1 << port))
    if env.slot >= slot - 1:
        env.fail(f"slot {env.slot}: too late to place the applies in slot {slot}")
    await env.wait_slot(slot - 1)
    await ClockCycles(dut.clk, write_phase, rising=False)
    await env.apb.write_reg("APPLY", env.regs["APPLY_GO_MASK"], aligned=True)
    await env.apb.write_reg("ADMIN_ENABLE", everyone, aligned=True)
    transfers = 2
    if write_phase == 4:
        await env.apb.write_reg("APPLY", env.regs["APPLY_GO_MASK"], aligned=True)
        transfers = 3
    cycles = access_cycles(env, transfers)
    planned = [4 * slot + write_phase - 3, 4 * slot + write_phase, 4 * slot + 7][:transfers]
    if cycles != planned:
        env.fail(f"{what}: APB access cycles {cycles}, planned {planned}")
    await env.wait_slot(slot + RESYNC_LIMIT_SLOTS)
    seen = [(tx_slot, state) for tx_slot, state in history if tx_slot >= slot]
    env.log.info(f"port {port}: {what}, access cycles {cycles}: fence history {state_names(seen)}")
    matched = len(seen) == len(expected) and all(
        state == want and slot_wanted in (None, tx_slot) for (tx_slot, state), (slot_wanted, want) in zip(seen, expected)
    )
    if not matched:
        problems.append(f"port {port}: {what}: access cycles {cycles}, fence history {state_names(seen)}, expected {state_names(expected)}")


@cocotb.test()
async def applies_back_to_back(dut):
    """Port 6 under no traffic. An APPLY of its cleared admin enable with its access at phase 0 of slot s,
    followed by a shadow write that sets the bit again with its access at phase 3, the staging edge: the
    apply takes the shadows as they stood before the write, so the port is DOWN from tx slot s + 2 and stays
    DOWN until the next apply. Then an APPLY of the cleared bit at phase 1 of slot s, the bit written set
    again in slot s + 1 and a second APPLY in the last cycle of slot s + 1: the first apply drives the block
    for exactly slot s + 2, so the port is DOWN from tx slot s + 2 and RESYNC from s + 3, and later UP."""
    env = await start_env(dut, 2000)
    problems = []
    port = ADMIN_ALONE_PORT
    await env.bring_up()

    # Write a shadow at the staging edge of an apply
    slot = env.slot + APPLY_LEAD_SLOTS
    await back_to_back_case(
        env, port, slot, 3, problems, "shadow write at the staging edge", [(slot + APPLY_LIVE_SLOTS, crc.FENCE_DOWN)]
    )
    await env.configure(admin_enable=all_ports(env))
    await env.wait_slots(RESYNC_LIMIT_SLOTS)

    # Apply again in the next slot
    slot = env.slot + APPLY_LEAD_SLOTS
    await back_to_back_case(
        env, port, slot, 4, problems, "applies in consecutive slots",
        [(slot + 2, crc.FENCE_DOWN), (slot + 3, crc.FENCE_RESYNC), (None, crc.FENCE_UP)],
    )
    if problems:
        env.fail("; ".join(problems))


@cocotb.test()
async def credit_limit_at_boundary(dut):
    """Inputs 1 and 3 hold backlogs for output 2, whose card holds every cell it receives, with a class-0
    credit limit of 4: output 2 takes 4 cells and no more. The limit is then raised to 5, live from slot v.
    Commit reads the credit in the first cycle of slot v for the grants of tx slot v + 1, so exactly one
    more grant to output 2 follows, in tx slot v + 1."""
    env = await start_env(dut, 2000)
    monitor = ApplyMonitor(env)
    egress = env.cards[FREED_OUTPUT]
    await env.bring_up()
    await env.configure(credit_limits={FREED_OUTPUT: (CREDIT_STEP_LIMIT, CREDIT_STEP_LIMIT)})
    egress.drain_rate = 0.0
    for port in FREED_INPUTS:
        env.cards[port].add_cells(FREED_OUTPUT, 0, CREDIT_STEP_BACKLOG, env.slot)
    await env.wait_slots(CREDIT_STEP_SETTLE_SLOTS)
    if egress.held[0] != CREDIT_STEP_LIMIT:
        env.fail(f"slot {env.slot}: port {FREED_OUTPUT} holds {egress.held[0]} class-0 cells, limit {CREDIT_STEP_LIMIT}")

    # Raise the limit by one, live from a chosen slot
    live = env.slot + APPLY_LEAD_SLOTS
    raised = CREDIT_STEP_LIMIT + 1 | CREDIT_STEP_LIMIT << env.regs["CREDIT_LIMIT_CLASS1_SHIFT"]
    await env.apb.write_reg("CREDIT_LIMIT", raised, port=FREED_OUTPUT)
    await apply_live_from(env, monitor, live, {})
    await env.wait_slot(live + CREDIT_STEP_AFTER_SLOTS)
    granted = [
        grant.tx_slot
        for card in env.cards
        for grant in card.grant_log
        if (grant.port, grant.cls) == (FREED_OUTPUT, 0) and grant.tx_slot >= live - CREDIT_STEP_SETTLE_SLOTS // 2
    ]
    env.log.info(f"slot {env.slot}: class-0 limit of output {FREED_OUTPUT} raised live from slot {live}, grants in tx slots {granted}")
    problems = []
    if granted != [live + 1]:
        problems.append(f"output {FREED_OUTPUT}: limit raised by one live from slot {live}, grants in tx slots {granted}, expected [{live + 1}]")
    egress.drain_rate = float("inf")
    await env.drain()
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems))


# VOQ limit between reports A and B


async def limit_between_reports(env, monitor, old_limit, new_limit, problems):
    """Report the same occupancy in A and B of one slot, with the new limit live from the slot boundary that
    falls between their events (cycle 4s + 4), and count the grants each VOQ gets before its next report."""
    card = env.cards[LIMIT_INPUT]
    slot = env.slot + APPLY_LEAD_SLOTS + 4
    voq_a = 2 * LIMIT_VOQ_A[0] + LIMIT_VOQ_A[1]
    voq_b = 2 * LIMIT_VOQ_B[0] + LIMIT_VOQ_B[1]
    build = card.build_cell

    # Queue the cells and name both VOQs in the chosen slot only
    def build_cell(cell_slot):
        if cell_slot == slot:
            card.add_cells(*LIMIT_VOQ_A, LIMIT_CELLS, slot)
            card.add_cells(*LIMIT_VOQ_B, LIMIT_CELLS, slot)
            card.report_override[slot] = (
                crc.Report(1, *LIMIT_VOQ_A, LIMIT_CELLS, card.grant_count[voq_a]),
                crc.Report(1, *LIMIT_VOQ_B, LIMIT_CELLS, card.grant_count[voq_b]),
            )
            for quiet in range(slot + 1, slot + 1 + LIMIT_QUIET_SLOTS):
                card.report_override[quiet] = (crc.Report(), crc.Report())
        return build(cell_slot)

    card.build_cell = build_cell
    before = (await env.read_counters(ports=[LIMIT_INPUT], names=("PROTOCOL_ERRORS",)))[LIMIT_INPUT]["PROTOCOL_ERRORS"]
    first_grant = len(card.grant_log)
    await apply_live_from(env, monitor, slot + 1, {"VOQ_LIMIT": new_limit})

    # Restore the high limit before the card reports again
    await env.wait_slot(slot + LIMIT_RESTORE_SLOTS)
    card.build_cell = build
    if new_limit != LIMIT_HIGH:
        await env.configure(registers={"VOQ_LIMIT": LIMIT_HIGH})
    await env.wait_slot(slot + LIMIT_QUIET_SLOTS + 2)
    after = (await env.read_counters(ports=[LIMIT_INPUT], names=("PROTOCOL_ERRORS",)))[LIMIT_INPUT]["PROTOCOL_ERRORS"]

    # Compare grants and protocol errors with A on the old limit and B on the new one
    grants = card.grant_log[first_grant:]
    quiet_end = slot + LIMIT_QUIET_SLOTS
    counted = {
        voq: sum(1 for grant in grants if (grant.port, grant.cls) == voq and grant.tx_slot <= quiet_end)
        for voq in (LIMIT_VOQ_A, LIMIT_VOQ_B)
    }
    expected = {LIMIT_VOQ_A: min(LIMIT_CELLS, old_limit), LIMIT_VOQ_B: min(LIMIT_CELLS, new_limit)}
    errors = int(LIMIT_CELLS > old_limit) + int(LIMIT_CELLS > new_limit)
    where = f"slot {slot}: VOQ_LIMIT {old_limit} to {new_limit} between report A and report B"
    env.log.info(f"{where}: grants {counted}, expected {expected}; PROTOCOL_ERRORS +{after - before}, expected +{errors}")
    if counted != expected:
        problems.append(f"{where}: grants per VOQ {counted}, expected {expected}")
    if after - before != errors:
        problems.append(f"{where}: PROTOCOL_ERRORS rose by {after - before}, expected {errors}")


@cocotb.test()
async def voq_limit_between_reports(dut):
    """Input 1 puts 6 cells in each of VOQs (3, 0) and (4, 0) and reports both in one slot, A and B, with no
    other report for 28 slots. The VOQ limit changes from 4095 to 2 with the new value live from the slot
    boundary between the two reports' events, so A is used at 6 and B clamped to 2: exactly 6 and 2 grants and one protocol error. Then
    from 2 to 4095: A clamped to 2 and B used at 6. Every cell is delivered once and no grant is answered
    idle."""
    env = await start_env(dut, 2000)
    problems = []
    monitor = ApplyMonitor(env)
    card = env.cards[LIMIT_INPUT]
    await env.bring_up()
    await limit_between_reports(env, monitor, LIMIT_HIGH, LIMIT_LOW, problems)
    await env.drain()
    await env.configure(registers={"VOQ_LIMIT": LIMIT_LOW})
    await limit_between_reports(env, monitor, LIMIT_LOW, LIMIT_HIGH, problems)
    await env.drain()
    await env.check_accounting()
    if card.stats.sent_idle_granted:
        problems.append(f"port {LIMIT_INPUT}: {card.stats.sent_idle_granted} grants answered idle")
    if problems:
        env.fail("; ".join(problems))


# Freed count moving back


def send_freed_back(card, slots, back):
    """Make `card` send, in the uplink cells of `slots` only, a class-0 freed count `back` below its own, and
    return {slot: (its own counts, the counts sent)}, filled as the cells are built."""
    honest_freed = card.freed
    build = card.build_cell
    sent = {}

    def build_cell(cell_slot):
        if cell_slot not in slots:
            return build(cell_slot)
        honest = honest_freed()
        lowered = ((honest[0] - back) & crc.COUNT_MASK, honest[1])
        sent[cell_slot] = (honest, lowered)
        card.freed = lambda: lowered
        try:
            return build(cell_slot)
        finally:
            card.freed = honest_freed

    card.build_cell = build_cell
    return sent


def credit_violations(env, freed_by_slot, limit):
    """Tx slots with a grant to the freed output's class 0 at which the credit formula left none under every
    reading of when commit sees the freed count. The freed count taken in slot k is the one in the
    downlink header of tx slot k + 1, and a grant of tx slot t is decided in slot t - 1 from the grants
    of tx slots up to t - 1 and the freed count of slot t - 3, t - 2 or t - 1."""
    grants = {}
    for card in env.cards:
        for grant in card.grant_log:
            if (grant.port, grant.cls) == (FREED_OUTPUT, 0):
                grants[grant.tx_slot] = grants.get(grant.tx_slot, 0) + 1
    violations = []
    outstanding_max = 0
    for tx_slot in sorted(grants):
        granted_before = sum(count for slot, count in grants.items() if slot < tx_slot)
        readings = [freed_by_slot[slot] for slot in (tx_slot - 3, tx_slot - 2, tx_slot - 1) if slot in freed_by_slot]
        if not readings:
            continue
        outstanding = (granted_before - max(readings)) & crc.COUNT_MASK
        outstanding_max = max(outstanding_max, (granted_before - min(readings)) & crc.COUNT_MASK)
        if limit - outstanding <= 0:
            violations.append((tx_slot, outstanding))
    return violations, outstanding_max


async def check_moves_taken(env, slots, sent, freed_seen, problems):
    """Every lowered freed count was sent, shown in a downlink header of its port and not counted as a
    protocol error."""
    if sorted(sent) != slots:
        env.fail(f"slot {env.slot}: lowered freed counts sent in slots {sorted(sent)}, planned {slots}")
    for slot, (honest, lowered) in sent.items():
        env.log.info(f"slot {slot}: port {FREED_OUTPUT} sent freed {lowered}, its own {honest}")
        taken = [tx_slot for tx_slot, counts in freed_seen if slot <= tx_slot <= slot + 3 and counts == lowered]
        if not taken:
            near = [(tx_slot, counts) for tx_slot, counts in freed_seen if slot - 2 <= tx_slot <= slot + 4]
            problems.append(f"freed {lowered} sent in slot {slot} not shown in the downlink headers {near}")
    errors = await env.apb.read_reg("PROTOCOL_ERRORS", port=FREED_OUTPUT)
    if errors:
        problems.append(f"port {FREED_OUTPUT}: PROTOCOL_ERRORS {errors} for freed counts that moved back")


async def check_credit_and_cells(env, freed_seen, problems):
    """Drain, then check every grant to the freed output against the credit formula and every cell."""
    await env.drain()
    freed_by_slot = {tx_slot - 1: counts[0] for tx_slot, counts in freed_seen}
    violations, outstanding_max = credit_violations(env, freed_by_slot, FREED_LIMIT)
    env.log.info(
        f"slot {env.slot}: largest outstanding count {outstanding_max}, limit {FREED_LIMIT}, "
        f"grants without credit {violations[:6]}"
    )
    if violations:
        problems.append(f"output {FREED_OUTPUT}: grants issued with no credit by the formula at (tx slot, outstanding) {violations[:6]}")
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems))


def grants_to(env, voq, first_tx_slot=0):
    return sum(1 for card in env.cards for grant in card.grant_log if (grant.port, grant.cls) == voq and grant.tx_slot >= first_tx_slot)


@cocotb.test()
async def freed_count_moves_back_held(dut):
    """Inputs 1 and 3 hold backlogs for output 2, whose class-0 credit limit is 8. After 40 slots of
    traffic its card starts to hold every cell, so the card ends up holding exactly 8 and output 2 has no
    credit left. The card's uplink header then carries, once, a class-0 freed count 6 below its own. The
    count is taken without a protocol error, output 2 gets no grant while the card holds its cells, and
    once the card frees them the grants resume within the credit formula and every cell is delivered
    once."""
    env = await start_env(dut, 3000)
    problems = []
    egress = env.cards[FREED_OUTPUT]
    freed_seen = record_freed(egress)
    await env.bring_up()
    await env.configure(credit_limits={FREED_OUTPUT: (FREED_LIMIT, FREED_LIMIT)})
    for port in FREED_INPUTS:
        env.cards[port].add_cells(FREED_OUTPUT, 0, FREED_HELD_BACKLOG, env.slot)
    await env.wait_slots(FREED_STEADY_SLOTS // 2)
    egress.drain_rate = 0.0
    await env.wait_slots(FREED_STEADY_SLOTS // 2)
    env.log.info(f"slot {env.slot}: port {FREED_OUTPUT} holds {egress.held[0]} class-0 cells, its freed counts {egress.freed()}")
    if egress.held[0] != FREED_LIMIT:
        problems.append(f"port {FREED_OUTPUT} holds {egress.held[0]} class-0 cells with its egress held, limit {FREED_LIMIT}")

    # Move the freed count back while no credit is left
    slot = env.slot + 4
    sent = send_freed_back(egress, [slot], FREED_BACK)
    await env.wait_slot(slot + FREED_AFTER_SLOTS)
    await check_moves_taken(env, [slot], sent, freed_seen, problems)
    late = grants_to(env, (FREED_OUTPUT, 0), slot - 2)
    if late:
        problems.append(f"output {FREED_OUTPUT}: {late} grants from tx slot {slot - 2} on with its card holding every cell")

    # Free the held cells, drain, then check credit and every cell
    egress.drain_rate = float("inf")
    await check_credit_and_cells(env, freed_seen, problems)


@cocotb.test()
async def freed_count_moves_back(dut):
    """Inputs 1 and 3 hold backlogs for output 2, whose class-0 credit limit is 8 and whose card drains one
    cell every two slots, so credit limits the grants. In 12 slots 13 apart the card's uplink header
    carries a class-0 freed count 6 below its own, lower than the last one the fabric took. Each count is
    taken (a downlink header of port 2 shows it) without a protocol error, no grant is issued while the
    credit formula leaves none, and every cell is delivered once."""
    env = await start_env(dut, 3000)
    problems = []
    egress = env.cards[FREED_OUTPUT]
    freed_seen = record_freed(egress)
    await env.bring_up()
    await env.configure(credit_limits={FREED_OUTPUT: (FREED_LIMIT, FREED_LIMIT)})
    egress.drain_rate = FREED_DRAIN_RATE
    for port in FREED_INPUTS:
        env.cards[port].add_cells(FREED_OUTPUT, 0, FREED_BACKLOG, env.slot)
    await env.wait_slots(FREED_STEADY_SLOTS)

    # Move the freed count back at several offsets from the grants
    slots = [env.slot + 4 + index * FREED_SPACING_SLOTS for index in range(FREED_MOVES)]
    sent = send_freed_back(egress, slots, FREED_BACK)
    env.log.info(f"slot {env.slot}: port {FREED_OUTPUT} sends class-0 freed counts {FREED_BACK} low in slots {slots}")
    await env.wait_slot(slots[-1] + FREED_AFTER_SLOTS)
    await check_moves_taken(env, slots, sent, freed_seen, problems)

    # Drain, then check credit and every cell
    egress.drain_rate = float("inf")
    await check_credit_and_cells(env, freed_seen, problems)


# Age threshold between reports A and B


@cocotb.test()
async def age_threshold_between_reports(dut):
    """Input 1 holds 80 high-class cells for each of outputs 3 and 4 and 3 low-class cells in each of VOQs
    (3, 1) and (4, 1), with AGE_THRESHOLD 4095, so commit keeps granting the high class and the low-class
    VOQs age unboosted. 40 slots later the card reports (3, 1) in report A and (4, 1) in report B of one slot
    s and nothing else for 28 slots, and AGE_THRESHOLD 10 is live from the boundary between the two events
    (cycle 4s + 4). A is judged against 4095 and stays unboosted, B against 10 and is boosted, so commit,
    which takes a boosted class first, grants (4, 1) in the quiet slots and (3, 1) never. Commit sees the
    boost until its own grant's event is live, so (4, 1) can be granted in up to three slots in a row."""
    env = await start_env(dut, 2000)
    monitor = ApplyMonitor(env)
    card = env.cards[AGE_INPUT]
    await env.bring_up(registers={"AGE_THRESHOLD": AGE_OLD_THRESHOLD})
    for output in AGE_OUTPUTS:
        card.add_cells(output, 0, AGE_HIGH_CELLS, env.slot)
        card.add_cells(output, 1, AGE_LOW_CELLS, env.slot)
    slot = env.slot + AGE_LOW_WAIT_SLOTS
    voqs = [2 * output + 1 for output in AGE_OUTPUTS]

    # Name the two low-class VOQs in the chosen slot only
    build = card.build_cell

    def build_cell(cell_slot):
        if cell_slot == slot:
            card.report_override[slot] = tuple(
                crc.Report(1, output, 1, AGE_LOW_CELLS, card.grant_count[voq]) for output, voq in zip(AGE_OUTPUTS, voqs)
            )
            for quiet in range(slot + 1, slot + 1 + LIMIT_QUIET_SLOTS):
                card.report_override[quiet] = (crc.Report(), crc.Report())
        return build(cell_slot)

    card.build_cell = build_cell
    first_grant = len(card.grant_log)
    await apply_live_from(env, monitor, slot + 1, {"AGE_THRESHOLD": AGE_NEW_THRESHOLD})
    await env.wait_slot(slot + LIMIT_QUIET_SLOTS + 2)
    card.build_cell = build

    # Count the low-class grants of the quiet slots
    grants = [grant for grant in card.grant_log[first_grant:] if slot < grant.tx_slot <= slot + LIMIT_QUIET_SLOTS]
    low_slots = {output: [grant.tx_slot for grant in grants if (grant.port, grant.cls) == (output, 1)] for output in AGE_OUTPUTS}
    low = {output: len(slots) for output, slots in low_slots.items()}
    high = {output: sum(1 for grant in grants if (grant.port, grant.cls) == (output, 0)) for output in AGE_OUTPUTS}
    early = [grant.tx_slot for grant in card.grant_log[:first_grant] if grant.cls == 1]
    expected = {AGE_OUTPUTS[0]: "0", AGE_OUTPUTS[1]: f"1 to {AGE_LOW_CELLS}"}
    env.log.info(f"slot {slot}: AGE_THRESHOLD {AGE_OLD_THRESHOLD} to {AGE_NEW_THRESHOLD} between report A and report B: low-class grants {low} in tx slots {low_slots}, expected {expected}; high-class grants {high}")
    problems = []
    if early:
        problems.append(f"low-class grants before the reports, tx slots {early[:4]}")
    if low[AGE_OUTPUTS[0]] or not low[AGE_OUTPUTS[1]]:
        problems.append(f"slot {slot}: AGE_THRESHOLD {AGE_OLD_THRESHOLD} to {AGE_NEW_THRESHOLD} between report A and report B: low-class grants per output {low}, expected {expected}")
    if min(len(card.voq[2 * output]) for output in AGE_OUTPUTS) == 0:
        problems.append("a high-class VOQ ran empty in the quiet slots, so the class choice did not show the boost")
    await env.configure(registers={"AGE_THRESHOLD": AGE_OLD_THRESHOLD})
    await env.drain()
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems))


TESTCASES = (
    "fate_precedence",
    "fence_priority",
    "applies_back_to_back",
    "credit_limit_at_boundary",
    "voq_limit_between_reports",
    "age_threshold_between_reports",
    "freed_count_moves_back_held",
    "freed_count_moves_back",
)
LONG_CASES = {(32, testcase) for testcase in TESTCASES}


@pytest.mark.parametrize(("nports", "testcase"), cases(TESTCASES, LONG_CASES))
def test_top_precedence(nports, testcase):
    run_top(__file__, nports, testcase)
