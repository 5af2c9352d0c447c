"""Top-level precedence and ordering tests."""

import os
from dataclasses import dataclass, field

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from model.commit_model import VIEW_SLOTS, delivery_slot_of, eligible_classes, read_cycle
from model.params import COMMIT_TX_SLOT_AHEAD, NCLASSES, SLOT_CYCLES
from tb import crc
from tb.apb import APPLY_LIVE_SLOTS, apply_live_cycle
from tb.env import Env, uniform_rates
from tb.pcs import FRAMING_GAP, HEADER_BIT, PAYLOAD_BIT, PCS_HEADER
from tb.top_run import cases, run_top
from test_top_protocol_errors import record_freed
from test_top_sched import SchedEnv, SchedMonitor, monitor_config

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
FREED_CLASS_CELLS = 12
FREED_CLASS_BACK = 3
FREED_CLASS_AHEAD = 6
FREED_CLASS_LEAD_SLOTS = 6
FREED_CLASS_AFTER_SLOTS = 8

# Credit limit at a slot boundary
CREDIT_STEP_LIMIT = 4
CREDIT_STEP_BACKLOG = 30
CREDIT_STEP_SETTLE_SLOTS = 60
CREDIT_STEP_AFTER_SLOTS = 20
CREDIT_LOWER_INPUT = 1
CREDIT_LOWER_HOLD_SLOTS = 6
CREDIT_LOWER_CLASS1 = 64
EXHAUST_LIMITS = (20, 21, 22, 23, 24, 25, 26, 27)
EXHAUST_CELLS = 80
EXHAUST_SETTLE_SLOTS = 40
EXHAUST_WINDOW_CYCLES = 16
WEIGHT_BITS = 13
REPORT_LATCH_INPUT = 1
REPORT_LATCH_ROUNDS = 16
REPORT_LATCH_CELLS = 5
REPORT_LATCH_LEAD_SLOTS = 6
REPORT_LATCH_WINDOW = 16
# Fraction mode with eps_shift 0, so epsilon is max(1, Q*)
REPORT_LATCH_EPSILON = 0x00010000
# Cycles from a weight matrix to the epsilon computed from its Q*, per build
EPSILON_Q_LAG = {8: 4, 32: 6}
GRANT_LATCH_ROUNDS = 16
GRANT_LATCH_CELLS = 16
GRANT_LATCH_SLOTS = 24
# A pair with this many cells is never discounted
PAIR_CELLS_MIN_KEPT = 3
MASK_PORT = 5
MASK_OUTPUT = 6
MASK_CELLS = 2000
MASK_ROUNDS = 8
MASK_DOWN_SLOTS = 12
MASK_UP_SLOTS = 8
MASK_WINDOW = 12
CONTEXTS = 4

# A port leaving and joining the scheduled set at a slot boundary
BOUNDARY_LATENCY = 3
BOUNDARY_PORTS = (1, 2, 5, 6)
BOUNDARY_LOAD = 0.9
BOUNDARY_LOAD_SLOTS = 1200
BOUNDARY_BACKLOG = 6
BOUNDARY_AFTER_SLOTS = 6
# Tx slots before a boundary whose edge checks are compared with the model, and the slots of commit inputs kept
BOUNDARY_REPLAY_SLOTS = 16
BOUNDARY_KEPT_SLOTS = 40
# Monitor checks whose models decide the edge check
BOUNDARY_MODEL_CHECKS = ("commit estimate", "credit")

# Freed count against the answers and grants of its slot
ORDER_LATENCY = 3
ORDER_INPUT = 1
ORDER_OUTPUT = 2
ORDER_BACKLOG = 400
ORDER_SETTLE_SLOTS = 40
ORDER_LEAD_SLOTS = 8
ORDER_AFTER_SLOTS = 12
# (freed count above the grants of tx slots up to s, grant of answer slot s written off)
ORDER_CASES = ((1, False), (0, False), (0, True), (-1, True), (1, False), (0, True))

# Window end against a WINDOW apply
WINDOW_APPLY_PORT = 2
# Degrade threshold 1, 2 or 64, clear threshold 0
WINDOW_APPLY_FIND = 1
WINDOW_APPLY_LOW = 2
WINDOW_APPLY_HIGH = 64
WINDOW_APPLY_ERRORS = 3
WINDOW_APPLY_ERROR_SPACING = 20
WINDOW_APPLY_LEAD_SLOTS = 10

# Interrupt status against a port state change
IRQ_PORT = 3
IRQ_STATE_CHANGE = 1 << 0
IRQ_DEGRADED = 1 << 1
IRQ_PROTOCOL_ERROR = 1 << 2

# Protocol error counting cycles
PROTOCOL_VOQ_LIMIT = 2
# (output, class) of the empty VOQ whose report is clamped
PROTOCOL_REPORT_VOQ = (0, 1)
PROTOCOL_LEAD_SLOTS = 6

# Latency change as every port goes DOWN
LATENCY_STEP = 4
LATENCY_LOAD = 0.95
LATENCY_LOAD_SLOTS = 900
LATENCY_WARMUP_SLOTS = 40
# Cycles before an APPLY's first access in which every port must already read DOWN for a latency change
LATENCY_DOWN_CYCLES = 3
LIGHT_LOAD = 0.3
LIGHT_SLOTS = 200


async def start_env(dut, watchdog_slots, env_class=Env, **kwargs):
    env = env_class(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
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
async def refused_apply_after_accepted(dut):
    """Port 6 under no traffic. An APPLY of its cleared admin enable has its first access in slot s, a new
    LOOP_LATENCY is written with every port up, and a second APPLY follows in slot s + 1, once in cycle
    4s + 6 after a first APPLY in 4s and once in the last cycle of the slot, 4s + 7, after one in 4s + 1.
    The second is refused with PSLVERR and has no effect, so the first still takes effect at cycle 4s + 8:
    port 6 is DOWN from tx slot s + 2 and stays DOWN, and the other ports stay UP."""
    env = await start_env(dut, 2000)
    problems = []
    port = ADMIN_ALONE_PORT
    everyone = all_ports(env)
    apply_addr = env.regs.addr("APPLY")
    go = env.regs["APPLY_GO_MASK"]
    await env.bring_up()
    for phase in (0, 1):
        history = env.cards[port].fence_history
        await env.apb.write_reg("ADMIN_ENABLE", everyone & ~(1 << port))
        slot = env.slot + APPLY_LEAD_SLOTS
        _, first_error = await transfer_at(env, 4 * slot + phase, apply_addr, True, go)
        await env.apb.write_reg("LOOP_LATENCY", env.latency + LATENCY_STEP, aligned=True)
        second = 4 * slot + phase + 6
        _, second_error = await transfer_at(env, second, apply_addr, True, go)
        await env.wait_slot(slot + RESYNC_LIMIT_SLOTS)
        seen = [(tx_slot, state) for tx_slot, state in history if tx_slot >= slot]
        others = [card.port for card in env.cards if card.port != port and card.fence_state != crc.FENCE_UP]
        what = f"APPLY in cycle {4 * slot + phase} and a latency APPLY in cycle {second}"
        env.log.info(f"{what}: pslverr {first_error} and {second_error}, port {port} {state_names(seen)}")
        if first_error or not second_error:
            problems.append(f"{what}: pslverr {first_error} and {second_error}, expected 0 and 1")
        if seen != [(slot + APPLY_LIVE_SLOTS, crc.FENCE_DOWN)] or others:
            problems.append(
                f"{what}: port {port} fence history {state_names(seen)}, other ports not UP {others}, expected "
                f"DOWN from tx slot {slot + APPLY_LIVE_SLOTS} only"
            )
        await env.apb.write_reg("LOOP_LATENCY", env.latency)
        await env.configure(admin_enable=everyone)
        await env.wait_slots(RESYNC_LIMIT_SLOTS)
    if problems:
        env.fail("; ".join(problems))


@cocotb.test()
async def credit_limit_at_boundary(dut):
    """Inputs 1 and 3 hold backlogs for output 2, whose card holds every cell it receives, with a class-0
    credit limit of 4: output 2 takes 4 cells and no more. The limit is then raised to 5, live from slot v.
    Commit reads the credit in the first cycle of slot v for the grants of tx slot v - 1 + COMMIT_TX_SLOT_AHEAD,
    so exactly one more grant to output 2 follows, in that tx slot."""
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
    first_read = live - 1 + COMMIT_TX_SLOT_AHEAD
    if granted != [first_read]:
        problems.append(f"output {FREED_OUTPUT}: limit raised by one live from slot {live}, grants in tx slots {granted}, expected [{first_read}]")
    egress.drain_rate = float("inf")
    await env.drain()
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems))


