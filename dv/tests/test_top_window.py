"""Top-level error window and degraded mark tests."""

import os

import cocotb
import numpy as np
import pytest

from tb import crc
from tb.env import Env
from tb.pcs import FRAMING_SOP, HEADER_BIT, LINK_CUT, PAYLOAD_BIT
from tb.top_run import run_top

WINDOW_PLACES = 1024
DEGRADE_SHIFT = 0
CLEAR_SHIFT = 16
MARK_LOAD = 1.0
MARK_BACKLOG = 100
# Late enough that every input answers grants with data cells
MARK_ERROR_DELAY_SLOTS = 60
HEADER_ERROR_DELAY_SLOTS = 20
# Cells entering in these slots, relative to a transition slot, must all be seen
MARK_BOUNDARY = (-2, -1, 0, 1)
STRAY_FAULTS = 8
STRAY_FIRST_SLOTS = 150
STRAY_SPACING_SLOTS = 60
STRAY_FRAMING_ERRORS = 2
# A fault is scheduled at least this far ahead of the cell it hits
STRAY_LEAD_SLOTS = 4
# Every boundary wait allows one window and this margin for the start of the first window
STATE_SLACK_SLOTS = 40
LINK_CUTS = 8
# Word under the link drop per card phase: before the slot at card phases 1 to 3 and after it began at
# card phase 0, where word 1 is in cycle 4s - 1 and a drop there takes the port DOWN
LINK_CUT_WORDS = {0: 2, 1: 1, 2: 1, 3: 1}


def window_register(degrade, clear):
    """WINDOW value for the two thresholds."""
    return degrade << DEGRADE_SHIFT | clear << CLEAR_SHIFT


async def start_env(dut, watchdog_slots):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")))
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def state_at(card, tx_slot):
    """The fence state that the card's downlink header of `tx_slot` carried."""
    state = None
    for slot, seen in card.fence_history:
        if slot > tx_slot:
            break
        state = seen
    return state


def transitions(card, since_slot):
    """(tx slot, state) of every change the card's downlink headers showed after `since_slot`."""
    return [(slot, state) for slot, state in card.fence_history if slot > since_slot]


async def wait_states(env, since, state):
    """Wait until every port of `since` ({port: tx slot}) has shown `state` after its own slot, at most one
    window and a margin later. Return {port: tx slot of the change}."""
    deadline = max(since.values()) + WINDOW_PLACES + STATE_SLACK_SLOTS
    while True:
        found = {}
        for port, since_slot in since.items():
            entered = [slot for slot, seen in transitions(env.cards[port], since_slot) if seen == state]
            if entered:
                found[port] = entered[0]
        if len(found) == len(since):
            return found
        if env.slot >= deadline:
            missing = {port: transitions(env.cards[port], since[port]) for port in since if port not in found}
            env.fail(f"slot {env.slot}: not {crc.FENCE_NAMES[state]} by slot {deadline}, changes seen {missing}")
        await env.wait_slots(1)


@cocotb.test()
async def degraded_mark_at_boundaries(dut):
    """Every input p sends one data cell a slot to output p + 1. With degrade threshold 1 and clear threshold
    0, one payload error makes the port DEGRADED at the end of its window and the next window, with no
    errors, returns it to UP. A cell that entered the crossbar in slot s carries the degraded mark exactly
    when its input was DEGRADED in cycle 4s + 4, which is the state in the input's downlink header of tx
    slot s. The cells that entered in the two slots on either side of both transitions are checked on
    every port."""
    env = await start_env(dut, 5 * WINDOW_PLACES)
    n = env.nports
    ports = list(range(n))
    await env.bring_up(registers={"WINDOW": window_register(1, 0)})
    up_slot = env.slot

    # Keep every input backlogged to the next output
    rates = np.zeros((n, n, 2))
    for port in ports:
        env.cards[port].add_cells((port + 1) % n, 0, MARK_BACKLOG, env.slot)
        rates[port, (port + 1) % n, 0] = MARK_LOAD
    first = env.slot + 1
    env.set_load(rates, first, first + 3 * WINDOW_PLACES)

    # Hit one data cell of every port with a payload error
    for port in ports:
        env.pcs[port].schedule(env.slot + MARK_ERROR_DELAY_SLOTS + port, PAYLOAD_BIT)
    degraded = await wait_states(env, {port: up_slot for port in ports}, crc.FENCE_DEGRADED)
    env.log.info(f"slot {env.slot}: DEGRADED from tx slots {degraded}")
    restored = await wait_states(env, degraded, crc.FENCE_UP)
    env.log.info(f"slot {env.slot}: UP again from tx slots {restored}")
    await env.wait_slots(env.latency + 8)
    env.stop_load(env.slot)
    await env.drain()
    await env.check_accounting()

    # Compare every mark with the input's state in cycle 4s + 4
    problems = []
    entered = {port: set() for port in ports}
    checked = 0
    for card in env.cards:
        for key, cell in card.received.items():
            slot = cell.tx_slot - 1
            state = state_at(env.cards[cell.source], slot)
            expected = int(state == crc.FENCE_DEGRADED)
            entered[cell.source].add(slot)
            checked += 1
            if key[0] != "corrupt" and env.cards[cell.source].sent[cell.seq].slot != slot:
                problems.append(f"input {cell.source} seq {cell.seq}: entered slot {env.cards[cell.source].sent[cell.seq].slot}, left tx slot {cell.tx_slot}")
            if cell.marks[0] != expected:
                name = crc.FENCE_NAMES.get(state, state)
                problems.append(
                    f"input {cell.source}: cell that entered slot {slot} has degraded mark {cell.marks[0]}, "
                    f"expected {expected} (input {name} in its downlink header of tx slot {slot})"
                )
    for port in ports:
        for boundary in (degraded[port], restored[port]):
            missing = [boundary + offset for offset in MARK_BOUNDARY if boundary + offset not in entered[port]]
            if missing:
                problems.append(f"input {port}: no cell forwarded from slots {missing}, around its transition at slot {boundary}")
    env.log.info(f"slot {env.slot}: {checked} degraded marks checked, {len(problems)} problems")
    if problems:
        env.fail(f"{len(problems)} problems, first: " + "; ".join(problems[:6]))


