"""Top-level tests of the run of lost headers."""

import itertools
import os

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from model.link_rx_model import LINK_FRAMING_LOST, LINK_GOOD_HEADER, LINK_HEADER_LOST, LINK_UP, LinkRxModel, PinStream
from model.params import SLOT_CYCLES
from tb import crc
from tb.env import TRACE_AFTER_DELIVERY_CYCLES, Env, diagonal_rates, uniform_rates
from tb.pcs import FRAMING_GAP, FRAMING_SOP, HEADER_BIT, LINK_CUT, LINK_DOWN, LINK_SILENT
from tb.top_run import cases, run_top
from test_top_fence import (HEADER_DESTROYING, OTHER_PORTS_LOSS, carried_between_others, check_port_isolated,
                             check_readmission, report_round)

LOAD = 0.8
HEADER_ERROR_RATE = 1e-3
REPORT_DROP_RATE = 0.01
STRAY_SOP_RATE = 1e-3
CUT_CELL_RATE = 1e-3
RATE_SLOTS = {8: 10000, 32: 2500}
# Framing faults keep this many good cells from every other fault of their port
ISOLATION_SLOTS = 2
LONGEST_RUN_ALLOWED = 2
FAULT_LEAD_SLOTS = 4
# The window never degrades a port in the run cases, so only the run of lost headers can fence it
WINDOW_NEVER_DEGRADES = 0x7FF | 8 << 16
STATE_CHANGE = 0x1
SCHEDULED_STATES = (crc.FENCE_UP, crc.FENCE_DEGRADED)

# Faults as (slot offset, kind, word); a cut on word 1 always discards the cell, and word 2 is late at phase 0
CUT = (FRAMING_GAP, 1)
LATE_CUT = (FRAMING_GAP, 2)
STRAY = (FRAMING_SOP, 2)
EARLY_STRAY = (FRAMING_SOP, 1)
HEADER = (HEADER_BIT, None)
SILENT = (LINK_SILENT, None)
PAIR_PATTERNS = (
    ((0, *CUT), (1, *CUT)),
    ((0, *HEADER), (1, *CUT)),
    ((0, *CUT), (1, *HEADER)),
    ((0, *STRAY), (1, *STRAY)),
    ((0, *CUT), (1, *CUT), (3, *CUT), (4, *CUT)),
    ((0, *CUT), (1, *SILENT)),
    ((0, *SILENT), (1, *HEADER), (3, *SILENT), (4, *CUT)),
)
# At phase 0 a cell cut late on word 2 enters its slot with a good header and clears the run
PHASE0_PATTERN = ((0, *CUT), (1, *CUT), (2, *LATE_CUT), (3, *CUT), (4, *CUT))
PAIR_SPACING_SLOTS = 24
PAIR_ROUNDS = {8: 30, 32: 10}
# Three lost headers in a row, each pattern on a port of card phase (index mod 4)
TRIPLE_PATTERNS = (
    ((0, *CUT), (1, *CUT), (2, *CUT)),
    ((0, *HEADER), (1, *CUT), (2, *CUT)),
    ((0, *CUT), (1, *HEADER), (2, *CUT)),
    ((0, *CUT), (1, *CUT), (2, *HEADER)),
    ((0, *EARLY_STRAY), (1, *EARLY_STRAY), (2, *EARLY_STRAY)),
    ((0, *STRAY), (1, *STRAY), (2, *STRAY)),
    ((0, *STRAY), (1, *STRAY), (2, *STRAY)),
    ((0, *STRAY), (1, *STRAY), (2, *STRAY)),
    ((0, *CUT), (1, *SILENT), (2, *CUT)),
    ((0, *CUT), (1, *CUT), (2, *SILENT)),
    ((0, *SILENT), (1, *CUT), (2, *HEADER)),
    ((0, *HEADER), (1, *SILENT), (2, *HEADER)),
)
TRIPLE_SPACING_SLOTS = 80
TRIPLE_WARMUP_SLOTS = 100
READMIT_WAIT_SLOTS = 150
RESYNC_DELAY_SLOTS = 2
# The isolation bound counts from the first of the three lost headers, two slots before DOWN
RUN_TO_DOWN_SLOTS = 2
THREE_CUTS = ((0, *CUT), (1, *CUT), (2, *CUT))
RESYNC_PORT = 1
DEGRADE_PORT = 2
# Cut cells again once the port is in RESYNC, long before a report round could readmit it
RESYNC_REFAULT_SLOTS = 6
DEGRADE_ERRORS = 4
DEGRADE_ERROR_SPACING_SLOTS = 50
# Degrade at three errored cells in a window, and clear only at none
WINDOW_DEGRADES_AT_THREE = 3
WINDOW_PLACES = 1024
LOST_KINDS = (HEADER_BIT, FRAMING_GAP, FRAMING_SOP)

# Link-drop patterns, one symbol a slot: L link drop on word 1, 2 and 3 a link drop on that word, B pcs_rx_link_up
# low in cycle 4s - 1, C framing cut on word 1, F framing cut on word 2, H header error, S no cell, G a whole cell
LINK_BOUNDARY = "link_boundary"
SYMBOLS = {
    "L": (LINK_CUT, 1),
    "2": (LINK_CUT, 2),
    "3": (LINK_CUT, 3),
    "B": (LINK_BOUNDARY, None),
    "C": CUT,
    "F": LATE_CUT,
    "H": HEADER,
    "S": SILENT,
}
LINK_LOAD_LOW_FRACTION = 0.5
# A drop on word 1 cuts the cell before its slot only at phases 1 to 3, where word 1 is before cycle 4s - 1
EARLY_LINK_PHASES = (1, 2, 3)
# Runs of two, some with a slot without a cell as one of them, or broken by a whole cell or a late link cut
# with a good header
LINK_PAIRS = ("LL", "LC", "CL", "LH", "HL", "LLGLL", "LCGHL", "LS", "SH", "LSGSL")
LATE_LINK_PAIRS = {0: ("CH2CH", "HC3CC", "C2C3H"), 1: ("LL3LL", "CH3LC")}
LINK_PAIR_SPACING_SLOTS = 24
LINK_PAIR_ROUNDS = {8: 20, 32: 10}
# Every order of link drops, framing cuts and header errors, as (symbols, slot offset of DOWN)
LINK_TRIPLES = tuple(("".join(order), 2) for order in itertools.product("LCH", repeat=3) if "L" in order)
LINK_RUNS_WITH_GAPS = (("LSLL", 2), ("LLSC", 2), ("HSLSL", 2))
LINK_RUNS_CLEARED_LATE = ((0, "CH3CCH", 5), (0, "HC2HCC", 5), (1, "LL3LLC", 5), (1, "HL3CLL", 5))
# A drop in cycle 4s - 1 takes the port DOWN in slot s by the link rule, whatever the run
LINK_BOUNDARY_PATTERNS = (
    *((phase, "B", 0) for phase in range(4)),
    *((phase, "CB", 1) for phase in range(4)),
    *((phase, "HB", 1) for phase in range(4)),
    (1, "LB", 1),
    (2, "LB", 1),
    (3, "LB", 1),
    (1, "LLB", 2),
    (2, "LCB", 2),
    (3, "HLB", 2),
    (0, "CHB", 2),
)
# A cut after the slot began ends in cycle 4s or 4s + 1, the first cycles of the next slot, but its cell has entered
# its own slot and cleared the run there, so the slot with no cell after it is the first of three lost headers
LATE_CUT_THEN_NO_CELL = ((1, "3SLLL", 3), (0, "2SCHC", 3), (0, "3SHCH", 3), (0, "FSCCH", 3))
# Readmission takes about 20 slots at 8 ports and 37 at 32, and the slots after it until the next pattern are
# checked for stale grants
LINK_PATTERN_SPACING_SLOTS = {8: 48, 32: 80}
LINK_TAIL_SLOTS = 60
# Every cell of one port cut by a link drop on word 1 for a while, one port of each phase in turn
EVERY_CELL_PORTS = (4, 5, 6, 7)
EVERY_CELL_SLOTS = (60, 120)
EVERY_CELL_GAP_SLOTS = 80
MODEL_SETTLE_SLOTS = 4
# Header errors alternating with slots without a cell, on eight ports in turn, one for each card phase and
# first symbol
ALTERNATING_FIRST = ("H", "S")
CARD_PHASES = 4
ALTERNATING_SLOTS = (60, 120)
ALTERNATING_GAP_SLOTS = 80
# Counted from the first slot f of the pattern: the third slot without a good header shows DOWN, the port is
# granted for the last time in that tx slot, and a cell that entered in the slot of DOWN is the last forwarded
ALTERNATING_DOWN_SLOTS = 2
LAST_GRANT_SLOTS = 2
LAST_CELL_SLOTS = 3
LAST_MATCHING_SLOTS = {8: 7, 32: 8}
# The first two whole cells give RESYNC, and UP follows within a report round and the slot of its last report B
RESYNC_AFTER_SLOTS = 1
REPORT_B_SLOTS = 1
# A lone slot without a cell between whole cells on every port, then two lost headers and a slot without a
# cell on every port in turn
SINGLE_EMPTY_PATTERNS = ("S", "SGS")
SINGLE_EMPTY_SPACING_SLOTS = 24
SINGLE_EMPTY_ROUNDS = {8: 20, 32: 10}
TWO_LOST_THEN_EMPTY = ("CCS", "HCS", "CHS", "HHS")
EARLY_TWO_LOST_THEN_EMPTY = ("LLS", "LHS")
TWO_LOST_THEN_EMPTY_DOWN_SLOTS = 2