@cocotb.test()
async def credit_limit_lowered_at_boundary(dut):
    """Input 1 holds a backlog for output 2, granted in every slot, and card 2 stops freeing cells, so the
    outstanding count of output 2 class 0 rises by one a slot under a limit of 64. The limit is lowered,
    live from slot v, to the outstanding count after the grants of tx slots up to v. Commit reads the
    credit for the grants of tx slot v - 1 + COMMIT_TX_SLOT_AHEAD in the first cycle of slot v, so output 2
    is granted in every tx slot before that one, decided under the old limit, and in none after it while
    card 2 holds its cells."""
    env = await start_env(dut, 2000)
    monitor = ApplyMonitor(env)
    egress = env.cards[FREED_OUTPUT]
    output = FREED_OUTPUT
    await env.bring_up()
    env.cards[CREDIT_LOWER_INPUT].add_cells(output, 0, CREDIT_STEP_BACKLOG * 4, env.slot)
    await env.wait_slots(CREDIT_STEP_SETTLE_SLOTS // 2)

    # Hold the egress, then lower the limit to the outstanding count the grants of tx slot v will leave
    egress.drain_rate = 0.0
    await env.wait_slots(CREDIT_LOWER_HOLD_SLOTS)
    live = env.slot + APPLY_LEAD_SLOTS

    def granted_to(tx_slot):
        return sum(1 for o, c in env.grants_by_slot.get(tx_slot, {}).values() if (o, c) == (output, 0))

    known = max(env.grants_by_slot)
    freed = egress.freed()[0]
    predicted = sum(granted_to(t) for t in range(known + 1)) + live - known
    lowered = (predicted - freed) & crc.COUNT_MASK
    await env.apb.write_reg("CREDIT_LIMIT", lowered | CREDIT_LOWER_CLASS1 << env.regs["CREDIT_LIMIT_CLASS1_SHIFT"], port=output)
    await apply_live_from(env, monitor, live, {})
    await env.wait_slot(live + CREDIT_STEP_AFTER_SLOTS)

    # Check the grants around the boundary against the outstanding count they left
    granted = [t for t in range(live - CREDIT_LOWER_HOLD_SLOTS, live + CREDIT_STEP_AFTER_SLOTS) if granted_to(t)]
    outstanding = (sum(granted_to(t) for t in range(live + 1)) - freed) & crc.COUNT_MASK
    env.log.info(
        f"slot {env.slot}: class-0 limit of output {output} lowered to {lowered} live from slot {live}, outstanding "
        f"{outstanding} after tx slot {live}, freed {freed}, grants in tx slots {granted}"
    )
    problems = []
    if egress.freed()[0] != freed:
        problems.append(f"card {output} freed cells while held: {freed} then {egress.freed()[0]}")
    if outstanding != lowered:
        problems.append(f"the grants up to tx slot {live} left {outstanding} outstanding, the limit was set to {lowered}, so the case missed its boundary")
    expected = list(range(live - CREDIT_LOWER_HOLD_SLOTS, live - 1 + COMMIT_TX_SLOT_AHEAD))
    if granted != expected:
        problems.append(f"output {output}: limit lowered to the outstanding count live from slot {live}, grants in tx slots {granted}, expected {expected}")
    egress.drain_rate = float("inf")
    await env.configure(credit_limits={output: (64, 64)})
    await env.drain()
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems))


class LatchMonitor:
    """Cycle and snapshot weight of one pair at every auction context start, and the latched scheduled masks
    and epsilons in ``masks`` and ``epsilons``."""

    def __init__(self, env, pair):
        self.env = env
        self.pair = pair
        self.latches = []
        self.masks = []
        auction = env.dut.u_top.u_sched.u_auction
        self.start = auction.ctx_start_q
        self.snapshot = auction.ctx_snapshot_q
        self.scheduled = auction.ctx_scheduled_q
        self.epsilon = auction.ctx_epsilon_q
        self.epsilons = []
        self._task = cocotb.start_soon(self._watch())

    async def _watch(self):
        n = self.env.nports
        i, o = self.pair
        width = WEIGHT_BITS
        while True:
            await FallingEdge(self.env.dut.clk)
            await ReadOnly()
            start = int(self.start.value)
            if not start or self.env.cycle is None:
                continue
            snapshots = int(self.snapshot.value)
            masks = int(self.scheduled.value)
            epsilons = int(self.epsilon.value)
            for context in range(CONTEXTS):
                if start >> context & 1:
                    weight = snapshots >> (width * ((context * n + i) * n + o)) & ((1 << width) - 1)
                    self.latches.append((self.env.cycle - 1, context, weight))
                    self.masks.append((self.env.cycle - 1, context, masks >> (n * context) & ((1 << n) - 1)))
                    self.epsilons.append((self.env.cycle - 1, context, epsilons >> (width * context) & ((1 << width) - 1)))


@cocotb.test()
async def credit_exhausted_against_latch(dut):
    """Input 1 holds a backlog for output 2 class 0, and card 2 holds every cell it receives, so each grant
    raises the outstanding count by one. With a class-0 limit of K, the grant that commit issues in slot s
    and that takes the outstanding count to K is counted at the end of cycle 4s + 3, so output 2 has no
    class-0 credit from cycle 4s + 4. The weight matrix of cycle x uses the credit of cycle x - 1, so pair
    (1, 2) weighs nonzero in every snapshot latched up to cycle 4s + 4 and zero from 4s + 5 on. Eight rounds
    with K from 20 to 27 move s through the frame, so each context latches at every offset around it."""
    env = await start_env(dut, 4000)
    monitor = LatchMonitor(env, (CREDIT_LOWER_INPUT, FREED_OUTPUT))
    egress = env.cards[FREED_OUTPUT]
    output = FREED_OUTPUT
    problems = []
    offsets = {}
    await env.bring_up()
    for limit in EXHAUST_LIMITS:
        # Hold the egress under the round's limit and wait for the last grant the credit allows
        env.cards[CREDIT_LOWER_INPUT].add_cells(output, 0, EXHAUST_CELLS, env.slot)
        egress.drain_rate = float("inf")
        await env.configure(credit_limits={output: (limit, 64)})
        await env.wait_slots(EXHAUST_SETTLE_SLOTS)
        egress.drain_rate = 0.0
        held = env.slot
        await env.wait_slots(EXHAUST_SETTLE_SLOTS)
        granted = sorted(t for t, grants in env.grants_by_slot.items() if t > held and (output, 0) in grants.values())
        if not granted or egress.held[0] != limit:
            problems.append(f"limit {limit}: card {output} holds {egress.held[0]} cells, grants in tx slots {granted}")
            continue
        last = granted[-1] - 1
        exhausted = 4 * last + 4

        # Compare every latch around the slot with the credit of the cycle before it
        for latch, context, weight in monitor.latches:
            if not exhausted - EXHAUST_WINDOW_CYCLES <= latch <= exhausted + EXHAUST_WINDOW_CYCLES:
                continue
            expected_zero = latch - 1 >= exhausted
            offsets[latch - exhausted] = offsets.get(latch - exhausted, 0) + 1
            if bool(weight) == expected_zero:
                problems.append(
                    f"limit {limit}: last grant issued in slot {last}, no credit from cycle {exhausted}: context "
                    f"{context} latched pair ({CREDIT_LOWER_INPUT}, {output}) at {weight} in cycle {latch}, expected "
                    f"{'zero' if expected_zero else 'nonzero'}"
                )
        env.log.info(f"limit {limit}: last grant issued in slot {last}, output {output} without credit from cycle {exhausted}")
    env.log.info(f"latches checked per offset from the first cycle without credit: {dict(sorted(offsets.items()))}")
    missing = [offset for offset in (0, 1) if offset not in offsets]
    if missing:
        problems.append(f"no latch at offsets {missing} from the first cycle without credit")
    egress.drain_rate = float("inf")
    await env.configure(credit_limits={output: (64, 64)})
    await env.drain()
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems[:8]))


@cocotb.test()
async def report_against_latch(dut):
    """Input 1 gets 5 cells for an empty VOQ and names it, for the first time, in report A or report B of a
    chosen slot s, its reports before that slot being withheld. Report A is applied in cycle 4s + 3 and
    report B in 4s + 4, each is live three cycles later and in the weight matrix one cycle after that, so
    the pair weighs zero in every snapshot latched up to cycle 4s + 6 (A) or 4s + 7 (B) and nonzero from
    the next cycle until commit's first grant of the VOQ can reach the weights. With eps_shift 0 and no
    other cells, epsilon is max(1, Q*) with Q* of the weight matrix four cycles earlier (six on the 32-port
    build), so every latched epsilon is 1 before that and 10 (5 cells << hi_shift 1) after.
    Sixteen rounds, eight with each report, move s through the frame, so each context latches at every offset
    around it."""
    env = await start_env(dut, 4000)
    card = env.cards[REPORT_LATCH_INPUT]
    problems = []
    offsets = {}
    epsilon_offsets = {}
    await env.bring_up(registers={"EPSILON": REPORT_LATCH_EPSILON})
    for index in range(REPORT_LATCH_ROUNDS):
        output = 1 + index % (env.nports - 1)
        field = index // (REPORT_LATCH_ROUNDS // 2)
        voq = 2 * output
        monitor = LatchMonitor(env, (REPORT_LATCH_INPUT, output))

        # Add the cells with the card's reports withheld, then name the VOQ in one field of slot s
        slot = env.slot + REPORT_LATCH_LEAD_SLOTS + index % 4
        for quiet in range(env.slot + 1, slot):
            card.report_override[quiet] = (crc.Report(), crc.Report())
        card.add_cells(output, 0, REPORT_LATCH_CELLS, env.slot + 1)
        report = crc.Report(1, output, 0, REPORT_LATCH_CELLS, card.grant_count[voq])
        card.report_override[slot] = (report, crc.Report()) if field == 0 else (crc.Report(), report)
        await env.wait_slot(slot + 4)
        monitor._task.cancel()

        # Compare every latch around the report with the cycle its weight is due
        due = 4 * slot + 7 + field
        for latch, context, weight in monitor.latches:
            if not due - REPORT_LATCH_WINDOW <= latch <= due + REPORT_LATCH_WINDOW // 2:
                continue
            offsets[(field, latch - due)] = offsets.get((field, latch - due), 0) + 1
            if bool(weight) != (latch >= due):
                problems.append(
                    f"report {'AB'[field]} of VOQ ({REPORT_LATCH_INPUT}, {output}) in slot {slot}: context {context} "
                    f"latched {weight} in cycle {latch}, weight due in cycle {due}"
                )
        # Compare every latched epsilon with Q* of the weight matrix it was computed from
        epsilon_due = due + EPSILON_Q_LAG[env.nports]
        for latch, context, epsilon in monitor.epsilons:
            if not epsilon_due - REPORT_LATCH_WINDOW <= latch <= epsilon_due + REPORT_LATCH_WINDOW // 2:
                continue
            expected = REPORT_LATCH_CELLS << 1 if latch >= epsilon_due else 1
            epsilon_offsets[latch - epsilon_due] = epsilon_offsets.get(latch - epsilon_due, 0) + 1
            if epsilon != expected:
                problems.append(
                    f"report {'AB'[field]} in slot {slot}, weight in the matrix from cycle {due}: context {context} "
                    f"latched epsilon {epsilon} in cycle {latch}, expected {expected}"
                )
        env.log.info(f"report {'AB'[field]} of VOQ ({REPORT_LATCH_INPUT}, {output}) in slot {slot}, weight due in cycle {due}")
        await env.drain()
    env.log.info(f"latches checked per (report, offset from the due cycle): {dict(sorted(offsets.items()))}")
    env.log.info(f"epsilons checked per offset from the cycle Q* moves: {dict(sorted(epsilon_offsets.items()))}")
    missing = [(field, offset) for field in (0, 1) for offset in (-1, 0) if (field, offset) not in offsets]
    missing += [("epsilon", offset) for offset in (-1, 0) if offset not in epsilon_offsets]
    if missing:
        problems.append(f"no latch at (report, offset) {missing}")
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems[:8]))