async def stray_window(env, since, state_after, threshold_note):
    """Put STRAY_FAULTS stray start-of-cell faults on idle cells inside the window that each port of
    `since` ({port: tx slot}) starts at its slot, then wait for every port to show `state_after`."""
    for port, since_slot in since.items():
        first = max(since_slot + STRAY_FIRST_SLOTS, env.slot + STRAY_LEAD_SLOTS)
        last = first + STRAY_SPACING_SLOTS * (STRAY_FAULTS - 1)
        if last > since_slot + WINDOW_PLACES - STATE_SLACK_SLOTS:
            env.fail(f"slot {env.slot} port {port}: window from slot {since_slot} leaves no room for faults up to slot {last}")
        for index in range(STRAY_FAULTS):
            env.pcs[port].schedule(first + STRAY_SPACING_SLOTS * index, FRAMING_SOP)
    env.log.info(
        f"slot {env.slot}: {STRAY_FAULTS} stray start-of-cell faults per port, {STRAY_FIRST_SLOTS} slots after "
        f"{since}, every port must go {crc.FENCE_NAMES[state_after]} ({threshold_note})"
    )
    return await wait_states(env, since, state_after)


@cocotb.test()
async def window_places_with_framing_errors(dut):
    """With idle traffic, a start-of-cell on word 2 of an idle cell cuts that cell and the two words it
    opens are cut by the next cell's start-of-cell, which enters good. Each fault ends two framing errors,
    so a window with eight faults holds exactly 16 errored places, whether the two errors end in one slot
    (which shares a place with that slot's cell and adds one place) or in two.

    One header error makes every port DEGRADED (degrade threshold 1 at first). The next window holds eight
    faults and must end with UP (clear threshold 16, degrade threshold 1,023), and the one after holds eight
    more and must end with DEGRADED (degrade threshold 16, clear threshold 15). A window without framing errors has 1,024 slots, and one with eight
    faults 1,016 to 1,024, which the last, clean window and the two fault windows measure. FRAMING_ERRORS
    must count two per fault."""
    env = await start_env(dut, 6 * WINDOW_PLACES)
    n = env.nports
    ports = list(range(n))
    errored = STRAY_FRAMING_ERRORS * STRAY_FAULTS
    await env.bring_up(registers={"WINDOW": window_register(1, errored)})
    up_slot = env.slot

    # Find a window end on every port with one header error
    for port in ports:
        env.pcs[port].schedule(env.slot + HEADER_ERROR_DELAY_SLOTS + port, HEADER_BIT)
    degraded = await wait_states(env, {port: up_slot for port in ports}, crc.FENCE_DEGRADED)
    env.log.info(f"slot {env.slot}: DEGRADED from tx slots {degraded}")
    # Keep the degrade threshold out of reach while the ports are DEGRADED, because a count that meets both
    # thresholds keeps a DEGRADED port DEGRADED
    await env.configure(registers={"WINDOW": window_register(WINDOW_PLACES - 1, errored)})

    # Run two fault windows and one clean window
    restored = await stray_window(env, degraded, crc.FENCE_UP, f"{errored} errored places, clear threshold {errored}")
    env.log.info(f"slot {env.slot}: UP from tx slots {restored}")
    await env.configure(registers={"WINDOW": window_register(errored, errored - 1)})
    again = await stray_window(env, restored, crc.FENCE_DEGRADED, f"{errored} errored places, degrade threshold {errored}")
    env.log.info(f"slot {env.slot}: DEGRADED again from tx slots {again}")
    clean = await wait_states(env, again, crc.FENCE_UP)
    env.log.info(f"slot {env.slot}: UP after the clean window from tx slots {clean}")

    # Check the window lengths and the path through the states
    problems = []
    shortest = WINDOW_PLACES - STRAY_FAULTS
    for port in ports:
        lengths = (restored[port] - degraded[port], again[port] - restored[port], clean[port] - again[port])
        if not shortest <= lengths[0] <= WINDOW_PLACES or not shortest <= lengths[1] <= WINDOW_PLACES:
            problems.append(f"port {port}: fault windows of {lengths[:2]} slots, expected {shortest} to {WINDOW_PLACES}")
        if lengths[2] != WINDOW_PLACES:
            problems.append(f"port {port}: clean window of {lengths[2]} slots, expected {WINDOW_PLACES}")
        path = [state for _, state in transitions(env.cards[port], up_slot)]
        expected = [crc.FENCE_DEGRADED, crc.FENCE_UP, crc.FENCE_DEGRADED, crc.FENCE_UP]
        if path != expected:
            problems.append(f"port {port}: states {[crc.FENCE_NAMES[state] for state in path]} after UP, expected {[crc.FENCE_NAMES[state] for state in expected]}")
        env.log.info(f"port {port}: windows of {lengths} slots")

    # Check that every fault was injected in its window
    for port in ports:
        for window_start, window_end in ((degraded[port], restored[port]), (restored[port], again[port])):
            injected = env.pcs[port].injected(FRAMING_SOP, first_slot=window_start, last_slot=window_end)
            if len(injected) != STRAY_FAULTS:
                problems.append(f"port {port}: {len(injected)} stray start-of-cell faults between slots {window_start} and {window_end}, expected {STRAY_FAULTS}")

    # Check the framing and header counts
    counters = await env.read_counters(names=("FRAMING_ERRORS", "HEADER_ERRORS", "PAYLOAD_ERRORS"))
    for port, counts in counters.items():
        expected = {"FRAMING_ERRORS": 2 * errored, "HEADER_ERRORS": 1, "PAYLOAD_ERRORS": 0}
        if counts != expected:
            problems.append(f"port {port}: counters {counts}, expected {expected}")
    if problems:
        env.fail(f"{len(problems)} problems: " + "; ".join(problems))