async def start_env(dut, watchdog_slots):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")))
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def silence_cell(env, port, slot):
    """Keep the cell of `slot` off the link of `port` while link_up stays high."""
    pcs = env.pcs[port]
    hook_slot = pcs.word_cycle(slot, 0) // crc.CELL_WORDS

    # Stop sending from the slot of word 0 to the next, as the PCS reads the flag at word 0 only
    def hook(now):
        if now == hook_slot:
            pcs.sending = False
        elif now == hook_slot + 1:
            pcs.sending = True
            env.slot_hooks.remove(hook)

    env.slot_hooks.append(hook)


async def drop_link_in_cycle(env, port, cycle):
    """Hold pcs_rx_link_up of `port` low in `cycle` alone."""
    pcs = env.pcs[port]
    clock = env.dut.clk
    await env.wait_slot(cycle // crc.CELL_WORDS - 1)
    await ReadOnly()
    while env.cycle < cycle - 1:
        await FallingEdge(clock)
        await ReadOnly()
    if env.cycle != cycle - 1:
        env.fail(f"cycle {env.cycle}: link drop of port {port} planned for cycle {cycle} started too late")

    # Change the level only after the driver has set the pins of the cycle before and of the cycle itself
    pcs.link_up = 0
    await FallingEdge(clock)
    await ReadOnly()
    pcs.link_up = 1


def drop_link_at_boundary(env, port, slot, planned):
    """Drive pcs_rx_link_up of `port` low in cycle 4 * slot - 1. At phases 0 to 2 a word of the cell of `slot` is
    in that cycle and a link cut on it ends the cell. At phase 3 it holds word 0 of the next cell, which the PCS
    then never sends."""
    pcs = env.pcs[port]
    word = crc.CELL_WORDS * slot - 1 - pcs.word_cycle(slot, 0)
    if word < crc.CELL_WORDS:
        pcs.schedule(slot, LINK_CUT, word)
        planned.add((port, slot, LINK_CUT))
    else:
        cocotb.start_soon(drop_link_in_cycle(env, port, crc.CELL_WORDS * slot - 1))
        planned.add((port, slot + 1, LINK_DOWN))


def pattern_from(symbols):
    """Faults (slot offset, kind, word) of a pattern written as one symbol a slot."""
    return tuple((offset, *SYMBOLS[symbol]) for offset, symbol in enumerate(symbols) if symbol != "G")


def schedule_pattern(env, port, slot, pattern, planned):
    for offset, kind, word in pattern:
        if kind == LINK_BOUNDARY:
            drop_link_at_boundary(env, port, slot + offset, planned)
            continue
        if kind == LINK_SILENT:
            silence_cell(env, port, slot + offset)
        else:
            env.pcs[port].schedule(slot + offset, kind, word)
        planned.add((port, slot + offset, kind))


def check_planned(env, planned):
    """Every planned fault hit its cell."""
    injected = {(pcs.port, injection.slot, injection.kind) for pcs in env.pcs for injection in pcs.injections}
    missed = sorted(planned - injected)
    if missed:
        env.fail(f"slot {env.slot}: {len(missed)} planned faults (port, slot, kind) never reached a cell: {missed[:6]}")


def longest_lost_run(pcs):
    """Longest run of consecutive slots whose cell met a fault that can lose its header."""
    slots = sorted({injection.slot for injection in pcs.injections if injection.kind in LOST_KINDS})
    longest = run = 0
    previous = None
    for slot in slots:
        run = run + 1 if previous == slot - 1 else 1
        longest = max(longest, run)
        previous = slot
    return longest


def draw_rate_faults(env, port, first, last, rng):
    """Fault plan of one port for slots first .. last-1: header errors at their rate, and stray start-of-cell
    faults and cut cells at theirs, each kept ISOLATION_SLOTS away from every other fault."""
    slots = np.arange(first, last)
    headers = set(slots[rng.random(len(slots)) < HEADER_ERROR_RATE].tolist())
    framing = {}
    for fault, rate in ((STRAY, STRAY_SOP_RATE), (CUT, CUT_CELL_RATE)):
        for slot in slots[rng.random(len(slots)) < rate].tolist():
            near = range(slot - ISOLATION_SLOTS, slot + ISOLATION_SLOTS + 1)
            if not any(other in headers or other in framing for other in near):
                framing[slot] = fault
    planned = {(port, slot, HEADER_BIT) for slot in headers}
    planned |= {(port, slot, kind) for slot, (kind, _) in framing.items()}
    for slot in sorted(headers):
        env.pcs[port].schedule(slot, *HEADER)
    for slot, (kind, word) in sorted(framing.items()):
        env.pcs[port].schedule(slot, kind, word)
    return planned


def check_stayed_scheduled(env, since_slot):
    """No port showed a state outside UP and DEGRADED in its downlink headers after `since_slot`."""
    for card in env.cards:
        left = [(slot, crc.FENCE_NAMES[state]) for slot, state in card.fence_history
                if slot > since_slot and state not in SCHEDULED_STATES]
        if left:
            runs = longest_lost_run(env.pcs[card.port])
            faults = [(injection.slot, injection.kind, injection.detail) for injection in env.pcs[card.port].injections
                      if left[0][0] - 8 <= injection.slot <= left[0][0]]
            env.fail(f"port {card.port} phase {env.pcs[card.port].phase}: left the scheduled set {left[:4]}, longest run "
                     f"of faulted cells {runs}, faults before the first change (slot, kind, word) {faults}")


async def check_state_registers(env, since_slot):
    """PORT_STATE shows every port scheduled, and IRQ_STATUS.state_change is clear unless a port degraded."""
    states = await env.read_port_states()
    wrong = {port: crc.FENCE_NAMES[state] for port, state in enumerate(states) if state not in SCHEDULED_STATES}
    if wrong:
        env.fail(f"slot {env.slot}: PORT_STATE shows ports out of the scheduled set: {wrong}")
    status = await env.apb.read_reg("IRQ_STATUS")
    degraded = any(state == crc.FENCE_DEGRADED for card in env.cards for slot, state in card.fence_history if slot > since_slot)
    if status & STATE_CHANGE and not degraded:
        env.fail(f"slot {env.slot}: IRQ_STATUS {status:#x}, a port changed state but no downlink header showed it")


def check_no_long_runs(env):
    """The stimulus held no run of three faulted cells, so no port may go DOWN."""
    for pcs in env.pcs:
        if longest_lost_run(pcs) > LONGEST_RUN_ALLOWED:
            env.fail(f"port {pcs.port}: the fault plan holds a run of {longest_lost_run(pcs)} faulted cells, "
                     f"more than the {LONGEST_RUN_ALLOWED} this case allows")


def injected_counts(env, port):
    pcs = env.pcs[port]
    return {
        "header": len(pcs.injected(HEADER_BIT)),
        "stray": len(pcs.injected(FRAMING_SOP)),
        "cut": len(pcs.injected(FRAMING_GAP)),
    }


@cocotb.test()
async def rates_of_bad_links_stay_up(dut):
    """Load 0.8 diagonal with one uplink and one downlink header in 1,000 corrupted and 1% of reports dropped,
    and on every port isolated stray start-of-cell faults (word 2) and cut cells (gap on word 1), each at one
    in 1,000 slots. No port leaves UP or DEGRADED, PORT_STATE and IRQ_STATUS agree, FRAMING_ERRORS counts one
    a cut and two a stray start-of-cell, and every cell is delivered once or counted."""
    env = await start_env(dut, 2 * RATE_SLOTS[len(dut.pcs_rx_valid)])
    await env.bring_up()
    await env.apb.write_reg("IRQ_STATUS", STATE_CHANGE)
    up_slot = env.slot
    nports = env.nports
    first = env.slot + FAULT_LEAD_SLOTS
    stop = first + RATE_SLOTS[nports]
    env.set_load(diagonal_rates(nports, LOAD), first, stop)
    rng = np.random.default_rng(env.seed * 31 + 5)
    planned = set()
    for port in range(nports):
        planned |= draw_rate_faults(env, port, first, stop, rng)
    env.set_error_rates(down_header=HEADER_ERROR_RATE, reports=REPORT_DROP_RATE)
    await env.wait_slot(stop)
    env.set_error_rates()
    check_planned(env, planned)
    check_no_long_runs(env)
    check_stayed_scheduled(env, up_slot)
    await check_state_registers(env, up_slot)

    # Check the counts and every cell
    await env.drain()
    counters = await env.check_accounting()
    totals = {"header": 0, "stray": 0, "cut": 0}
    for port in range(nports):
        injected = injected_counts(env, port)
        for name, count in injected.items():
            totals[name] += count
        framing = injected["cut"] + 2 * injected["stray"]
        if counters[port]["FRAMING_ERRORS"] != framing:
            env.fail(f"port {port}: FRAMING_ERRORS {counters[port]['FRAMING_ERRORS']}, expected {framing} for "
                     f"{injected['cut']} cut cells and {injected['stray']} stray start-of-cell faults")
    if not all(totals.values()):
        env.fail(f"faults injected {totals}: the case needs every kind")
    drops = sum(card.stats.report_drops for card in env.cards)
    env.log.info(f"slot {env.slot}: {RATE_SLOTS[nports]} slots at load {LOAD}, faults {totals}, {drops} reports "
                 f"dropped, no port left the scheduled set")


@cocotb.test()
async def two_lost_in_a_row_stay_up(dut):
    """Load 0.8 uniform and, every 24 slots on every port, two lost headers in a row: two cut cells, a header
    error and a cut cell either way round, two stray start-of-cell faults, two pairs with one good cell
    between them, a cut cell then a slot without a cell, or two pairs of a slot without a cell and a lost
    header with one good cell between them. At phase 0, two cut cells, a cell cut late with a good header and
    two more cut cells. No port leaves UP or DEGRADED and every cell is delivered once or counted."""
    env = await start_env(dut, 4000)
    await env.bring_up(registers={"WINDOW": WINDOW_NEVER_DEGRADES})
    await env.apb.write_reg("IRQ_STATUS", STATE_CHANGE)
    up_slot = env.slot
    nports = env.nports
    first = env.slot + FAULT_LEAD_SLOTS
    stop = first + PAIR_SPACING_SLOTS * PAIR_ROUNDS[nports] + 20
    env.set_load(uniform_rates(nports, LOAD), first, stop)
    planned = set()
    for port in range(nports):
        for index in range(PAIR_ROUNDS[nports]):
            slot = first + 10 + (port % 8) + PAIR_SPACING_SLOTS * index
            if env.pcs[port].phase == 0 and index % 2:
                pattern = PHASE0_PATTERN
            else:
                pattern = PAIR_PATTERNS[(index + port) % len(PAIR_PATTERNS)]
            schedule_pattern(env, port, slot, pattern, planned)
    await env.wait_slot(stop)
    check_planned(env, planned)
    check_stayed_scheduled(env, up_slot)
    await check_state_registers(env, up_slot)
    await env.drain()
    await env.check_accounting()
    env.log.info(f"slot {env.slot}: {len(planned)} faults in pairs, no port left the scheduled set")


@cocotb.test()
async def three_lost_in_a_row_take_port_down(dut):
    """Load 0.8 uniform, and one port at a time loses three headers in a row, the last in slot d: three cut
    cells, a header error with two cut cells in each order, three stray start-of-cell faults (on word 1 at
    phase 0, where a cut on word 2 is late and the cell keeps its header, on word 2 at the other phases),
    or a slot with no cell first, second or third among cut cells and header errors, one at each card phase.
    The slot with no cell adds one to the run. The port shows DOWN in the downlink header of tx slot d and
    RESYNC in that of d + 2, leaves every matching within 8 slots of slot d - 2, and is readmitted after its
    VOQs were reported, with no grant answered idle. No other port changes state and every lost cell is
    counted."""
    env = await start_env(dut, 4000)
    await env.bring_up(registers={"WINDOW": WINDOW_NEVER_DEGRADES})
    up_slot = env.slot
    nports = env.nports
    first = env.slot + FAULT_LEAD_SLOTS
    base = first + TRIPLE_WARMUP_SLOTS
    plan = []
    for index, pattern in enumerate(TRIPLE_PATTERNS):
        group = index * nports // len(TRIPLE_PATTERNS)
        port = group - group % 4 + index % 4
        plan.append((port, base + TRIPLE_SPACING_SLOTS * index, pattern))
    stop = base + TRIPLE_SPACING_SLOTS * len(TRIPLE_PATTERNS) + READMIT_WAIT_SLOTS
    env.set_load(uniform_rates(nports, LOAD), first, stop)
    planned = set()
    for port, slot, pattern in plan:
        schedule_pattern(env, port, slot, pattern, planned)
    await env.wait_slot(stop)
    check_planned(env, planned)

    # Check each failure's transitions, isolation and readmission
    wrong = []
    for port, fail_slot, pattern in plan:
        card = env.cards[port]
        down_slot = fail_slot + pattern[-1][0]
        history = [(slot, crc.FENCE_NAMES[state]) for slot, state in card.fence_history
                   if fail_slot - TRIPLE_SPACING_SLOTS // 2 < slot < fail_slot + TRIPLE_SPACING_SLOTS // 2]
        expected = [(down_slot, "DOWN"), (down_slot + RESYNC_DELAY_SLOTS, "RESYNC")]
        if history[:2] != expected:
            faults = [(injection.slot, injection.kind, injection.detail) for injection in env.pcs[port].injections
                      if fail_slot <= injection.slot < fail_slot + TRIPLE_SPACING_SLOTS]
            wrong.append(f"port {port} phase {env.pcs[port].phase}: faults (slot, kind, word) {faults}, fence history "
                         f"{history[:4]}, expected {expected} then UP")
            continue
        resync_slot, readmit_slot = check_readmission(env, port, fail_slot)
        check_port_isolated(env, port, down_slot - RUN_TO_DOWN_SLOTS, "headers", readmit_slot)
        env.log.info(f"port {port} phase {env.pcs[port].phase}: faults from slot {fail_slot}, DOWN at tx slot "
                     f"{down_slot}, RESYNC at {resync_slot}, UP at {readmit_slot}")
    failed = {port for port, _, _ in plan}
    for card in env.cards:
        if card.port not in failed:
            left = [(slot, state) for slot, state in card.fence_history if slot > up_slot]
            if left:
                wrong.append(f"port {card.port}: fence history {left} with no fault of its own")
    if wrong:
        env.fail(f"slot {env.slot}: " + "; ".join(wrong))
    await env.drain()
    await env.check_accounting(allow_fabric_drops=True)


def history_from(card, slot):
    return [(seen_slot, crc.FENCE_NAMES[state]) for seen_slot, state in card.fence_history if seen_slot >= slot]


@cocotb.test()
async def three_lost_in_resync_and_degraded(dut):
    """Load 0.8 uniform with a degrade threshold of three errored cells. Port 1 loses three cells to cuts
    from slot f, so it is DOWN from tx slot f + 2 and in RESYNC from f + 4, and three more cuts from f + 6
    take it from RESYNC to DOWN at f + 8 and back to RESYNC at f + 10. Port 2 is degraded by header errors,
    then three cuts from slot g take it from DEGRADED to DOWN at g + 2 and to RESYNC at g + 4. Both ports
    are readmitted with no grant answered idle, and no other port changes state."""
    env = await start_env(dut, 6000)
    await env.bring_up(registers={"WINDOW": WINDOW_DEGRADES_AT_THREE})
    up_slot = env.slot
    nports = env.nports
    first = env.slot + FAULT_LEAD_SLOTS
    stop = first + 2 * WINDOW_PLACES + 4 * READMIT_WAIT_SLOTS
    env.set_load(uniform_rates(nports, LOAD), first, stop)
    planned = set()

    # Fail port 1, then cut its cells again in RESYNC
    resync_card = env.cards[RESYNC_PORT]
    fail_slot = first + TRIPLE_WARMUP_SLOTS
    refault_slot = fail_slot + RESYNC_REFAULT_SLOTS
    schedule_pattern(env, RESYNC_PORT, fail_slot, THREE_CUTS, planned)
    schedule_pattern(env, RESYNC_PORT, refault_slot, THREE_CUTS, planned)

    # Degrade port 2 with header errors, then cut three of its cells
    for index in range(DEGRADE_ERRORS):
        schedule_pattern(env, DEGRADE_PORT, first + DEGRADE_ERROR_SPACING_SLOTS * (index + 1), ((0, *HEADER),), planned)
    degrade_card = env.cards[DEGRADE_PORT]
    deadline = first + 2 * WINDOW_PLACES + TRIPLE_WARMUP_SLOTS
    while degrade_card.fence_state != crc.FENCE_DEGRADED:
        if env.slot > deadline:
            env.fail(f"slot {env.slot}: port {DEGRADE_PORT} not DEGRADED after {DEGRADE_ERRORS} header errors, "
                     f"history {history_from(degrade_card, up_slot)}")
        await env.wait_slots(1)
    degrade_slot = env.slot + FAULT_LEAD_SLOTS
    schedule_pattern(env, DEGRADE_PORT, degrade_slot, THREE_CUTS, planned)
    await env.wait_slot(degrade_slot + READMIT_WAIT_SLOTS)
    check_planned(env, planned)

    # Check both ports' transitions and readmission
    wrong = []
    expected = [(fail_slot + 2, "DOWN"), (fail_slot + 4, "RESYNC"), (refault_slot + 2, "DOWN"), (refault_slot + 4, "RESYNC")]
    seen = history_from(resync_card, fail_slot)
    if seen[:4] != expected:
        wrong.append(f"port {RESYNC_PORT}: fence history {seen[:6]}, expected {expected} then UP")
    else:
        resync_slot, readmit_slot = check_readmission(env, RESYNC_PORT, refault_slot)
        check_port_isolated(env, RESYNC_PORT, fail_slot, "headers", readmit_slot)
        env.log.info(f"port {RESYNC_PORT}: {seen[:4]}, UP at {readmit_slot}")
    expected = [(degrade_slot + 2, "DOWN"), (degrade_slot + 4, "RESYNC")]
    seen = history_from(degrade_card, degrade_slot)
    if seen[:2] != expected:
        wrong.append(f"port {DEGRADE_PORT}: fence history {seen[:4]}, expected {expected} then UP")
    else:
        resync_slot, readmit_slot = check_readmission(env, DEGRADE_PORT, degrade_slot)
        check_port_isolated(env, DEGRADE_PORT, degrade_slot, "headers", readmit_slot)
        env.log.info(f"port {DEGRADE_PORT}: DEGRADED before slot {degrade_slot}, {seen[:2]}, UP at {readmit_slot}")
    for card in env.cards:
        if card.port not in (RESYNC_PORT, DEGRADE_PORT) and history_from(card, up_slot + 1):
            wrong.append(f"port {card.port}: fence history {history_from(card, up_slot + 1)} with no fault of its own")
    if wrong:
        env.fail(f"slot {env.slot}: " + "; ".join(wrong))
    env.stop_load(env.slot)
    await env.drain()
    await env.check_accounting(allow_fabric_drops=True)


class PinRecord:
    """Receive pins of every port in slots first .. last-1, as read at the top's ports."""

    def __init__(self, env, first_slot, last_slot):
        self.env = env
        self.first_slot = first_slot
        self.last_slot = last_slot
        self.samples = []
        self.task = cocotb.start_soon(self._record())

    @property
    def slots(self):
        return self.last_slot - self.first_slot

    async def _record(self):
        env = self.env
        dut = env.dut
        await env.wait_slot(self.first_slot - 1)
        await ReadOnly()
        while env.cycle < crc.CELL_WORDS * self.last_slot:
            if env.cycle >= crc.CELL_WORDS * self.first_slot:
                self.samples.append((
                    env.cycle,
                    int(dut.pcs_rx_valid.value),
                    int(dut.pcs_rx_sop.value),
                    int(dut.pcs_rx_error.value),
                    int(dut.pcs_rx_link_up.value),
                    int(dut.pcs_rx_data.value),
                ))
            await FallingEdge(dut.clk)
            await ReadOnly()

    def stream(self, port):
        """PinStream of `port`, whose cycle 0 is cycle 4 * first_slot."""
        first_cycle = crc.CELL_WORDS * self.first_slot
        cycles = [sample[0] for sample in self.samples]
        if cycles != list(range(first_cycle, first_cycle + crc.CELL_WORDS * self.slots)):
            self.env.fail(f"pin record of slots {self.first_slot} to {self.last_slot - 1} holds cycles "
                          f"{cycles[:2]} .. {cycles[-2:]}, {len(cycles)} in all")
        stream = PinStream(len(cycles))
        shift = 8 * crc.WORD_BYTES * port
        mask = (1 << 8 * crc.WORD_BYTES) - 1
        for index, (_, valid, sop, error, link_up, data) in enumerate(self.samples):
            stream.valid[index] = valid >> port & 1
            stream.sop[index] = sop >> port & 1
            stream.error[index] = error >> port & 1
            stream.link_up[index] = link_up >> port & 1
            stream.data[index] = data >> shift & mask
        return stream


def model_fence_events(record, port):
    """DOWN and RESYNC transitions of `port` as [(slot, state name)], from the fence table applied to the link
    status that the receive reference model gives for the recorded pins. The port is scheduled when the record
    begins, and its admin enable stays set."""
    model = LinkRxModel(record.stream(port))
    events = []
    down = False
    good_before = False
    for index in range(MODEL_SETTLE_SLOTS, record.slots):
        link = model.expect[index].link
        lost = not link >> LINK_UP & 1 or link >> LINK_FRAMING_LOST & 1 or link >> LINK_HEADER_LOST & 1
        good = bool(link >> LINK_GOOD_HEADER & 1)
        slot = record.first_slot + index
        if not down and lost:
            events.append((slot, "DOWN"))
            down = True
        elif down and not lost and good and good_before:
            events.append((slot, "RESYNC"))
            down = False
        good_before = good
    return events


def seen_fence_events(card, first_slot, last_slot):
    """DOWN and RESYNC transitions that the downlink headers of `card` showed in tx slots first .. last-1."""
    return [(slot, crc.FENCE_NAMES[state]) for slot, state in card.fence_history
            if first_slot <= slot < last_slot and state in (crc.FENCE_DOWN, crc.FENCE_RESYNC)]


def describe(symbols):
    """Pattern symbols, with a long run of one symbol or of one pair shortened."""
    if len(symbols) > 8 and len(set(symbols)) == 1:
        return f"{symbols[0]} x {len(symbols)}"
    if len(symbols) > 8 and symbols == (symbols[:2] * len(symbols))[:len(symbols)]:
        return f"{symbols[:4]}... ({len(symbols)} slots)"
    return symbols


def ports_of_phase(env, phase):
    return [pcs.port for pcs in env.pcs if pcs.phase == phase]


def check_link_patterns(env, record, plan):
    """Check every port against the receive model and the patterns of `plan`, [(port, slot, symbols, DOWN slot
    offset or None)]: the model's DOWN slots are those the patterns give, the downlink headers show the model's
    DOWN and RESYNC transitions and nothing else, and every DOWN leads to readmission with the port out of
    every matching in between."""
    first_slot = record.first_slot + MODEL_SETTLE_SLOTS
    spacing = LINK_PATTERN_SPACING_SLOTS[env.nports]
    starts = sorted(slot for _, slot, _, _ in plan)
    wrong = []
    downs = []

    # Compare the transitions of every port before any readmission check stops the test
    for port in range(env.nports):
        card = env.cards[port]
        patterns = [(slot, describe(symbols)) for planned_port, slot, symbols, _ in plan if planned_port == port]
        planned_down = sorted(slot + down for planned_port, slot, _, down in plan
                              if planned_port == port and down is not None)
        expected = model_fence_events(record, port)
        model_down = [slot for slot, name in expected if name == "DOWN"]
        if model_down != planned_down:
            wrong.append(f"port {port} phase {env.pcs[port].phase}: the receive model gives DOWN in slots {model_down}, "
                         f"the patterns {planned_down} (patterns {patterns})")
            continue
        seen = seen_fence_events(card, first_slot, record.last_slot)
        degraded = [slot for slot, state in card.fence_history if slot >= first_slot and state == crc.FENCE_DEGRADED]
        if seen != expected or degraded:
            near = [(slot, symbols) for slot, symbols in patterns
                    if any(abs(slot - event_slot) < spacing for event_slot, _ in seen + expected)]
            wrong.append(f"port {port} phase {env.pcs[port].phase}: downlink headers show {seen}"
                         f"{f' and DEGRADED in {degraded}' if degraded else ''}, expected {expected}; patterns "
                         f"(first slot, symbols) {near[:4]}")
            continue
        downs += [(port, slot) for slot, name in expected if name == "DOWN"]
    if wrong:
        env.fail(f"slot {env.slot}: " + "; ".join(wrong))

    # Check readmission and isolation after each DOWN
    for port, slot in downs:
        resync_slot, up_slot = check_readmitted(env, port, slot, starts, record.last_slot)
        check_port_isolated(env, port, slot - RUN_TO_DOWN_SLOTS, "headers", up_slot)
        env.log.info(f"port {port} phase {env.pcs[port].phase}: DOWN at tx slot {slot}, RESYNC at {resync_slot}, "
                     f"UP at {up_slot}")


def check_readmitted(env, port, down_slot, starts, last_slot):
    """After `down_slot` the port shows RESYNC then UP, UP only once every one of its VOQs was reported in a good
    header since RESYNC, and no grant to or from it is answered idle from UP until the next pattern starts.
    Later grants are left out, because a data cell lost in a later pattern leaves its VOQ's estimate one high
    until the next report, and a grant on that excess is answered idle."""
    history = [(slot, state) for slot, state in env.cards[port].fence_history if slot > down_slot]
    states = [state for _, state in history]
    if states[:2] != [crc.FENCE_RESYNC, crc.FENCE_UP]:
        env.fail(f"port {port}: fence history after DOWN at tx slot {down_slot}: {history[:4]}, expected RESYNC then UP")
    resync_slot, up_slot = history[0][0], history[1][0]
    until_slot = min([start for start in starts if start > up_slot] + [last_slot])

    # Check the reports between RESYNC and UP
    destroying = (*HEADER_DESTROYING, LINK_CUT)
    destroyed = {injection.slot for injection in env.pcs[port].injections if injection.kind in destroying}
    reported = {voq for slot, voqs in env.cards[port].report_log
                if resync_slot <= slot < up_slot and slot not in destroyed for voq in voqs}
    missing = sorted({(output, cls) for output in range(env.nports) for cls in range(2)} - reported)
    if missing:
        env.fail(f"port {port}: RESYNC at tx slot {resync_slot}, UP at {up_slot} before VOQs {missing[:8]} were "
                 f"reported in a good header since RESYNC")

    # Check the answers to grants issued after UP
    answered = 0
    for card in env.cards:
        for answer in card.answers:
            grant = answer.grant
            if grant.tx_slot is None or not up_slot <= grant.tx_slot < until_slot:
                continue
            if card.port != port and grant.port != port:
                continue
            answered += 1
            if answer.empty:
                env.fail(f"tx slot {grant.tx_slot}: grant {card.port} -> ({grant.port}, {grant.cls}) after "
                         f"readmission of port {port} at {up_slot} found the VOQ empty")
    if not answered:
        env.fail(f"port {port}: no grant to or from it in tx slots {up_slot} to {until_slot - 1} after readmission")
    return resync_slot, up_slot


def check_framing_counts(env, counters):
    """FRAMING_ERRORS counts the framing cuts alone, as a cut by the link is no framing error."""
    for pcs in env.pcs:
        expected = len(pcs.injected(FRAMING_GAP)) + 2 * len(pcs.injected(FRAMING_SOP))
        seen = counters[pcs.port]["FRAMING_ERRORS"]
        if seen != expected:
            env.fail(f"port {pcs.port}: FRAMING_ERRORS {seen}, expected {expected} for the framing cuts, with "
                     f"{len(pcs.injected(LINK_CUT))} link cuts that count none")


def pause_arrivals(card, first_slot, last_slot):
    """Offer no cell to `card` in slots first .. last-1 and keep its later arrivals."""
    low = max(0, first_slot - card.arrival_first_slot)
    high = max(0, last_slot - card.arrival_first_slot)
    card.arrival_voq[low:high] = -1


async def link_run(dut, plan_patterns, spacing_slots, watchdog_slots, stop_arrivals=False, faults=True,
                   pause=False):
    """Bring every port UP, run load 0.8 uniform over both classes and place the patterns that `plan_patterns`
    chooses from the first slot on, with the pins recorded. The last pattern is followed by `spacing_slots`
    (None for the serial spacing) and the tail. With `stop_arrivals`, a port's arrivals stop at the first slot
    of its pattern, and with `pause` they stop for the slots of its pattern alone. Without `faults` the
    arrivals stop as planned but no pattern is placed and no pin is recorded. Returns the env, the plan, the
    pin record and the planned faults."""
    env = await start_env(dut, watchdog_slots)
    await env.bring_up(registers={"WINDOW": WINDOW_NEVER_DEGRADES})
    spacing_slots = spacing_slots or LINK_PATTERN_SPACING_SLOTS[env.nports]
    first = env.slot + FAULT_LEAD_SLOTS
    plan, last_pattern_slot = plan_patterns(env, first + TRIPLE_WARMUP_SLOTS)
    stop = last_pattern_slot + spacing_slots + LINK_TAIL_SLOTS
    record = PinRecord(env, first, stop) if faults else None
    env.set_load(uniform_rates(env.nports, LOAD, LINK_LOAD_LOW_FRACTION), first, stop)
    if stop_arrivals:
        for port, slot, _, _ in plan:
            env.cards[port].stop_traffic(slot)
    if pause:
        for port, slot, symbols, _ in plan:
            pause_arrivals(env.cards[port], slot, slot + len(symbols))
    planned = set()
    if faults:
        for port, slot, symbols, _ in plan:
            schedule_pattern(env, port, slot, pattern_from(symbols), planned)
    env.log.info(f"slot {env.slot}: {len(plan)} patterns on ports {sorted({port for port, *_ in plan})} from slot "
                 f"{first + TRIPLE_WARMUP_SLOTS} to {last_pattern_slot}"
                 + (f", pins recorded to slot {stop}" if faults else ", placed without faults"))
    await env.wait_slot(stop)
    if faults:
        await record.task
    return env, plan, record, planned


async def run_link_patterns(dut, plan_patterns, spacing_slots, watchdog_slots, stop_arrivals=False):
    """Run the patterns of `plan_patterns` as `link_run` does, and check the fence transitions, readmission,
    counters and cells."""
    env, plan, record, planned = await link_run(dut, plan_patterns, spacing_slots, watchdog_slots, stop_arrivals)
    check_planned(env, planned)
    check_link_patterns(env, record, plan)
    await env.drain()
    counters = await env.check_accounting(allow_fabric_drops=True)
    check_framing_counts(env, counters)
    downs = sum(1 for *_, down in plan if down is not None)
    env.log.info(f"slot {env.slot}: {len(plan)} patterns, {downs} of them taking their port DOWN, as expected")
    return env


@cocotb.test()
async def link_cuts_in_pairs_stay_up(dut):
    """Load 0.8 uniform over both classes and, every 24 slots on every port, a run of two lost headers made with
    link drops that cut a cell before its slot (word 1 at phases 1 to 3), framing cuts, header errors and slots
    with no cell, or such runs broken by a whole cell or by a cell that a link drop cut after its slot began
    (word 2 or 3 at phase 0, word 3 at phase 1). The receive model sees no DOWN condition, no port leaves UP,
    FRAMING_ERRORS counts the framing cuts alone and every cell is delivered once or counted."""

    def plan_patterns(env, first):
        plan = []
        rounds = LINK_PAIR_ROUNDS[env.nports]
        for port, pcs in enumerate(env.pcs):
            choices = LINK_PAIRS if pcs.phase in EARLY_LINK_PHASES else ()
            choices += LATE_LINK_PAIRS.get(pcs.phase, ())
            for index in range(rounds):
                symbols = choices[(index + port) % len(choices)]
                plan.append((port, first + port % 8 + LINK_PAIR_SPACING_SLOTS * index, symbols, None))
        return plan, first + LINK_PAIR_SPACING_SLOTS * rounds

    await run_link_patterns(dut, plan_patterns, LINK_PAIR_SPACING_SLOTS, 4000)


def serial_plan(env, first, entries):
    """One pattern at a time, each on the next port of its phase: [(port, slot, symbols, DOWN offset)]."""
    plan = []
    turn = {}
    for index, (phase, symbols, down) in enumerate(entries):
        ports = ports_of_phase(env, phase)
        port = ports[turn.get(phase, 0) % len(ports)]
        turn[phase] = turn.get(phase, 0) + 1
        plan.append((port, first + LINK_PATTERN_SPACING_SLOTS[env.nports] * index, symbols, down))
    return plan, plan[-1][1]


@cocotb.test()
async def link_cuts_in_three_take_port_down(dut):
    """Load 0.8 uniform over both classes, and one port at a time loses three headers in a row to link drops
    that cut a cell before its slot, framing cuts and header errors, in every order with at least one link
    drop, at phases 1 to 3. A slot with no cell inside the run adds one to it, and a cell cut late by a link
    drop (phases 0 and 1) clears it with its good header. The port goes DOWN in the slot of the third lost
    header and the downlink headers show the DOWN and RESYNC transitions that the receive model gives, then the
    port leaves every matching within 8 slots and is readmitted after its VOQs were reported, with no grant
    answered idle. No other port changes state."""
    entries = [(EARLY_LINK_PHASES[index % 3], symbols, down)
               for index, (symbols, down) in enumerate(LINK_TRIPLES + LINK_RUNS_WITH_GAPS)]
    entries += LINK_RUNS_CLEARED_LATE
    await run_link_patterns(dut, lambda env, first: serial_plan(env, first, entries), None, 8000)


@cocotb.test()
async def link_drop_at_boundary_takes_port_down(dut):
    """Load 0.8 uniform over both classes, and one port at a time has pcs_rx_link_up low in cycle 4s - 1 of slot
    s alone, at every phase: alone, after one lost header and after two. At phases 0 to 2 the drop cuts a word
    of the cell of slot s, and at phase 3 it falls on word 0 of the next cell, which is lost. The port goes DOWN
    in slot s by the link rule and the downlink headers show the DOWN and RESYNC transitions that the receive
    model gives, with readmission as after three lost headers."""
    await run_link_patterns(dut, lambda env, first: serial_plan(env, first, LINK_BOUNDARY_PATTERNS), None, 6000)


@cocotb.test()
async def late_cut_then_no_cell(dut):
    """Load 0.8 uniform over both classes, and one port at a time at phases 0 and 1 sends a cell cut after its
    slot began, by a link drop or a framing error, with a good header, then no cell in the next slot, then three
    lost headers. The late cut ends in the first cycles of the slot with no cell, but its cell entered its own
    slot and cleared the run there. The slot with no cell then adds one to the run, so the second lost header
    after it takes the port DOWN, one slot later than if the late cut had counted as a lost header of its own
    slot. The downlink headers show the DOWN and RESYNC transitions that the receive model gives."""
    await run_link_patterns(dut, lambda env, first: serial_plan(env, first, LATE_CUT_THEN_NO_CELL), None, 3000)


@cocotb.test()
async def link_drop_on_every_cell_takes_port_down(dut):
    """Load 0.8 uniform over both classes. From slot f one port's arrivals stop and a link drop on word 1 cuts
    every cell it sends for 60 to 120 slots, then its cells are whole again, on one port of each phase in turn.
    At phases 1 to 3 every cell is cut before its slot and the port goes DOWN at f + 2. At phase 0 word 1 is
    in cycle 4s - 1, so the port goes DOWN at f by the link rule. The port leaves every matching within 8 slots
    and is readmitted after every one of its VOQs was reported since RESYNC, with no grant answered idle."""
    rng = np.random.default_rng(int(os.environ.get("CHX_TEST_SEED", "1")) * 31 + 9)

    def plan_patterns(env, first):
        plan = []
        slot = first
        for port in EVERY_CELL_PORTS:
            length = int(rng.integers(EVERY_CELL_SLOTS[0], EVERY_CELL_SLOTS[1] + 1))
            down = 2 if env.pcs[port].phase in EARLY_LINK_PHASES else 0
            plan.append((port, slot, "L" * length, down))
            slot += length + EVERY_CELL_GAP_SLOTS
        return plan, slot - EVERY_CELL_GAP_SLOTS

    await run_link_patterns(dut, plan_patterns, EVERY_CELL_GAP_SLOTS, 8000, stop_arrivals=True)


def alternating_plan(env, first):
    """Eight patterns, one port at a time: header errors in every other slot and no cell in the slots
    between, for 60 to 120 slots, at card phases 0 to 3 and first with a header error, then first with a
    slot without a cell. The lengths depend on the seed alone, so a run without faults gets the same plan."""
    rng = np.random.default_rng(int(os.environ.get("CHX_TEST_SEED", "1")) * 31 + 13)
    plan = []
    slot = first
    for index in range(len(ALTERNATING_FIRST) * CARD_PHASES):
        phase = index % CARD_PHASES
        start = ALTERNATING_FIRST[index // CARD_PHASES]
        other = "S" if start == "H" else "H"
        spread = index * env.nports // (len(ALTERNATING_FIRST) * CARD_PHASES)
        port = spread - spread % CARD_PHASES + phase
        if env.pcs[port].phase != phase:
            env.fail(f"port {port}: card phase {env.pcs[port].phase}, the plan needs {phase}")
        length = int(rng.integers(ALTERNATING_SLOTS[0], ALTERNATING_SLOTS[1] + 1))
        plan.append((port, slot, ((start + other) * length)[:length], ALTERNATING_DOWN_SLOTS))
        slot += length + ALTERNATING_GAP_SLOTS
    return plan, slot - ALTERNATING_GAP_SLOTS


def history_after_up(card):
    """Fence transitions that the downlink headers of `card` showed after its first UP."""
    states = [state for _, state in card.fence_history]
    if crc.FENCE_UP not in states:
        return [(slot, crc.FENCE_NAMES[state]) for slot, state in card.fence_history]
    return [(slot, crc.FENCE_NAMES[state]) for slot, state in card.fence_history[states.index(crc.FENCE_UP) + 1:]]


def first_state(card, since_slot, state):
    """Tx slot of the first downlink header at or after `since_slot` that showed `state`, or None."""
    return next((slot for slot, seen in card.fence_history if slot >= since_slot and seen == state), None)


def isolation_figures(env, port, first_slot, last_slot):
    """Last slot in first .. last-1 in which a matching counted, a grant was sent or a data cell moved with
    `port` on either side, each None when there was none. A matching counts from one slot after its delivery
    to commit, as check_port_isolated counts it."""
    matchings = [(record.cycle - TRACE_AFTER_DELIVERY_CYCLES + SLOT_CYCLES) // SLOT_CYCLES for record in env.trace
                 if port in record.match or port in record.match.values()
                 or port in record.grants or port in (output for output, _ in record.grants.values())]
    grants = [grant.tx_slot for card in env.cards for grant in card.grant_log
              if card.port == port or grant.port == port]
    cells = [cell.tx_slot for card in env.cards for cell in card.received.values()
             if card.port == port or cell.source == port]

    def last(slots):
        inside = [slot for slot in slots if first_slot <= slot < last_slot]
        return max(inside) if inside else None

    return last(matchings), last(grants), last(cells)


def format_figures(figures):
    """Figures of one pattern, slots given from f."""
    counts = ("others' cells", "without faults")
    return ", ".join(f"{name} {value}" if name in counts or value is None else f"{name} f + {value}"
                     for name, value in figures.items())


def check_alternating_pattern(env, port, fail_slot, length, clean_carried):
    """Check the DOWN slot, the isolation bounds, readmission and the other ports' cells of the pattern of
    `port` from `fail_slot`, and return (figures, problems)."""
    card = env.cards[port]
    restore_slot = fail_slot + length
    down_slot = first_state(card, fail_slot, crc.FENCE_DOWN)
    resync_slot = first_state(card, restore_slot, crc.FENCE_RESYNC)
    up_slot = first_state(card, restore_slot, crc.FENCE_UP)
    until_slot = up_slot if up_slot is not None else restore_slot + ALTERNATING_GAP_SLOTS
    last_matching, last_grant, last_cell = isolation_figures(env, port, fail_slot, until_slot)
    carried = carried_between_others(env, port, fail_slot, restore_slot)

    def offset(slot):
        return None if slot is None else slot - fail_slot

    figures = {"DOWN": offset(down_slot), "last matching": offset(last_matching), "last grant": offset(last_grant),
               "last cell": offset(last_cell), "RESYNC": offset(resync_slot), "UP": offset(up_slot),
               "others' cells": carried, "without faults": clean_carried}
    bounds = (("last matching", LAST_MATCHING_SLOTS[env.nports]), ("last grant", LAST_GRANT_SLOTS),
              ("last cell", LAST_CELL_SLOTS))
    problems = []
    if figures["DOWN"] != ALTERNATING_DOWN_SLOTS:
        problems.append(f"DOWN at f + {figures['DOWN']}, expected f + {ALTERNATING_DOWN_SLOTS}")
    left_down = [(slot, crc.FENCE_NAMES[state]) for slot, state in card.fence_history
                 if down_slot is not None and down_slot < slot < restore_slot + RESYNC_AFTER_SLOTS]
    if left_down:
        problems.append(f"left DOWN during the pattern: {left_down[:4]}")
    for name, bound in bounds:
        if figures[name] is not None and figures[name] > bound:
            problems.append(f"{name} at f + {figures[name]}, expected at most f + {bound}")
    if figures["RESYNC"] != length + RESYNC_AFTER_SLOTS:
        problems.append(f"RESYNC at f + {figures['RESYNC']}, expected f + {length + RESYNC_AFTER_SLOTS}, one slot "
                        f"after the first whole cell")
    round_slots = report_round(env.nports) + REPORT_B_SLOTS
    if up_slot is None or resync_slot is None or up_slot - resync_slot > round_slots:
        problems.append(f"UP at f + {figures['UP']}, expected within {round_slots} slots of RESYNC")
    if carried < (1.0 - OTHER_PORTS_LOSS) * clean_carried:
        problems.append(f"the other ports carried {carried} cells in slots f to f + {length - 1}, {clean_carried} "
                        f"without faults: above {OTHER_PORTS_LOSS:.0%} loss")
    return figures, problems


@cocotb.test()
async def bad_headers_between_empty_slots_take_port_down(dut):
    """Use case 3 with the run of lost headers. Load 0.8 uniform over both classes at L = 8. From slot f one
    port's arrivals stop, and its card sends a cell with a bad CRC-16 in every other slot and no cell in the
    slots between, for 60 to 120 slots, then whole cells again, and its arrivals resume. One port of each card
    phase takes its turn with a header error first, then one of each phase with a slot without a cell first.
    Every slot without a good header adds one to the run, so the port is DOWN from tx slot f + 2 as the receive
    model gives. It is
    granted for the last time in tx slot f + 2, no data cell moves to or from it after tx slot f + 3, no
    matching names it after f + 7 (f + 8 at 32 ports), and the other ports carry at least 99% of the cells of
    a run with the same arrivals and no faults. RESYNC follows the first two whole cells and UP comes within a
    report round, with no grant to or from the port answered empty. Every cell is delivered once or counted."""
    clean, clean_plan, _, _ = await link_run(dut, alternating_plan, ALTERNATING_GAP_SLOTS, 8000, faults=False,
                                             pause=True)
    clean_carried = [carried_between_others(clean, port, slot, slot + len(symbols))
                     for port, slot, symbols, _ in clean_plan]
    moved = [(card.port, after_up) for card in clean.cards if (after_up := history_after_up(card))]
    clean.stop()
    env, plan, record, planned = await link_run(dut, alternating_plan, ALTERNATING_GAP_SLOTS, 8000, pause=True)
    problems = []
    if moved:
        problems.append(f"without faults, ports changed state after bring-up: {moved[:4]}")
    def shape(patterns):
        return [(port, len(symbols)) for port, _, symbols, _ in patterns]

    if shape(plan) != shape(clean_plan):
        problems.append(f"the run without faults had the plan (port, slots) {shape(clean_plan)}, this run "
                        f"{shape(plan)}")

    # Report each pattern's figures before any check stops the test
    for (port, slot, symbols, _), carried in zip(plan, clean_carried):
        figures, found = check_alternating_pattern(env, port, slot, len(symbols), carried)
        where = f"port {port} phase {env.pcs[port].phase} {describe(symbols)} from slot f = {slot}"
        env.log.info(f"{where}: {format_figures(figures)}")
        problems += [f"{where}: {problem}" for problem in found]

    # Check against the receive model, then every cell and counter
    for check, arguments in ((check_planned, (env, planned)), (check_link_patterns, (env, record, plan))):
        try:
            check(*arguments)
        except AssertionError as error:
            problems.append(str(error))
    await env.drain()
    try:
        counters = await env.check_accounting(allow_fabric_drops=True)
        check_framing_counts(env, counters)
    except AssertionError as error:
        problems.append(str(error))
    if problems:
        env.fail(f"{len(problems)} checks failed: " + "; ".join(problems))
    env.log.info(f"slot {env.slot}: {len(plan)} alternating patterns, each taking its port DOWN at f + 2, as expected")


@cocotb.test()
async def empty_slot_between_good_headers(dut):
    """Load 0.8 uniform over both classes. Every 24 slots on every port, one slot without a cell between whole
    cells, or two such slots with one whole cell between them. The run of lost headers never reaches three, so
    no port goes DOWN. Then on every port in turn two lost headers (cut cells, header errors, and link drops on
    word 1 at phases 1 to 3) and one slot without a cell, which takes the port DOWN in that slot's tx slot, as
    the receive model gives, with readmission as after three lost headers."""

    def plan_patterns(env, first):
        plan = []
        rounds = SINGLE_EMPTY_ROUNDS[env.nports]
        for port in range(env.nports):
            for index in range(rounds):
                symbols = SINGLE_EMPTY_PATTERNS[(index + port) % len(SINGLE_EMPTY_PATTERNS)]
                slot = first + 3 * port % SINGLE_EMPTY_SPACING_SLOTS + SINGLE_EMPTY_SPACING_SLOTS * index
                plan.append((port, slot, symbols, None))
        spacing = LINK_PATTERN_SPACING_SLOTS[env.nports]
        serial_first = first + SINGLE_EMPTY_SPACING_SLOTS * rounds + spacing
        for port, pcs in enumerate(env.pcs):
            choices = TWO_LOST_THEN_EMPTY + (EARLY_TWO_LOST_THEN_EMPTY if pcs.phase in EARLY_LINK_PHASES else ())
            symbols = choices[(port + port // CARD_PHASES) % len(choices)]
            plan.append((port, serial_first + spacing * port, symbols, TWO_LOST_THEN_EMPTY_DOWN_SLOTS))
        return plan, plan[-1][1]

    await run_link_patterns(dut, plan_patterns, None, 8000)


@pytest.mark.parametrize(
    ("nports", "testcase"),
    cases(
        [
            "rates_of_bad_links_stay_up",
            "two_lost_in_a_row_stay_up",
            "three_lost_in_a_row_take_port_down",
            "three_lost_in_resync_and_degraded",
            "link_cuts_in_pairs_stay_up",
            "link_cuts_in_three_take_port_down",
            "link_drop_at_boundary_takes_port_down",
            "link_drop_on_every_cell_takes_port_down",
            "late_cut_then_no_cell",
            "bad_headers_between_empty_slots_take_port_down",
            "empty_slot_between_good_headers",
        ],
        long_cases={
            (32, "rates_of_bad_links_stay_up"),
            (32, "two_lost_in_a_row_stay_up"),
            (32, "three_lost_in_a_row_take_port_down"),
            (32, "three_lost_in_resync_and_degraded"),
            (32, "link_cuts_in_pairs_stay_up"),
            (32, "link_cuts_in_three_take_port_down"),
            (32, "link_drop_at_boundary_takes_port_down"),
            (32, "link_drop_on_every_cell_takes_port_down"),
            (32, "late_cut_then_no_cell"),
            (32, "bad_headers_between_empty_slots_take_port_down"),
            (32, "empty_slot_between_good_headers"),
        },
    ),
)
def test_top_down_rule(nports, testcase):
    run_top(__file__, nports, testcase)