def answer_first_grant_idle(card, output):
    """Make `card` answer its next grant of VOQ (output, class 0) with an idle cell, so the fabric writes it
    off. Returns the list that receives that grant's answer slot."""
    build = card.build_cell
    idled = []

    def build_cell(slot):
        grant = card.grants.get(slot)
        if idled or grant is None or (grant.port, grant.cls) != (output, 0):
            return build(slot)
        idled.append(slot)
        card.answering = False
        try:
            return build(slot)
        finally:
            card.answering = True
            card.build_cell = build

    card.build_cell = build_cell
    return idled


@cocotb.test()
async def grant_against_latch(dut):
    """Input 1 gets 16 cells for an empty VOQ, named in report A of slot s, and commit then grants the VOQ
    in consecutive slots. The grant that commit issues in slot g (tx slot g + 1) is in the weight matrix
    from cycle 4g + 9, and in half of the rounds the card answers the first grant idle, so its write-off at
    answer slot a, applied in cycle 4a + 2, raises the estimate again in the weight matrix from cycle
    4a + 6. While the VOQ holds at least three cells in the tracker's view (never discounted), every
    snapshot latched in cycle y weighs the pair at (16 - n + w) << 1, n being the grants in the weights by
    cycle y and w the write-offs. Round r places s at r mod 4 of the 16-cycle frame. At zero load the first
    grant is a fill grant of tx slot s + 1 + COMMIT_TX_SLOT_AHEAD, so its answer slot is that plus L and
    each four rounds with an
    idle answer put the write-off's arrival at all four slots of the frame. The contexts latch in frame
    cycles 15, 4, 9 and 14, so the arrival in 4a + 6 then meets a latch in the cycle before it and in its
    own cycle."""
    env = await start_env(dut, 4000)
    card = env.cards[REPORT_LATCH_INPUT]
    problems = []
    offsets = {}
    await env.bring_up()
    for index in range(GRANT_LATCH_ROUNDS):
        output = 1 + index % (env.nports - 1)
        voq = 2 * output
        monitor = LatchMonitor(env, (REPORT_LATCH_INPUT, output))

        # Place the report at frame slot index mod 4, whatever slot the drain of the last round ended in
        slot = env.slot + REPORT_LATCH_LEAD_SLOTS
        slot += (index - slot) % 4
        for quiet in range(env.slot + 1, slot):
            card.report_override[quiet] = (crc.Report(), crc.Report())
        card.add_cells(output, 0, GRANT_LATCH_CELLS, env.slot + 1)
        card.report_override[slot] = (crc.Report(1, output, 0, GRANT_LATCH_CELLS, card.grant_count[voq]), crc.Report())
        idled = answer_first_grant_idle(card, output) if index // 4 % 2 else []
        await env.wait_slot(slot + GRANT_LATCH_SLOTS)
        monitor._task.cancel()

        # Date each grant's and write-off's arrival in the weights and compare the latches while three cells remain
        issued = sorted(t - 1 for t, grants in env.grants_by_slot.items() if t > slot and grants.get(REPORT_LATCH_INPUT) == (output, 0))
        arrivals = [(4 * g + 9, -1) for g in issued] + [(4 * answer + 6, 1) for answer in idled]
        first = 4 * slot + 7 + REPORT_LATCH_WINDOW // 4
        for latch, context, weight in monitor.latches:
            cells = GRANT_LATCH_CELLS + sum(step for arrival, step in arrivals if arrival <= latch)
            if latch < first or cells < PAIR_CELLS_MIN_KEPT or latch > 4 * (slot + GRANT_LATCH_SLOTS) - REPORT_LATCH_WINDOW:
                continue
            for arrival, step in arrivals:
                if abs(latch - arrival) <= 1:
                    offsets[(step, latch - arrival)] = offsets.get((step, latch - arrival), 0) + 1
            if weight != cells << 1:
                problems.append(
                    f"VOQ ({REPORT_LATCH_INPUT}, {output}) granted in slots {issued[:4]}, answered idle in slots "
                    f"{idled}: context {context} latched {weight} in cycle {latch}, expected {cells << 1}"
                )
        env.log.info(f"VOQ ({REPORT_LATCH_INPUT}, {output}) reported in slot {slot}, grants issued in slots {issued}, answered idle in {idled}")
        await env.drain()
    env.log.info(f"latches within a cycle of an arrival in the weights, per (step, offset): {dict(sorted(offsets.items()))}")
    missing = [(step, offset) for step in (-1, 1) for offset in (-1, 0) if (step, offset) not in offsets]
    if missing:
        problems.append(f"no latch at (step, offset) {missing} from an arrival in the weights")
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems[:8]))


@cocotb.test()
async def scheduled_mask_against_latch(dut):
    """Port 5 holds cells for output 6 and is taken DOWN and readmitted eight times with no other traffic.
    A port that enters UP at the start of slot u is shown UP from cycle 4u + 1. A context latches the
    scheduled mask of the cycle before its start, so its mask has port 5 exactly when it latches in cycle
    4u + 1 or later, and the weight matrix of cycle x uses the scheduled mask of cycle x - 1, so pair (5, 6)
    weighs nonzero exactly from a latch in cycle 4u + 2. The same holds in reverse when the port leaves at
    the start of slot d: out of the mask from a latch in 4d + 1, and weighing zero from 4d + 2. The cells
    in flight when the port leaves are dropped and counted as fenced."""
    env = await start_env(dut, 6000)
    apply_monitor = ApplyMonitor(env)
    port = MASK_PORT
    card = env.cards[port]
    monitor = LatchMonitor(env, (port, MASK_OUTPUT))
    problems = []
    offsets = {}
    everyone = all_ports(env)
    await env.bring_up()
    card.add_cells(MASK_OUTPUT, 0, MASK_CELLS, env.slot)
    await env.wait_slots(LATENCY_WARMUP_SLOTS)
    for index in range(MASK_ROUNDS):
        # Leave at a chosen boundary, then come back at the boundary the fence picks
        await env.apb.write_reg("ADMIN_ENABLE", everyone & ~(1 << port))
        down = env.slot + APPLY_LEAD_SLOTS + index % 4
        await apply_live_from(env, apply_monitor, down, {})
        await env.wait_slots(MASK_DOWN_SLOTS)
        readmit = env.slot
        await env.configure(admin_enable=everyone)
        while first_state_after(card.fence_history, crc.FENCE_UP, readmit) is None:
            await env.wait_slots(1)
        up = first_state_after(card.fence_history, crc.FENCE_UP, readmit)
        await env.wait_slots(MASK_UP_SLOTS)

        # Compare every latch around both boundaries
        for boundary, joining in ((down, False), (up, True)):
            edge = 4 * boundary + 1
            for (latch, context, weight), (_, _, mask) in zip(monitor.latches, monitor.masks):
                if not edge - MASK_WINDOW <= latch <= edge + MASK_WINDOW:
                    continue
                after = latch >= edge
                in_mask = bool(mask >> port & 1)
                weighed = bool(weight)
                offsets[latch - edge] = offsets.get(latch - edge, 0) + 1
                if in_mask != (after == joining) or weighed != ((latch >= edge + 1) == joining):
                    problems.append(
                        f"port {port} {'UP' if joining else 'DOWN'} from cycle {edge}: context {context} latched in "
                        f"cycle {latch} mask {mask:#x} and pair weight {weight}"
                    )
        env.log.info(f"round {index}: port {port} DOWN from slot {down}, UP from slot {up}")
    env.log.info(f"latches checked per offset from the first cycle of the new state: {dict(sorted(offsets.items()))}")
    missing = [offset for offset in (-1, 0, 1) if offset not in offsets]
    if missing:
        problems.append(f"no latch at offsets {missing}")
    await env.drain()
    await env.check_accounting(allow_fabric_drops=True)
    if problems:
        env.fail("; ".join(problems[:8]))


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
    downlink header of tx slot k + 1, and a grant of tx slot t is decided in slot d = t + 1 -
    COMMIT_TX_SLOT_AHEAD from the grants of tx slots up to t - 1 and the freed count of slot d - 2, d - 1
    or d."""
    grants = {}
    for card in env.cards:
        for grant in card.grant_log:
            if (grant.port, grant.cls) == (FREED_OUTPUT, 0):
                grants[grant.tx_slot] = grants.get(grant.tx_slot, 0) + 1
    violations = []
    outstanding_max = 0
    for tx_slot in sorted(grants):
        granted_before = sum(count for slot, count in grants.items() if slot < tx_slot)
        decided = tx_slot + 1 - COMMIT_TX_SLOT_AHEAD
        readings = [freed_by_slot[slot] for slot in (decided - 2, decided - 1, decided) if slot in freed_by_slot]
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


async def wait_first_reports(env, card, voqs):
    """Wait until the card has reported every VOQ of `voqs` in an uplink cell built after this call and
    return the slots of those reports."""
    start = env.slot + 2
    while any(card.last_reported[voq] is None or card.last_reported[voq] < start for voq in voqs):
        await env.wait_slots(1)
    reported = [card.last_reported[voq] for voq in voqs]
    env.log.info(f"slot {env.slot}: VOQs {voqs} of input {card.port} first reported from slot {start} in slots {reported}")
    return reported


@cocotb.test()
async def age_threshold_between_reports(dut):
    """Input 1 holds 80 high-class cells for each of outputs 3 and 4, and once both are reported 3 low-class
    cells in each of VOQs (3, 1) and (4, 1), with AGE_THRESHOLD 4095, so commit keeps granting the high
    class and the low-class VOQs age unboosted. 40 slots after the first reports of the low-class VOQs,
    which set their age stamps, the card reports (3, 1) in report A and (4, 1) in report B of one slot
    s and nothing else for 28 slots, and AGE_THRESHOLD 10 is live from the boundary between the two events
    (cycle 4s + 4). A is judged against 4095 and stays unboosted, B against 10 and is boosted, so commit,
    which takes a boosted class first, grants (4, 1) in the quiet slots and (3, 1) never. Commit sees the
    boost until its own grant's event is live, so (4, 1) can be granted in consecutive slots."""
    env = await start_env(dut, 2000)
    monitor = ApplyMonitor(env)
    card = env.cards[AGE_INPUT]
    await env.bring_up(registers={"AGE_THRESHOLD": AGE_OLD_THRESHOLD})
    # Add the low-class cells only once the high-class VOQs have been reported, because on the 32-port
    # build report A reaches a VOQ once every 32 slots and commit grants a lone low-class estimate
    for output in AGE_OUTPUTS:
        card.add_cells(output, 0, AGE_HIGH_CELLS, env.slot)
    await wait_first_reports(env, card, [2 * output for output in AGE_OUTPUTS])
    first_grant = len(card.grant_log)
    for output in AGE_OUTPUTS:
        card.add_cells(output, 1, AGE_LOW_CELLS, env.slot)
    voqs = [2 * output + 1 for output in AGE_OUTPUTS]

    # Count the wait from the reports that set the low-class age stamps
    slot = max(await wait_first_reports(env, card, voqs)) + AGE_LOW_WAIT_SLOTS
    env.log.info(f"slot {env.slot}: reports A and B of the low-class VOQs in slot {slot}")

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
    await apply_live_from(env, monitor, slot + 1, {"AGE_THRESHOLD": AGE_NEW_THRESHOLD})
    await env.wait_slot(slot + LIMIT_QUIET_SLOTS + 2)
    card.build_cell = build

    # Count the low-class grants of the quiet slots
    grants = [grant for grant in card.grant_log[first_grant:] if slot < grant.tx_slot <= slot + LIMIT_QUIET_SLOTS]
    low_slots = {output: [grant.tx_slot for grant in grants if (grant.port, grant.cls) == (output, 1)] for output in AGE_OUTPUTS}
    low = {output: len(slots) for output, slots in low_slots.items()}
    high = {output: sum(1 for grant in grants if (grant.port, grant.cls) == (output, 0)) for output in AGE_OUTPUTS}
    early = [grant.tx_slot for grant in card.grant_log if grant.cls == 1 and grant.tx_slot <= slot]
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