def link_cut_window(env, since, first_slot):
    """Put LINK_CUTS link cuts on the idle cells of each port of `since` ({port: tx slot}) inside the window
    that starts at its slot, from `first_slot` on, spaced so that whole cells lie between them. Returns
    {port: cut slots}."""
    placed = {}
    for port, since_slot in since.items():
        first = max(since_slot + STRAY_FIRST_SLOTS, first_slot)
        slots = [first + STRAY_SPACING_SLOTS * index for index in range(LINK_CUTS)]
        if slots[-1] > since_slot + WINDOW_PLACES - STATE_SLACK_SLOTS:
            env.fail(f"slot {env.slot} port {port}: window from slot {since_slot} leaves no room for cuts up to slot {slots[-1]}")
        for slot in slots:
            env.pcs[port].schedule(slot, LINK_CUT, LINK_CUT_WORDS[env.pcs[port].phase])
        placed[port] = slots
    return placed


def early_cut_slots(env, port):
    """Slots of the link cuts of `port` that came before their cell's slot began, which discard the cell."""
    pcs = env.pcs[port]
    return [injection.slot for injection in pcs.injected(LINK_CUT)
            if pcs.word_cycle(injection.slot, injection.detail) < crc.CELL_WORDS * injection.slot]


async def read_cells_rx(env, ports):
    """(slot, CELLS_RX) of every port, each read from the first cycle of its own slot."""
    values = {}
    for port in ports:
        await env.wait_slots(1)
        values[port] = (env.slot, await env.apb.read_reg("CELLS_RX", port=port, aligned=True))
    return values