# A port leaving and joining the scheduled set at a slot boundary


def names_port(grants, port):
    """Inputs of a grant set {input: (output, class)} whose grant comes from or goes to `port`."""
    return sorted(i for i, (o, _) in grants.items() if i == port or o == port)


class CommitInputs:
    """The inputs of commit's edge check as the scheduler monitor replays them: per slot, the estimates
    after its reports and the credit of its first cycle."""

    def __init__(self, env, monitor):
        self.env = env
        self.monitor = monitor
        self.views = {}
        self.credit = {}
        env.slot_hooks.append(self._slot)

    def _slot(self, slot):
        # Runs after the monitor has replayed slot - 1 and counted the grants of tx slot `slot`
        view = self.monitor.commit_view.get(slot - 1)
        if view is not None:
            self.views[slot - 1] = view
        credit = self.monitor.credit
        self.credit[slot] = [[credit.available(o, c) for c in range(NCLASSES)] for o in range(self.env.nports)]
        for kept in (self.views, self.credit):
            for old in [key for key in kept if key < slot - BOUNDARY_KEPT_SLOTS]:
                del kept[old]

    def grants(self, tx_slot):
        record = self.env.trace_by_slot.get(tx_slot & 0xFFFF)
        return record.grants if record is not None else {}

    def edge_check(self, tx_slot, edges):
        """Decide the matching edges {input: output} of `tx_slot` by the commit model. Returns {input:
        (output, passed, estimate less the grants in flight per class, credit per class)}, or None when
        the replay does not reach the read cycle.

        The matching of slot m = tx_slot - 3 reads cycle 4m + 4. It sees the reports of slot tx_slot -
        VIEW_SLOTS less the grants of the tx slots after it up to tx_slot - 1, the credit after the grants
        of tx slots up to m + 1, with two cells needed where tx slot tx_slot - 1 took the class, and the
        scheduled set that the header of tx slot m shows."""
        n = self.env.nports
        slot = delivery_slot_of(tx_slot)
        view = self.views.get(tx_slot - VIEW_SLOTS)
        available = self.credit.get(read_cycle(slot) // SLOT_CYCLES)
        if view is None or available is None:
            return None

        # Take off the grants the view does not hold, the last of them the matching before
        in_flight = [self.grants(earlier) for earlier in range(tx_slot - VIEW_SLOTS + 1, tx_slot)]
        effective = [[list(view[i][o]) for o in range(n)] for i in range(n)]
        for grants in in_flight:
            for i, (o, c) in grants.items():
                effective[i][o][c] -= 1
        taken = set(in_flight[-1].values())
        credit = [[available[o][c] >= 1 + ((o, c) in taken) for c in range(NCLASSES)] for o in range(n)]
        scheduled = [SchedMonitor._scheduled(card, slot) for card in self.env.cards]
        return {
            i: (o, bool(eligible_classes(i, o, effective, credit, scheduled)), effective[i][o], available[o])
            for i, o in edges.items()
        }


def check_edge_replay(env, commit_inputs, where, tx_slots, problems):
    """In tx slots that the second mask leaves alone, an edge that the model passes is granted its output
    and one that it drops is not, because the fill offers no pair that the edge check refused. Returns
    the number of edges compared."""
    compared = 0
    for tx_slot in tx_slots:
        record = env.trace_by_slot.get(tx_slot & 0xFFFF)
        if record is None:
            continue
        decided = commit_inputs.edge_check(tx_slot, record.match)
        if decided is None:
            problems.append(f"{where}: the replay holds no estimates or credit for the edge check of tx slot {tx_slot}")
            continue
        for i, (o, passed, effective, credit) in sorted(decided.items()):
            granted = record.grants.get(i, (None, None))[0] == o
            compared += 1
            if granted != passed:
                problems.append(
                    f"{where}: tx slot {tx_slot} input {i}: edge to output {o} {'granted' if granted else 'not granted'}, "
                    f"the model {'passes' if passed else 'drops'} it (estimate less grants in flight {effective}, "
                    f"credit {credit}, grants {record.grants})"
                )
    return compared


async def port_leaves_at_boundary(env, monitor, commit_inputs, port, problems):
    """Take `port` out of the scheduled set at the start of slot u under load and check the grants, the
    trace and the fate of every answer around u. Returns the number of grants naming the port in tx slot
    u, the number of the port's answers fenced, the cells answered in slot u, the edges of tx slot u + 1
    that passed the edge check and were masked off, and the edges before u compared with the model."""
    latency = env.latency
    everyone = all_ports(env)
    before = await env.read_counters(names=("FENCED",))
    await env.apb.write_reg("ADMIN_ENABLE", everyone & ~(1 << port))
    down = env.slot + APPLY_LEAD_SLOTS
    await apply_live_from(env, monitor, down, {})
    await env.wait_slot(down + latency + BOUNDARY_AFTER_SLOTS)
    after = await env.read_counters(names=("FENCED",))
    where = f"port {port} DOWN from slot {down}"
    if first_state_after(env.cards[port].fence_history, crc.FENCE_DOWN, down - 1) != down:
        problems.append(f"{where}: fence history {state_names(env.cards[port].fence_history[-3:])}")

    # Compare the model's edge check with the grants of the tx slots up to u
    replayed = check_edge_replay(env, commit_inputs, where, range(down - BOUNDARY_REPLAY_SLOTS + 1, down + 1), problems)

    # Check that no grant names the port after tx slot u, and that no masked edge is filled again
    late = {slot: names_port(env.grants_by_slot.get(slot, {}), port) for slot in range(down + 1, down + latency + 2)}
    late = {slot: inputs for slot, inputs in late.items() if inputs}
    if late:
        problems.append(f"{where}: grants naming it in tx slots {late}, the last allowed in tx slot {down}")
    record = env.trace_by_slot.get((down + 1) & 0xFFFF)
    masked = 0
    if record is None:
        problems.append(f"{where}: no trace record for tx slot {down + 1}")
    else:
        edges = {i: o for i, o in record.match.items() if i == port or o == port}
        decided = commit_inputs.edge_check(down + 1, edges)
        if decided is None:
            problems.append(f"{where}: the replay holds no estimates or credit for the edge check of tx slot {down + 1}")
            decided = {}
        passed = {i: o for i, (o, ok, _, _) in decided.items() if ok}
        kept = {i: record.grants[i] for i in passed if i in record.grants}
        masked = len(passed) - len(kept)
        env.log.info(
            f"{where}: tx slot {down + 1} pre-fill edges naming it {edges}, model edge check "
            f"{{input: (output, passed, estimate less grants in flight, credit)}} {decided}, grants {record.grants}"
        )

        # Expect no grant for an input whose edge passed, since the second mask removes it with no second fill
        if kept:
            problems.append(
                f"{where}: tx slot {down + 1} granted inputs {kept}, whose pre-fill edges {passed} passed the edge "
                f"check, so the second mask leaves them idle"
            )

    # Count the grants whose answer slots fall after the boundary, which the fence reclaims
    reclaimed = {i: 0 for i in range(env.nports)}
    for slot in range(down - latency + 1, down + 1):
        for i in names_port(env.grants_by_slot.get(slot, {}), port):
            reclaimed[i] += 1
    fenced = {i: after[i]["FENCED"] - before[i]["FENCED"] for i in range(env.nports)}
    env.log.info(
        f"{where}: grants naming it in tx slots {down - latency} to {down}: "
        f"{[names_port(env.grants_by_slot.get(slot, {}), port) for slot in range(down - latency, down + 1)]}, "
        f"FENCED changes {fenced}"
    )
    if fenced != reclaimed:
        problems.append(
            f"{where}: FENCED changed by {fenced}, expected the grants of tx slots {down - latency + 1} to {down} "
            f"naming it, {reclaimed} (answer slot {down} uses the fence state before the boundary)"
        )

    # Check the cells answered in slot u and after it
    received = env.received_cells()
    for card in env.cards:
        for seq, cell in card.sent.items():
            if cell.grant_tx_slot is None or not (card.port == port or cell.dest == port):
                continue
            delivered = (card.port, seq) in received
            if cell.slot == down and not delivered:
                problems.append(f"{where}: cell {card.port} -> {cell.dest} answered in slot {down} was not forwarded")
            if down < cell.slot <= down + latency and delivered:
                problems.append(f"{where}: cell {card.port} -> {cell.dest} answered in slot {cell.slot} was forwarded")
    at_boundary = sum(
        1 for card in env.cards for cell in card.sent.values()
        if cell.slot == down and cell.grant_tx_slot is not None and (card.port == port or cell.dest == port)
    )
    return len(names_port(env.grants_by_slot.get(down, {}), port)), sum(reclaimed.values()), at_boundary, masked, replayed


async def port_joins_at_boundary(env, port, problems):
    """Enable `port` again and check that it is first granted COMMIT_TX_SLOT_AHEAD tx slots after the one whose
    header first shows it UP. Returns True when it was granted in exactly that tx slot."""
    readmit = env.slot
    await env.configure(admin_enable=all_ports(env))
    history = env.cards[port].fence_history
    while first_state_after(history, crc.FENCE_UP, readmit) is None:
        if env.slot > readmit + READMIT_SLOTS:
            env.fail(f"slot {env.slot}: port {port} not UP {READMIT_SLOTS} slots after its admin enable")
        await env.wait_slots(1)
    up = first_state_after(history, crc.FENCE_UP, readmit)
    await env.wait_slot(up + BOUNDARY_AFTER_SLOTS)
    granted = [slot for slot in range(readmit, up + BOUNDARY_AFTER_SLOTS) if names_port(env.grants_by_slot.get(slot, {}), port)]
    env.log.info(f"port {port} UP from tx slot {up}: granted in tx slots {granted[:4]}")
    first_allowed = up + COMMIT_TX_SLOT_AHEAD
    if granted and granted[0] < first_allowed:
        problems.append(f"port {port} UP from tx slot {up}: granted in tx slot {granted[0]}, before tx slot {first_allowed}")
    return bool(granted) and granted[0] == first_allowed


@cocotb.test()
async def scheduled_set_at_boundary(dut):
    """Uniform load 0.9 with L = 3, every port holding a backlog for every output. Ports 1, 2, 5 and 6 in turn
    leave the scheduled set at the start of a slot u by an admin clear. No grant names the port after tx
    slot u. The matching of tx slot u + 1 is checked while the port is still scheduled and masked after it
    has left, so an edge naming the port that passes the edge check is removed and its input gets no grant
    in tx slot u + 1. The commit model decides which edges pass, on the estimates and credit that the
    scheduler monitor replays, and over the 16 tx slots up to u it must agree with every grant. An edge that
    the edge check drops leaves its input to the fill. An answer in
    slot u takes the fence state of cycle 4u, before the transition, so a cell answered in slot u is
    forwarded, every cell answered in slots u + 1 to u + L is dropped, and FENCED of each input rises by
    exactly its grants of tx slots u - L + 1 to u that name the port. The port is then enabled again, and
    it is first granted COMMIT_TX_SLOT_AHEAD tx slots after the tx slot whose header first shows it UP."""
    env = await start_env(dut, 8000, env_class=SchedEnv, latency=BOUNDARY_LATENCY)
    env.monitor = SchedMonitor(env, **monitor_config(None))
    commit_inputs = CommitInputs(env, env.monitor)
    monitor = ApplyMonitor(env)
    problems = []
    await env.bring_up()
    for card in env.cards:
        for output in range(env.nports):
            card.add_cells(output, 0, BOUNDARY_BACKLOG, env.slot)
    first = env.slot + 1
    env.set_load(uniform_rates(env.nports, BOUNDARY_LOAD), first, first + BOUNDARY_LOAD_SLOTS)
    await env.wait_slots(LATENCY_WARMUP_SLOTS)

    # Take each port out, then back in
    totals = dict(
        last_grants=0, reclaimed=0, answered_at_boundary=0, masked_edges=0, replayed_edges=0, granted_at_up=0
    )
    for port in BOUNDARY_PORTS:
        last_grants, reclaimed, answered, masked, replayed = await port_leaves_at_boundary(
            env, monitor, commit_inputs, port, problems
        )
        totals["last_grants"] += last_grants
        totals["reclaimed"] += reclaimed
        totals["answered_at_boundary"] += answered
        totals["masked_edges"] += masked
        totals["replayed_edges"] += replayed
        totals["granted_at_up"] += await port_joins_at_boundary(env, port, problems)
    env.log.info(f"slot {env.slot}: over ports {BOUNDARY_PORTS}: {totals}")
    missing = [name for name, count in totals.items() if not count]
    if missing:
        problems.append(f"no case of {missing} arose, so those edges of the boundary were not checked: {totals}")

    # Trust the edge check only where the replayed estimates and credit held every grant
    violations = env.monitor.violations
    env.log.info(f"scheduler monitor: {env.monitor.failures() or 'no violations'}")
    for kind in BOUNDARY_MODEL_CHECKS:
        if kind in violations:
            count, examples = violations[kind]
            problems.append(f"the replay behind the edge check failed {kind} {count} times, first: {examples}")
    env.stop_load(env.slot)
    await env.drain()
    await env.check_accounting(allow_fabric_drops=True)
    if problems:
        env.fail("; ".join(problems))


# Freed count against the answers and grants of its slot


class FreedForger:
    """Makes the egress card send, in the uplink cell of a chosen slot s, a class-0 freed count of
    (grants to the egress of tx slots up to s) + `delta`, predicting the grants it cannot see yet as one a
    slot, and makes the ingress card answer the grant of answer slot s idle where asked, so the fabric
    writes it off. The counts are recorded as sent."""

    def __init__(self, env, ingress, egress):
        self.env = env
        self.ingress = env.cards[ingress]
        self.egress = env.cards[egress]
        self.output = egress
        self.plans = {}
        self.sent = {}
        honest = self.egress.freed
        build_egress = self.egress.build_cell
        build_ingress = self.ingress.build_cell
        self.building = None

        def egress_cell(slot):
            self.building = slot
            try:
                return build_egress(slot)
            finally:
                self.building = None

        def freed():
            counts = honest()
            plan = self.plans.get(self.building)
            if plan is None:
                return counts
            forged = (self.predicted(self.building) + plan[0]) & crc.COUNT_MASK
            self.sent[self.building] = forged
            return (forged, counts[1])

        def ingress_cell(slot):
            plan = self.plans.get(slot)
            if plan is None or not plan[1]:
                return build_ingress(slot)
            self.ingress.answering = False
            try:
                return build_ingress(slot)
            finally:
                self.ingress.answering = True

        self.egress.build_cell = egress_cell
        self.egress.freed = freed
        self.ingress.build_cell = ingress_cell

    def granted_to(self, tx_slot):
        return sum(1 for o, c in self.env.grants_by_slot.get(tx_slot, {}).values() if (o, c) == (self.output, 0))

    def predicted(self, slot):
        """Granted after the answers of `slot` as far as the card can tell: the grants to the egress's class
        0 of tx slots up to `slot`, one a slot for those not yet read, less the idle answers before `slot`."""
        known = max(self.env.grants_by_slot)
        grants = sum(self.granted_to(t) for t in range(known + 1)) + max(0, slot - known)
        return grants - self.written_off(0, slot - 1)

    def written_off(self, first, last):
        """Grants to the egress's class 0 with answer slots `first` to `last` that the ingress answered idle."""
        return sum(
            1 for answer in self.ingress.answers
            if answer.empty and answer.grant.tx_slot is not None and first <= answer.grant.answer_slot <= last
            and (answer.grant.port, answer.grant.cls) == (self.output, 0)
        )

    def granted_after_answers(self, slot):
        """The fabric's class-0 granted count of the egress after the answers of `slot`: every grant of tx
        slots up to `slot`, less every grant with an answer slot up to `slot` that the ingress answered idle."""
        grants = sum(self.granted_to(t) for t in range(slot + 1))
        return (grants - self.written_off(0, slot)) & crc.COUNT_MASK


@cocotb.test()
async def freed_count_meets_answers_and_grants(dut):
    """Input 1 holds a backlog for output 2 class 0, granted in every slot, and card 2 frees every cell at
    once. In chosen slots s card 2 sends a class-0 freed count near the fabric's granted count. In a slot
    the answers are applied first, the freed count is checked next and the slot's grants are counted last,
    so the count is compared with granted as the answers of slot s left it. A count one above it is
    refused with a protocol error even though the grant that commit issues in slot s would make it equal,
    and a count equal to it is taken. Where card 1 answers the grant of answer slot s idle, the write-off
    lowers granted before the check, so a count equal to granted before the write-off is refused and one
    below it is taken. Every cell is delivered once."""
    env = await start_env(dut, 4000, latency=ORDER_LATENCY)
    forger = FreedForger(env, ORDER_INPUT, ORDER_OUTPUT)
    await env.bring_up()
    env.cards[ORDER_INPUT].add_cells(ORDER_OUTPUT, 0, ORDER_BACKLOG, env.slot)
    await env.wait_slots(ORDER_SETTLE_SLOTS)
    problems = []
    boundary_cases = 0
    for delta, write_off in ORDER_CASES:
        before = (await env.read_counters(ports=[ORDER_OUTPUT], names=("PROTOCOL_ERRORS",)))[ORDER_OUTPUT]["PROTOCOL_ERRORS"]
        slot = env.slot + ORDER_LEAD_SLOTS
        forger.plans[slot] = (delta, write_off)
        await env.wait_slot(slot + ORDER_AFTER_SLOTS)
        after = (await env.read_counters(ports=[ORDER_OUTPUT], names=("PROTOCOL_ERRORS",)))[ORDER_OUTPUT]["PROTOCOL_ERRORS"]

        # Judge the count against granted after the slot's answers, before its grants
        granted = forger.granted_after_answers(slot)
        forged = forger.sent.get(slot)
        if forged is None:
            env.fail(f"slot {slot}: card {ORDER_OUTPUT} built no uplink cell with the forged count")
        refused = 0 < (forged - granted) % (crc.COUNT_MASK + 1) < (crc.COUNT_MASK + 1) // 2
        granted_next = forger.granted_to(slot + 1)
        written_off = forger.written_off(slot, slot)
        what = (
            f"slot {slot}: freed {forged} against granted {granted} after the answers"
            f"{' (one written off)' if written_off else ''}, {granted_next} grant counted after the check"
        )
        env.log.info(f"{what}: PROTOCOL_ERRORS {before} to {after}, expected {'refused' if refused else 'taken'}")
        if after - before != int(refused):
            problems.append(f"{what}: PROTOCOL_ERRORS rose by {after - before}, expected {int(refused)}")
        if bool(written_off) != write_off:
            problems.append(f"{what}: the planned write-off {'did not' if write_off else 'did'} happen")
        if forged == (granted + 1) & crc.COUNT_MASK and (granted_next or written_off):
            boundary_cases += 1
    if boundary_cases < 2:
        problems.append(f"only {boundary_cases} counts one above granted met a grant or write-off in their slot")
    await env.drain()
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems))


def forge_freed(card, slot, forge):
    """Make `card` send, in the uplink cell of `slot` only, the freed counts forge(honest counts). Returns the
    state, whose "sent" holds the forged counts once they are sent, and a function that restores the card."""
    honest = card.freed
    build = card.build_cell
    state = {}

    def build_cell(cell_slot):
        state["now"] = cell_slot
        try:
            return build(cell_slot)
        finally:
            state.pop("now")

    def freed():
        counts = honest()
        if state.get("now") == slot:
            counts = forge(counts)
            state["sent"] = counts
        return counts

    def restore():
        card.freed = honest
        card.build_cell = build

    card.freed = freed
    card.build_cell = build_cell
    return state, restore


async def forged_freed(env, card, slot, forge):
    """Make `card` send, in the uplink cell of `slot` only, the freed counts forge(honest counts)."""
    state, restore = forge_freed(card, slot, lambda counts: tuple(count & crc.COUNT_MASK for count in forge(counts)))
    await env.wait_slot(slot + 1)
    restore()
    return state.get("sent")


@cocotb.test()
async def freed_classes_judged_apart(dut):
    """Card 2, with every cell it received already freed, sends in three slots s a good header whose freed
    counts are (class 0 ahead of granted, class 1 three below its own), (both ahead) and (class 0 three
    below, class 1 ahead). Each header counts exactly one protocol error on port 2. A class that is ahead
    is refused and the other class, lower than the last freed count, is taken, so the downlink header of
    port 2 in tx slot s + 1 carries the old count of the refused class and the new count of the taken one,
    and the next header carries the card's own counts again."""
    env = await start_env(dut, 3000)
    card = env.cards[FREED_OUTPUT]
    freed_seen = record_freed(card)
    problems = []
    await env.bring_up()
    for port in FREED_INPUTS:
        env.cards[port].add_cells(FREED_OUTPUT, 0, FREED_CLASS_CELLS, env.slot)
        env.cards[port].add_cells(FREED_OUTPUT, 1, FREED_CLASS_CELLS, env.slot)
    await env.drain()
    cases = (
        ("class 0 ahead, class 1 lower", lambda c: (c[0] + FREED_CLASS_AHEAD, c[1] - FREED_CLASS_BACK), (False, True)),
        ("both ahead", lambda c: (c[0] + FREED_CLASS_AHEAD, c[1] + FREED_CLASS_AHEAD), (False, False)),
        ("class 0 lower, class 1 ahead", lambda c: (c[0] - FREED_CLASS_BACK, c[1] + FREED_CLASS_AHEAD), (True, False)),
    )
    for what, forge, taken in cases:
        before = (await env.read_counters(ports=[FREED_OUTPUT], names=("PROTOCOL_ERRORS",)))[FREED_OUTPUT]["PROTOCOL_ERRORS"]
        honest = card.freed()
        slot = env.slot + FREED_CLASS_LEAD_SLOTS
        sent = await forged_freed(env, card, slot, forge)
        await env.wait_slot(slot + FREED_CLASS_AFTER_SLOTS)
        after = (await env.read_counters(ports=[FREED_OUTPUT], names=("PROTOCOL_ERRORS",)))[FREED_OUTPUT]["PROTOCOL_ERRORS"]
        shown = dict(freed_seen)
        expected = tuple(sent[c] if taken[c] else honest[c] for c in range(2))
        env.log.info(
            f"slot {slot}: {what}: sent {sent} with own counts {honest}; downlink freed in tx slots {slot + 1} and "
            f"{slot + 2}: {shown.get(slot + 1)}, {shown.get(slot + 2)}; PROTOCOL_ERRORS {before} to {after}"
        )
        if after - before != 1:
            problems.append(f"{what}: PROTOCOL_ERRORS rose by {after - before}, expected 1")
        if shown.get(slot + 1) != expected or shown.get(slot + 2) != honest:
            problems.append(
                f"{what}: downlink freed {shown.get(slot + 1)} in tx slot {slot + 1} and {shown.get(slot + 2)} in "
                f"{slot + 2}, expected {expected} then {honest}"
            )
    if problems:
        env.fail("; ".join(problems))