@cocotb.test()
async def window_places_with_link_cuts(dut):
    """With idle traffic, pcs_rx_link_up low in the cycle of one word cuts a cell with no framing error. At
    card phases 1 to 3 the drop is on word 1, before the cell's slot, so the cell is discarded and its slot
    takes no window place. At card phase 0 it is on word 2, after the slot has begun, so the idle cell takes
    its slot and an error-free place.

    With degrade threshold 1 and clear threshold 0, one header error makes every port DEGRADED. The next
    window holds eight cuts a port and must end with UP, 1,032 slots later at card phases 1 to 3 and 1,024 at
    card phase 0. The window after it holds eight more cuts and must leave every port UP. No port goes DOWN,
    FRAMING_ERRORS, PAYLOAD_ERRORS and PCS_ERRORS stay zero, HEADER_ERRORS counts the one header error, and
    CELLS_RX misses exactly the discarded cells."""
    env = await start_env(dut, 5 * WINDOW_PLACES)
    n = env.nports
    ports = list(range(n))
    await env.bring_up(registers={"WINDOW": window_register(1, 0)})
    up_slot = env.slot

    # Find a window end on every port with one header error
    for port in ports:
        env.pcs[port].schedule(env.slot + HEADER_ERROR_DELAY_SLOTS + port, HEADER_BIT)
    degraded = await wait_states(env, {port: up_slot for port in ports}, crc.FENCE_DEGRADED)
    env.log.info(f"slot {env.slot}: DEGRADED from tx slots {degraded}")
    first_rx = await read_cells_rx(env, ports)

    # Cut cells through the window that must end with UP
    cuts = link_cut_window(env, degraded, env.slot + STRAY_LEAD_SLOTS)
    env.log.info(f"slot {env.slot}: {LINK_CUTS} link cuts a port, words {LINK_CUT_WORDS} by card phase, in slots {cuts}")
    restored = await wait_states(env, degraded, crc.FENCE_UP)
    env.log.info(f"slot {env.slot}: UP from tx slots {restored}")

    # Cut cells through a window that must leave the ports UP
    more = link_cut_window(env, restored, env.slot + STRAY_LEAD_SLOTS)
    last_cut = max(slot for slots in more.values() for slot in slots)
    await env.wait_slot(max(restored.values()) + WINDOW_PLACES + LINK_CUTS + STATE_SLACK_SLOTS)
    last_rx = await read_cells_rx(env, ports)

    # Check the window lengths and that no port left UP
    problems = []
    for port in ports:
        pcs = env.pcs[port]
        discarded = len(early_cut_slots(env, port))
        expected_cuts = 2 * LINK_CUTS if pcs.phase else 0
        if discarded != expected_cuts:
            problems.append(f"port {port}: {discarded} cuts before the cell's slot, expected {expected_cuts} at card phase {pcs.phase}")
        length = restored[port] - degraded[port]
        expected_length = WINDOW_PLACES + (LINK_CUTS if pcs.phase else 0)
        if length != expected_length:
            problems.append(f"port {port} card phase {pcs.phase}: window with {LINK_CUTS} link cuts of {length} slots, "
                            f"expected {expected_length}")
        later = [(slot, crc.FENCE_NAMES[state]) for slot, state in transitions(env.cards[port], restored[port])]
        if later:
            problems.append(f"port {port} card phase {pcs.phase}: left UP after tx slot {restored[port]} with cuts up to slot "
                            f"{last_cut}: {later}")
        path = [state for _, state in transitions(env.cards[port], up_slot)]
        if path != [crc.FENCE_DEGRADED, crc.FENCE_UP]:
            problems.append(f"port {port}: states {[crc.FENCE_NAMES[state] for state in path]} after UP, expected DEGRADED, UP")
        env.log.info(f"port {port} card phase {pcs.phase}: window of {length} slots, {discarded} cells discarded")

        # Compare CELLS_RX with the slots that took a cell
        (first_slot, first_count), (last_slot, last_count) = first_rx[port], last_rx[port]
        lost = sum(1 for slot in early_cut_slots(env, port) if first_slot <= slot < last_slot)
        if last_count - first_count != last_slot - first_slot - lost:
            problems.append(f"port {port}: CELLS_RX rose by {last_count - first_count} from slot {first_slot} to "
                            f"{last_slot}, expected {last_slot - first_slot - lost}")

    # Check the error counters
    counters = await env.read_counters(names=("FRAMING_ERRORS", "HEADER_ERRORS", "PAYLOAD_ERRORS", "PCS_ERRORS"))
    for port, counts in counters.items():
        expected = {"FRAMING_ERRORS": 0, "HEADER_ERRORS": 1, "PAYLOAD_ERRORS": 0, "PCS_ERRORS": 0}
        if counts != expected:
            problems.append(f"port {port}: counters {counts}, expected {expected}")
    if problems:
        env.fail(f"{len(problems)} problems: " + "; ".join(problems))


@pytest.mark.parametrize(
    "testcase",
    [
        "degraded_mark_at_boundaries",
        "window_places_with_framing_errors",
        "window_places_with_link_cuts",
    ],
)
def test_top_window(testcase):
    run_top(__file__, 8, testcase)