# Interrupt status against a port state change


@dataclass
class StateChangeAccess:
    """One access placed around a port's transition to DOWN at the start of slot u: register, write or read,
    first access cycle as an offset from 4u, and the register bits expected (read at once for a read, after
    the transition for a write)."""

    name: str
    register: str
    write: bool
    offset: int
    expected: int


STATE_CHANGE_ACCESSES = (
    StateChangeAccess("PORT_STATE read with setup cycle 4u", "PORT_STATE_0", False, 1, crc.FENCE_UP),
    StateChangeAccess("PORT_STATE read with setup cycle 4u + 1", "PORT_STATE_0", False, 2, crc.FENCE_DOWN),
    StateChangeAccess("IRQ_STATUS read with setup cycle 4u + 1", "IRQ_STATUS", False, 2, 0),
    StateChangeAccess("IRQ_STATUS read with setup cycle 4u + 2", "IRQ_STATUS", False, 3, IRQ_STATE_CHANGE),
    StateChangeAccess("IRQ_STATUS cleared with first access cycle 4u + 1", "IRQ_STATUS", True, 1, IRQ_STATE_CHANGE),
    StateChangeAccess("IRQ_STATUS cleared with first access cycle 4u + 2", "IRQ_STATUS", True, 2, 0),
)


async def transfer_at(env, first_access, addr, write, data=0):
    """One APB transfer with its first access cycle at `first_access`; returns (read data, pslverr)."""
    await wait_cycle(env, first_access - 1)
    result = await env.apb.transfer(addr, write, data, aligned=True)
    if env.apb.last_access_cycle != first_access:
        env.fail(f"APB access to {addr:#06x}: first access cycle {env.apb.last_access_cycle}, planned {first_access}")
    return result


@cocotb.test()
async def irq_clear_meets_state_change(dut):
    """Port 3 is admin-cleared, with no traffic, so that it goes DOWN at the start of slot u and PORT_STATE_0
    first shows DOWN in cycle 4u + 1. The state_change cause is set at the end of that cycle. A read of
    PORT_STATE_0 returns UP with setup cycle 4u and DOWN with setup cycle 4u + 1; a read of IRQ_STATUS returns
    state_change clear with setup cycle 4u + 1 and set with 4u + 2. A write of 1 to state_change in the
    cause's cycle (first access cycle 4u + 1) leaves the bit set, and one in the next cycle clears it. Each
    access takes its own transition, with the port brought back UP and IRQ_STATUS cleared in between."""
    env = await start_env(dut, 4000)
    monitor = ApplyMonitor(env)
    problems = []
    port = IRQ_PORT
    everyone = all_ports(env)
    await env.bring_up()
    for access in STATE_CHANGE_ACCESSES:
        await env.apb.write_reg("IRQ_STATUS", 0xF)
        await env.apb.write_reg("ADMIN_ENABLE", everyone & ~(1 << port))
        down = env.slot + APPLY_LEAD_SLOTS
        await apply_live_from(env, monitor, down, {})
        addr = env.regs.addr(access.register)
        data, _ = await transfer_at(env, 4 * down + access.offset, addr, access.write, IRQ_STATE_CHANGE)
        if access.write:
            data = await env.apb.read_reg(access.register)
        seen = data >> env.regs.port_state_shift(port) & 3 if access.register == "PORT_STATE_0" else data & IRQ_STATE_CHANGE
        env.log.info(f"port {port} DOWN from slot {down}: {access.name}: {seen:#x}, expected {access.expected:#x}")
        if seen != access.expected:
            problems.append(f"port {port} DOWN from slot {down}: {access.name}: {seen:#x}, expected {access.expected:#x}")
        if first_state_after(env.cards[port].fence_history, crc.FENCE_DOWN, down - 1) != down:
            problems.append(f"port {port}: not DOWN from tx slot {down}: {state_names(env.cards[port].fence_history[-3:])}")
        await env.bring_up()
    if problems:
        env.fail("; ".join(problems))


# Window end against a WINDOW apply


@cocotb.test()
async def window_end_meets_apply(dut):
    """Port 2 with no traffic. Its transitions on window ends are found from a first window with one header
    error under degrade threshold 1, then come every 1,024 slots at boundaries E. A window ends in slot
    E - 1 and its transition is taken at the boundary after it, E. In four later windows port 2 takes
    three header errors, and the degrade threshold is changed by an APPLY live either from the start of
    slot E - 1 or from boundary E. A window is judged with the thresholds live when it ends, so lowering
    the threshold from 64 to 2 in slot E - 1 makes the port DEGRADED at E and lowering it at E does not,
    and raising it from 2 to 64 in slot E - 1 keeps the port UP and raising it at E does not. A DEGRADED
    port goes back UP at the next clean window end with clear threshold 0. The state_change and degraded
    causes are set at the end of cycle 4E + 1, the first in which PORT_STATE shows DEGRADED, so a read of
    IRQ_STATUS with setup cycle 4E + 1 shows neither and one with setup cycle 4E + 2 both, and a port that
    stays UP sets neither."""
    env = await start_env(dut, 9 * WINDOW_CELLS)
    monitor = ApplyMonitor(env)
    port = WINDOW_APPLY_PORT
    card = env.cards[port]
    problems = []
    await env.bring_up(registers={"WINDOW": WINDOW_APPLY_FIND})

    # Find the port's window ends
    env.pcs[port].schedule(env.slot + WINDOW_APPLY_LEAD_SLOTS, HEADER_BIT)
    start = env.slot
    while first_state_after(card.fence_history, crc.FENCE_DEGRADED, start) is None:
        if env.slot > start + WINDOW_CELLS + RESYNC_LIMIT_SLOTS:
            env.fail(f"slot {env.slot}: port {port} not DEGRADED a window after one header error")
        await env.wait_slots(1)
    end = first_state_after(card.fence_history, crc.FENCE_DEGRADED, start)
    env.log.info(f"slot {env.slot}: port {port} DEGRADED from tx slot {end}, so its windows end at slots {end} + 1,024k")

    # Meet each window end with an apply in its last slot or at the boundary after it
    degraded_reads = 0
    cases = (
        ("lowered in the slot the window ends", WINDOW_APPLY_HIGH, WINDOW_APPLY_LOW, -1, crc.FENCE_DEGRADED),
        ("lowered at the transition boundary", WINDOW_APPLY_HIGH, WINDOW_APPLY_LOW, 0, crc.FENCE_UP),
        ("raised in the slot the window ends", WINDOW_APPLY_LOW, WINDOW_APPLY_HIGH, -1, crc.FENCE_UP),
        ("raised at the transition boundary", WINDOW_APPLY_LOW, WINDOW_APPLY_HIGH, 0, crc.FENCE_DEGRADED),
    )
    for what, before, after, delay, expected in cases:
        # Return to UP under the old thresholds, then put three header errors in the next window
        await env.configure(registers={"WINDOW": before})
        while state_at_slot(card, env.slot) != crc.FENCE_UP or (env.slot - end) % WINDOW_CELLS > WINDOW_CELLS // 2:
            await env.wait_slots(1)
        end += ((env.slot - end) // WINDOW_CELLS + 1) * WINDOW_CELLS
        for index in range(WINDOW_APPLY_ERRORS):
            env.pcs[port].schedule(end - WINDOW_APPLY_ERROR_SPACING * (index + 2), HEADER_BIT)
        await env.apb.write_reg("IRQ_STATUS", 0xF)
        await env.wait_slot(end - APPLY_LEAD_SLOTS - 3)
        await apply_live_from(env, monitor, end + delay, {"WINDOW": after})

        # Read the interrupt causes with setup cycle 4E + 1 or 4E + 2, the cycle PORT_STATE first shows the state
        setup = 4 * end + 1 + degraded_reads % 2 if expected == crc.FENCE_DEGRADED else 4 * end + 2
        status, _ = await transfer_at(env, setup + 1, env.regs.addr("IRQ_STATUS"), False)
        causes = IRQ_STATE_CHANGE | IRQ_DEGRADED if expected == crc.FENCE_DEGRADED and setup > 4 * end + 1 else 0
        degraded_reads += expected == crc.FENCE_DEGRADED
        if status & (IRQ_STATE_CHANGE | IRQ_DEGRADED) != causes:
            problems.append(f"port {port}: degrade threshold {what}: IRQ_STATUS {status:#x} with setup cycle {setup}, expected causes {causes:#x}")
        await env.wait_slot(end + 2)
        seen = state_at_slot(card, end)
        env.log.info(
            f"port {port}: degrade threshold {what} (slot {end + delay}), state from tx slot {end}: "
            f"{crc.FENCE_NAMES[seen]}, IRQ_STATUS {status:#x} with setup cycle {setup}"
        )
        if seen != expected or state_at_slot(card, end - 1) != crc.FENCE_UP:
            problems.append(
                f"port {port}: degrade threshold {what}, window end at slot {end}: fence history "
                f"{state_names([entry for entry in card.fence_history if entry[0] >= end - 2])}, expected "
                f"{crc.FENCE_NAMES[expected]} from tx slot {end}"
            )
    if problems:
        env.fail("; ".join(problems))


def state_at_slot(card, tx_slot):
    """The fence state of the card's downlink header of `tx_slot` or the last one before it."""
    state = None
    for slot, seen in card.fence_history:
        if slot > tx_slot:
            break
        state = seen
    return state


class IrqMonitor:
    """The irq pin in every cycle."""

    def __init__(self, env):
        self.env = env
        self.levels = {}
        self._task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if self.env.cycle is not None:
                self.levels[self.env.cycle] = int(dut.irq.value)

    def edges(self, first, last):
        """(cycle, level) of every change of irq in cycles first + 1 .. last."""
        return [(cycle, self.levels[cycle]) for cycle in range(first + 1, last + 1) if self.levels[cycle] != self.levels[cycle - 1]]


@cocotb.test()
async def irq_follows_status_and_enable(dut):
    """irq is high in exactly the cycles in which a bit is set in both IRQ_STATUS and IRQ_ENABLE. With
    state_change enabled, port 3 going DOWN at the start of slot u sets the cause at the end of cycle
    4u + 1, so irq rises in cycle 4u + 2. A write of 1 to the status bit, a write of 0 to the enable and a
    write of 1 to the enable each take effect at the end of their first access cycle a, so irq changes in
    cycle a + 1 and in no other cycle."""
    env = await start_env(dut, 4000)
    apply_monitor = ApplyMonitor(env)
    irq = IrqMonitor(env)
    problems = []
    port = IRQ_PORT
    everyone = all_ports(env)
    await env.bring_up()
    await env.apb.write_reg("IRQ_STATUS", 0xF)
    await env.apb.write_reg("IRQ_ENABLE", IRQ_STATE_CHANGE)

    async def write_at(first_access, name, value):
        await transfer_at(env, first_access, env.regs.addr(name), True, value)
        return first_access

    def expect(what, first, last, edges):
        seen = irq.edges(first, last)
        env.log.info(f"{what}: irq changes {seen}, expected {edges}")
        if seen != edges:
            problems.append(f"{what}: irq changes (cycle, level) {seen} in cycles {first + 1} to {last}, expected {edges}")

    # Raise the cause by a port transition
    await env.apb.write_reg("ADMIN_ENABLE", everyone & ~(1 << port))
    down = env.slot + APPLY_LEAD_SLOTS
    await apply_live_from(env, apply_monitor, down, {})
    await env.wait_slot(down + 3)
    expect(f"port {port} DOWN from slot {down}", 4 * down - 8, 4 * down + 8, [(4 * down + 2, 1)])

    # Clear the status bit, then raise it again and switch the enable off and on
    cleared = await write_at(4 * env.slot + 5, "IRQ_STATUS", IRQ_STATE_CHANGE)
    await env.wait_slots(3)
    expect(f"IRQ_STATUS cleared in cycle {cleared}", cleared - 4, cleared + 4, [(cleared + 1, 0)])
    await env.apb.write_reg("ADMIN_ENABLE", everyone)
    up = env.slot + APPLY_LEAD_SLOTS
    await apply_live_from(env, apply_monitor, up, {})
    await env.wait_slot(up + 3)
    expect(f"port {port} RESYNC from slot {up}", 4 * up - 8, 4 * up + 8, [(4 * up + 2, 1)])
    while state_at_slot(env.cards[port], env.slot) != crc.FENCE_UP:
        await env.wait_slots(1)
    await env.wait_slots(2)
    disabled = await write_at(4 * env.slot + 6, "IRQ_ENABLE", 0)
    enabled = await write_at(disabled + 6, "IRQ_ENABLE", IRQ_STATE_CHANGE)
    await env.wait_slots(3)
    expect(
        f"IRQ_ENABLE cleared in cycle {disabled} and set in cycle {enabled}", disabled - 4, enabled + 4,
        [(disabled + 1, 0), (enabled + 1, 1)],
    )
    if problems:
        env.fail("; ".join(problems))


# Protocol error counting cycles


@dataclass
class ProtocolErrorKind:
    """A protocol error the uplink cell of slot s carries, its port and the cycle 4s + offset at whose end
    PROTOCOL_ERRORS counts it."""

    name: str
    port: int
    offset: int


PROTOCOL_ERROR_KINDS = (
    ProtocolErrorKind("freed count ahead of granted", 2, 3),
    ProtocolErrorKind("report A above VOQ_LIMIT", 1, 5),
    ProtocolErrorKind("report B above VOQ_LIMIT", 1, 6),
)
# (what, read or clear, first access cycle after the counting cycle c)
PROTOCOL_ERROR_ACCESSES = (
    ("PROTOCOL_ERRORS read with setup cycle c", "read", 1, 0),
    ("PROTOCOL_ERRORS read with setup cycle c + 1", "read", 2, 1),
    ("IRQ_STATUS cleared in cycle c", "clear", 0, IRQ_PROTOCOL_ERROR),
    ("IRQ_STATUS cleared in cycle c + 1", "clear", 1, 0),
)


def plant_protocol_error(env, kind, slot):
    """Make the card of `kind.port` send the error in its uplink cell of `slot`."""
    card = env.cards[kind.port]
    if kind.offset == 3:
        _, restore = forge_freed(card, slot, lambda counts: (counts[0] + FREED_CLASS_AHEAD, counts[1]))
        return restore
    voq = 2 * PROTOCOL_REPORT_VOQ[0] + PROTOCOL_REPORT_VOQ[1]
    clamped = crc.Report(1, *PROTOCOL_REPORT_VOQ, PROTOCOL_VOQ_LIMIT + 1, card.grant_count[voq])
    card.report_override[slot] = (clamped, crc.Report()) if kind.offset == 5 else (crc.Report(), clamped)
    return lambda: None


@cocotb.test()
async def protocol_error_counting_cycles(dut):
    """With no traffic and VOQ_LIMIT 2, port 2 sends a freed count ahead of granted and port 1 a report A or
    a report B of an empty VOQ with occupancy 3, each in the uplink cell of a chosen slot s. PROTOCOL_ERRORS counts the freed count at the
    end of cycle 4s + 3, report A at the end of 4s + 5 and report B at the end of 4s + 6, and
    IRQ_STATUS.protocol_error is set at the end of the same cycle c. For each kind, a read of
    PROTOCOL_ERRORS with setup cycle c returns the old count and one with setup cycle c + 1 the new one, a
    write of 1 to protocol_error in cycle c leaves it set and one in cycle c + 1 clears it."""
    env = await start_env(dut, 4000)
    problems = []
    await env.bring_up(registers={"VOQ_LIMIT": PROTOCOL_VOQ_LIMIT})
    irq_addr = env.regs.addr("IRQ_STATUS")
    for kind in PROTOCOL_ERROR_KINDS:
        for what, access, after, expected in PROTOCOL_ERROR_ACCESSES:
            await env.apb.write_reg("IRQ_STATUS", 0xF)
            before = await env.apb.read_reg("PROTOCOL_ERRORS", port=kind.port)
            slot = env.slot + PROTOCOL_LEAD_SLOTS
            restore = plant_protocol_error(env, kind, slot)
            counted = 4 * slot + kind.offset
            if access == "read":
                value, _ = await transfer_at(env, counted + after, env.regs.port_addr("PROTOCOL_ERRORS", kind.port), False)
                seen = value - before
            else:
                await transfer_at(env, counted + after, irq_addr, True, IRQ_PROTOCOL_ERROR)
                seen = await env.apb.read_reg("IRQ_STATUS") & IRQ_PROTOCOL_ERROR
            await env.wait_slot(slot + 2)
            restore()
            total = await env.apb.read_reg("PROTOCOL_ERRORS", port=kind.port) - before
            env.log.info(f"{kind.name} in slot {slot}, counted in cycle {counted}: {what}: {seen:#x}, expected {expected:#x}")
            if seen != expected or total != 1:
                problems.append(
                    f"{kind.name} in slot {slot}, counted at the end of cycle {counted}: {what}: {seen:#x}, expected "
                    f"{expected:#x}; PROTOCOL_ERRORS of port {kind.port} rose by {total}, expected 1"
                )
    if problems:
        env.fail("; ".join(problems))


# Latency change in the first cycles after every port reads DOWN


@cocotb.test()
async def latency_change_waits_three_cycles(dut):
    """No traffic, so no grant is ever in flight. ADMIN_ENABLE is cleared with an APPLY live from slot u, so
    every port reads DOWN from cycle 4u + 1, and a new LOOP_LATENCY is applied with its first access cycle
    at 4u + 1, 4u + 2, 4u + 3 and 4u + 4 in four rounds. A latency change is refused unless every port was
    DOWN in the first access cycle and in the three cycles before it, so the first three are refused with
    PSLVERR and the ports come back UP on the old latency, and the fourth is accepted. Traffic then runs at
    the new latency with every cell delivered once."""
    env = await start_env(dut, 4000)
    monitor = ApplyMonitor(env)
    problems = []
    new_latency = env.latency + LATENCY_STEP
    await env.bring_up()
    for first_access in (1, 2, 3, 4):
        await env.apb.write_reg("ADMIN_ENABLE", 0)
        down = env.slot + APPLY_LEAD_SLOTS
        await apply_live_from(env, monitor, down, {})
        await env.apb.write_reg("LOOP_LATENCY", new_latency)
        _, slverr = await transfer_at(env, 4 * down + first_access, env.regs.addr("APPLY"), True, env.regs["APPLY_GO_MASK"])
        await env.wait_slot(down + 2)
        late = [card.port for card in env.cards if first_state_after(card.fence_history, crc.FENCE_DOWN, down - 1) != down]
        expected = first_access < LATENCY_DOWN_CYCLES + 1
        env.log.info(f"every port DOWN from slot {down}: latency APPLY in cycle 4u + {first_access}, pslverr {slverr}")
        if late:
            problems.append(f"ports {late} not DOWN from tx slot {down}")
        if bool(slverr) != expected:
            problems.append(
                f"every port DOWN from cycle {4 * down + 1}: latency APPLY in cycle {4 * down + first_access} "
                f"{'accepted' if not slverr else 'refused'}, expected {'refused' if expected else 'accepted'}"
            )
        if not slverr:
            break
        await env.bring_up()

    # Run traffic at the new latency
    env.latency = new_latency
    for card in env.cards:
        card.latency = new_latency
    await env.wait_slots(APPLY_LIVE_SLOTS + 1)
    await env.bring_up()
    first = env.slot + 1
    env.set_load(uniform_rates(env.nports, LIGHT_LOAD), first, first + LIGHT_SLOTS)
    await env.wait_slot(first + LIGHT_SLOTS)
    await env.drain()
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems))


# Latency change as every port goes DOWN


async def refused_latency_apply(env, monitor, new_latency, first_access, problems):
    """Bring every port DOWN at slot boundary u under load, write a new LOOP_LATENCY, then APPLY with its
    first access cycle at 4u + `first_access`, which must be refused because the grants of tx slots up to
    u are still in flight. Returns u and the last tx slot that carried a grant."""
    everyone = all_ports(env)
    await env.apb.write_reg("ADMIN_ENABLE", 0)
    down = env.slot + APPLY_LEAD_SLOTS
    await apply_live_from(env, monitor, down, {})
    await env.apb.write_reg("LOOP_LATENCY", new_latency)
    await wait_cycle(env, 4 * down + first_access - 1)
    _, slverr = await env.apb.transfer(env.regs.addr("APPLY"), True, env.regs["APPLY_GO_MASK"], aligned=True)
    access = env.apb.last_access_cycle
    if access != 4 * down + first_access:
        env.fail(f"APPLY first access cycle {access}, planned {4 * down + first_access}")

    # Check that every port went DOWN at the boundary and grants were in flight at the access
    await env.wait_slot(down + 2)
    late = [card.port for card in env.cards if first_state_after(card.fence_history, crc.FENCE_DOWN, down) != down]
    granted = [slot for slot, grants in env.grants_by_slot.items() if grants]
    in_flight = [slot for slot in granted if slot + env.latency > down]
    where = f"every port DOWN from tx slot {down}, latency APPLY in cycle {access}"
    env.log.info(f"{where}: pslverr {slverr}, grants in tx slots {granted[-4:]} with answer slots after slot {down}: {in_flight[-4:]}")
    if late:
        problems.append(f"{where}: ports {late} not DOWN from tx slot {down}")
    if not in_flight:
        problems.append(f"{where}: no grant was in flight, so the refusal was not owed")
    if not slverr:
        problems.append(f"{where}: accepted with grants of tx slots {in_flight} in flight, expected PSLVERR")
        env.latency = new_latency
        for card in env.cards:
            card.latency = new_latency
    return down, max(granted)


async def wait_cycle(env, cycle):
    """Return at the falling edge of `cycle`, where an aligned transfer starts its setup phase."""
    while env.cycle < cycle:
        await ClockCycles(env.dut.clk, cycle - env.cycle, rising=False)
    if env.cycle != cycle:
        env.fail(f"cycle {env.cycle}: too late for an APB setup phase in cycle {cycle}")


@cocotb.test()
async def latency_change_as_ports_go_down(dut):
    """Every port UP under uniform load 0.95. ADMIN_ENABLE is cleared with an APPLY live from slot u, so every
    port reads DOWN from cycle 4u + 1, and a new LOOP_LATENCY is applied with its first access cycle at
    4u + 1, 4u + 2 and 4u + 3 in three rounds. Each is refused with PSLVERR, because the grants of tx slots
    up to u have not reached their answer slots, and the ports come back UP on the old latency. After the
    third round the same apply, placed once the last grant has passed its answer slot, is accepted, and
    traffic at the new latency delivers every cell once or counts it as fenced."""
    env = await start_env(dut, 6000)
    monitor = ApplyMonitor(env)
    problems = []
    old_latency = env.latency
    new_latency = old_latency + LATENCY_STEP
    await env.bring_up()
    first = env.slot + 1
    env.set_load(uniform_rates(env.nports, LATENCY_LOAD), first, first + LATENCY_LOAD_SLOTS)
    await env.wait_slots(LATENCY_WARMUP_SLOTS)

    # Refuse the change one, two and three cycles after the ports read DOWN
    for first_access in (1, 2, 3):
        down, last_grant = await refused_latency_apply(env, monitor, new_latency, first_access, problems)
        if first_access < 3:
            await env.bring_up()
            await env.wait_slots(LATENCY_WARMUP_SLOTS)

    # Apply the change once the last grant has reached its answer slot
    await env.wait_slot(last_grant + old_latency + 1)
    await env.apb.write_reg("APPLY", env.regs["APPLY_GO_MASK"])
    env.log.info(f"slot {env.slot}: LOOP_LATENCY {new_latency} applied, last grant in tx slot {last_grant}")
    env.latency = new_latency
    for card in env.cards:
        card.latency = new_latency
    await env.wait_slots(APPLY_LIVE_SLOTS + 1)
    await env.bring_up()
    # Run on at the new latency; every card checks each grant stamp against tx slot + new latency
    up = env.slot
    await env.wait_slot(first + LATENCY_LOAD_SLOTS)
    granted = sum(1 for card in env.cards for grant in card.grant_log if grant.tx_slot >= up)
    env.log.info(f"slot {env.slot}: {granted} grants at latency {new_latency} since slot {up}")
    if not granted:
        problems.append(f"no grant at latency {new_latency} after the ports came back UP")
    await env.drain()
    await env.check_accounting(allow_fabric_drops=True)
    if problems:
        env.fail("; ".join(problems))


TESTCASES = (
    "fate_precedence",
    "fence_priority",
    "applies_back_to_back",
    "refused_apply_after_accepted",
    "credit_limit_at_boundary",
    "credit_limit_lowered_at_boundary",
    "credit_exhausted_against_latch",
    "report_against_latch",
    "grant_against_latch",
    "scheduled_mask_against_latch",
    "voq_limit_between_reports",
    "age_threshold_between_reports",
    "freed_count_moves_back_held",
    "freed_count_moves_back",
    "latency_change_as_ports_go_down",
    "latency_change_waits_three_cycles",
    "scheduled_set_at_boundary",
    "irq_clear_meets_state_change",
    "freed_count_meets_answers_and_grants",
    "window_end_meets_apply",
    "irq_follows_status_and_enable",
    "freed_classes_judged_apart",
    "protocol_error_counting_cycles",
)
LONG_CASES = {(32, testcase) for testcase in TESTCASES}


@pytest.mark.parametrize(("nports", "testcase"), cases(TESTCASES, LONG_CASES))
def test_top_precedence(nports, testcase):
    run_top(__file__, nports, testcase)
