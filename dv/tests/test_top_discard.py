"""Top-level tests of discarded cells in the run of lost headers, cells cut by a link drop, and PCS flags on
cells cut late."""

import os

import cocotb
import numpy as np
import pytest

from model.params import SLOT_CYCLES
from tb import crc
from tb.env import TRACE_AFTER_DELIVERY_CYCLES, Env, uniform_rates
from tb.pcs import FRAMING_CUT, FRAMING_GAP, FRAMING_SOP, HEADER_BIT, LINK_CUT, PCS_PAYLOAD
from tb.top_run import cases, run_top
from test_top_down_rule import PinRecord, model_fence_events, seen_fence_events
from test_top_fence import OTHER_PORTS_LOSS, carried_between_others, check_port_isolated, check_readmission, report_round
from test_top_framing import give_backlog, place_on_granted, read_cells_rx

LOAD = 0.8
CLASS1_SHARE = 0.5
FAULT_PORT = 4
# Ports 5 to 7 have card phases 1 to 3 on both builds
LINK_CUT_PORTS = {1: 5, 2: 6, 3: 7}
WARMUP_SLOTS = {8: 300, 32: 150}
FAULT_SLOTS = 90
AFTER_SLOTS = {8: 300, 32: 200}
WATCHDOG_SLOTS = 6000
# The cell of slot f + 2 is the third cut one, and DOWN is shown from the header of that tx slot
DOWN_AFTER_SLOTS = 2
# The two good headers of DOWN to RESYNC are the first two whole cells
RESYNC_AFTER_SLOTS = 1
READMIT_SLACK_SLOTS = 8
# A round whose last VOQ comes in report B counts from one boundary later (interface specification, VOQ tracking)
REPORT_B_SLOTS = 1
RATE_FIRST_SLOT = 20
RATE_SLOTS = 40
MIXED_LOAD = 0.5
MIXED_LEAD_SLOTS = 20
MIXED_SPACING_SLOTS = 40
# D: cut after word 0, B: header bit error, G: no fault
PLAN_KEEPS_UP = "DDGDD"
PLAN_TAKES_DOWN = "DBD"
STATE_SLACK_SLOTS = 400
# (card phase, flagged word, first word cut): every late cut that leaves a flagged payload word before it
LATE_PCS_CASES = ((0, 1, 2), (0, 1, 3), (0, 2, 3), (1, 1, 3), (1, 2, 3))
LATE_PCS_REPEATS = 2
# Link drops on word 0 and word 1 of the cells in turn, for a drawn number of slots
ALTERNATE_SLOTS = (60, 120)
ALTERNATE_LATENCY = 40
WORD0_DROP = ((LINK_CUT, 0),)
WORD1_DROP = ((LINK_CUT, 1),)
# Pins kept for the receive model around the drops
RECORD_LEAD_SLOTS = 12
RECORD_TAIL_SLOTS = 12


async def start_env(dut, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * WATCHDOG_SLOTS)
    await env.start()
    return env


def collect(problems, check, *args, **kwargs):
    """Run `check`, keeping its failure in `problems` so that the later checks still run."""
    try:
        check(*args, **kwargs)
    except AssertionError as error:
        problems.append(str(error))


def first_entry(history, since, state):
    """Tx slot of the first header at or after `since` that showed `state`, or None."""
    return next((slot for slot, seen in history if slot >= since and seen == state), None)


async def read_aligned(env, name, port, slot):
    """`name` of `port` read from the first cycle of `slot`."""
    await env.wait_slot(slot)
    return await env.apb.read_reg(name, port=port, aligned=True)


async def discard_run(dut, pattern, framing_per_slot=None, port=FAULT_PORT, phase=0, fault_slots=FAULT_SLOTS,
                      latency=8, record_pins=False):
    """Uniform load 0.8 over both classes at loop latency `latency`. From slot f on, the card of `port` (at card
    `phase`) stops its arrivals, and with `pattern` the cell it sends in slot f + k for `fault_slots` slots
    carries the faults of pattern[k % len(pattern)]. Returns the env, f, the first whole slot r, the slot at
    which the port was first seen UP after r with EMPTY_SLOTS read then, and the receive pins from a little
    before f to a little after r when `record_pins` is set."""
    env = await start_env(dut, latency=latency)
    await env.bring_up()
    nports = env.nports
    first = env.slot + 2
    fail_slot = first + WARMUP_SLOTS[nports]
    restore_slot = fail_slot + fault_slots
    last = restore_slot + AFTER_SLOTS[nports]
    env.set_load(uniform_rates(nports, LOAD, CLASS1_SHARE), first, last)
    env.cards[port].stop_traffic(fail_slot)
    pcs = env.pcs[port]
    if pcs.phase != phase:
        env.fail(f"port {port}: card phase {pcs.phase}, expected {phase}")
    record = None
    if record_pins:
        record = PinRecord(env, fail_slot - RECORD_LEAD_SLOTS, restore_slot + RECORD_TAIL_SLOTS)
    if pattern:
        for slot in range(fail_slot, restore_slot):
            for kind, word in pattern[(slot - fail_slot) % len(pattern)]:
                pcs.schedule(slot, kind, word)
    env.log.info(f"slot {env.slot}: port {port} cut from slot {fail_slot} to {restore_slot - 1}" if pattern else
                 f"slot {env.slot}: run without faults, port {port} arrivals stop at slot {fail_slot}")

    # Measure FRAMING_ERRORS over whole slots inside the fault
    if pattern:
        rate_first = fail_slot + RATE_FIRST_SLOT
        before = await read_aligned(env, "FRAMING_ERRORS", port, rate_first)
        after = await read_aligned(env, "FRAMING_ERRORS", port, rate_first + RATE_SLOTS)
        env.log.info(f"port {port}: FRAMING_ERRORS rose by {after - before} in {RATE_SLOTS} slots")
        if after - before != framing_per_slot * RATE_SLOTS:
            env.fail(f"port {port}: FRAMING_ERRORS rose by {after - before} from slot {rate_first} to "
                     f"{rate_first + RATE_SLOTS}, expected {framing_per_slot} a slot")

    # Read EMPTY_SLOTS as soon as the port shows UP with whole cells back
    await env.wait_slot(restore_slot)
    card = env.cards[port]
    while card.fence_state != crc.FENCE_UP:
        if env.slot > restore_slot + RESYNC_AFTER_SLOTS + report_round(nports) + READMIT_SLACK_SLOTS:
            env.fail(f"slot {env.slot}: port {port} not UP since whole cells returned in slot {restore_slot}, "
                     f"fence history {card.fence_history}")
        await env.wait_slots(1)
    readmitted = (env.slot, await env.apb.read_reg("EMPTY_SLOTS", port=port))
    await env.wait_slot(last)
    if record is not None:
        await record.task
    return env, fail_slot, restore_slot, readmitted, record


def last_involvement(env, port, first_slot, last_slot):
    """Last slot in first .. last-1 of a matching or grant that names `port`, counted as check_port_isolated
    counts it, and last tx slot in that range of a data cell to or from `port`."""
    matched = [(record.cycle - TRACE_AFTER_DELIVERY_CYCLES + SLOT_CYCLES) // SLOT_CYCLES for record in env.trace
               if any(port in pair for pair in record.match.items())
               or any(i == port or o == port for i, (o, _) in record.grants.items())]
    matched = [slot for slot in matched if first_slot <= slot < last_slot]
    moved = [cell.tx_slot for card in env.cards for cell in card.received.values()
             if (card.port == port or cell.source == port) and first_slot <= cell.tx_slot < last_slot]
    return max(matched, default=None), max(moved, default=None)


def check_model_transitions(env, record, port, fail_slot, restore_slot):
    """The receive model, fed the recorded pins, gives DOWN at f + 2 and RESYNC one slot after whole cells
    return, and the downlink headers show those transitions and no other."""
    expected = model_fence_events(record, port)
    planned = [(fail_slot + DOWN_AFTER_SLOTS, "DOWN"), (restore_slot + RESYNC_AFTER_SLOTS, "RESYNC")]
    if expected != planned:
        env.fail(f"port {port}: the receive model gives {expected} for the recorded pins, the specification "
                 f"{planned}")
    seen = seen_fence_events(env.cards[port], record.first_slot, record.last_slot)
    if seen != expected:
        env.fail(f"port {port}: downlink headers show {seen} in tx slots {record.first_slot} to "
                 f"{record.last_slot - 1}, the receive model gives {expected}")


async def discarded_port(dut, pattern, framing_per_slot, port=FAULT_PORT, phase=0, method="headers",
                         fault_slots=FAULT_SLOTS, latency=8, use_model=False):
    """Run without faults, then with `pattern` on the cells of `port` for `fault_slots` slots, and check the
    fence, the isolation with the detection bound of `method`, the other ports, readmission and every cell.
    With `use_model`, the fence transitions are also checked against the receive model of the recorded pins."""
    clean, fail_slot, restore_slot, _, _ = await discard_run(dut, None, port=port, phase=phase,
                                                             fault_slots=fault_slots, latency=latency)
    clean_carried = carried_between_others(clean, port, fail_slot, restore_slot)
    clean.stop()
    env, fail_slot, restore_slot, readmitted, record = await discard_run(
        dut, pattern, framing_per_slot, port, phase, fault_slots, latency, use_model)
    nports = env.nports
    card = env.cards[port]
    history = card.fence_history
    problems = []
    env.log.info(f"port {port}: fence history {[(slot, crc.FENCE_NAMES[state]) for slot, state in history]}")

    # Check DOWN from the third cut cell to the first two whole ones
    down_slot = first_entry(history, fail_slot, crc.FENCE_DOWN)
    if down_slot != fail_slot + DOWN_AFTER_SLOTS:
        problems.append(f"port {port}: cells cut from slot {fail_slot}, DOWN from tx slot {down_slot}, "
                        f"expected {fail_slot + DOWN_AFTER_SLOTS}")
    left_down = [(slot, crc.FENCE_NAMES[state]) for slot, state in history
                 if down_slot is not None and down_slot < slot <= restore_slot]
    if left_down:
        problems.append(f"port {port}: left DOWN while its cells were cut: {left_down}")
    resync_slot = first_entry(history, restore_slot, crc.FENCE_RESYNC)
    up_slot = first_entry(history, restore_slot, crc.FENCE_UP)
    if resync_slot != restore_slot + RESYNC_AFTER_SLOTS:
        problems.append(f"port {port}: whole cells from slot {restore_slot}, RESYNC from tx slot {resync_slot}, "
                        f"expected {restore_slot + RESYNC_AFTER_SLOTS}")
    if up_slot is None or resync_slot is None or up_slot > resync_slot + report_round(nports) + REPORT_B_SLOTS:
        problems.append(f"port {port}: RESYNC at tx slot {resync_slot}, UP at {up_slot}, expected within one "
                        f"report round of {report_round(nports)} slots and the slot of its last report B")

    if record is not None:
        collect(problems, check_model_transitions, env, record, port, fail_slot, restore_slot)

    # Check isolation, the other ports and readmission
    collect(problems, check_port_isolated, env, port, fail_slot, method, restore_slot)
    carried = carried_between_others(env, port, fail_slot, restore_slot)
    last_matched, last_moved = last_involvement(env, port, fail_slot, restore_slot)
    env.log.info(f"port {port} cut from slot f = {fail_slot}: DOWN at tx slot {down_slot} (f + "
                 f"{None if down_slot is None else down_slot - fail_slot}), last matching or grant naming it in slot "
                 f"{last_matched}, last cell to or from it in tx slot {last_moved}, other ports carried {carried} "
                 f"cells, {clean_carried} without the cuts")
    if carried < (1.0 - OTHER_PORTS_LOSS) * clean_carried:
        problems.append(f"other ports carried {carried} cells while port {port} was cut, {clean_carried} "
                        f"without: above {OTHER_PORTS_LOSS:.0%} loss")
    collect(problems, check_readmission, env, port, restore_slot)
    read_slot, empty_at_up = readmitted
    moved = sum(1 for cell in card.received.values() if cell.tx_slot > read_slot)
    if not moved:
        problems.append(f"port {port}: no cell reached it after readmission at slot {read_slot}")

    # Check every cell and the port's counters
    await env.drain()
    counters = await env.read_counters()
    try:
        await env.check_accounting(counters, allow_fabric_drops=True)
    except AssertionError as error:
        problems.append(str(error))
    seen = counters[port]
    _, cut = env.pcs[port].framing_outcome()
    expected = {"FRAMING_ERRORS": len(cut), "HEADER_ERRORS": 0, "EMPTY_SLOTS": empty_at_up}
    if len(cut) != framing_per_slot * fault_slots:
        problems.append(f"port {port}: the PCS model cut {len(cut)} frames, expected {framing_per_slot} a slot")
    wrong = {name: (seen[name], value) for name, value in expected.items() if seen[name] != value}
    if wrong:
        problems.append(f"port {port}: counters (seen, expected) {wrong}; EMPTY_SLOTS read at slot {read_slot}, "
                        f"UP from tx slot {up_slot}")
    env.log.info(f"port {port}: DOWN {down_slot}, RESYNC {resync_slot}, UP {up_slot}, {moved} cells to it "
                 f"after UP, counters {{{', '.join(f'{name} {seen[name]}' for name in expected)}}}")
    if problems:
        env.fail(f"{len(problems)} checks failed: " + "; ".join(problems))


@cocotb.test()
async def every_cell_cut_after_word0(dut):
    """Every cell of port 4 (card phase 0) has word 0 with start-of-cell in cycle 4s - 2 and valid low in
    cycles 4s - 1 to 4s + 1, for 90 slots from slot f, and its arrivals stop at f. Each cell is discarded and
    counts one framing error, and each slot counts as a lost header, so the port is DOWN from tx slot f + 2
    and in no matching from f + 8. The other ports carry at least 99% of a run without the cuts. Once whole
    cells return in slot r the port is RESYNC from r + 1 and UP within a report round, no grant after UP is
    answered empty and EMPTY_SLOTS does not move, and every cell is delivered once or counted."""
    await discarded_port(dut, (((FRAMING_CUT, 1),),), 1)


@cocotb.test()
async def every_cell_cut_by_stray_sop(dut):
    """As every_cell_cut_after_word0, with each cell of port 4 cut by a start-of-cell on word 1, ahead of its
    slot. The fragment that the stray start-of-cell opens is cut by the next cell before its own slot, so
    FRAMING_ERRORS counts two a slot."""
    await discarded_port(dut, (((FRAMING_SOP, 1),),), 2)


async def link_cut_port(dut, phase):
    """Every cell of the port at card `phase` is cut by pcs_rx_link_up low on word 1 (cycle 4s - 1 - phase),
    with valid low for words 2 and 3 and link_up high in every other cycle, for 90 slots from slot f, and its
    arrivals stop at f. No cut is a framing error, and each slot counts as a lost header, so the checks are
    those of every_cell_cut_after_word0, with FRAMING_ERRORS unmoved and the isolation bound of a link loss."""
    port = LINK_CUT_PORTS[phase]
    dut._log.info(f"port {port} at card phase {phase}: link_up low in the cycle of word 1 of every cell")
    await discarded_port(dut, (WORD1_DROP,), 0, port, phase, "link")


@cocotb.test()
async def every_cell_cut_by_link_phase1(dut):
    """Link cuts on word 1 of port 5 at card phase 1, in cycle 4s - 2 of every slot s."""
    await link_cut_port(dut, 1)


@cocotb.test()
async def every_cell_cut_by_link_phase2(dut):
    """Link cuts on word 1 of port 6 at card phase 2, in cycle 4s - 3 of every slot s."""
    await link_cut_port(dut, 2)


@cocotb.test()
async def every_cell_cut_by_link_phase3(dut):
    """Link cuts on word 1 of port 7 at card phase 3, in cycle 4s - 4 of every slot s."""
    await link_cut_port(dut, 3)


async def alternate_drops(dut, phase, word0_first, latency=8):
    """Uniform load 0.8 over both classes at loop latency `latency`. From slot f the arrivals of the port at card
    `phase` stop, and for 60 to 120 slots pcs_rx_link_up drops for one cycle in every slot, on word 0 and on
    word 1 of the cells in turn, with the word 0 drop first when `word0_first`. A drop on word 0 keeps the whole
    cell off the link and one on word 1 is followed by valid low. pcs_rx_link_up is high in every cycle 4s - 1,
    so each slot has no cell and adds one to the run of lost headers. The port is DOWN from tx slot f + 2 and
    RESYNC one slot after whole cells return, as the receive model gives for the recorded pins, and the other
    checks are those of every_cell_cut_by_link_phase1."""
    port = LINK_CUT_PORTS[phase]
    seed = int(os.environ.get("CHX_TEST_SEED", "1"))
    rng = np.random.default_rng(seed * 53 + 8 * phase + 2 * int(word0_first) + latency)
    fault_slots = int(rng.integers(ALTERNATE_SLOTS[0], ALTERNATE_SLOTS[1] + 1))
    pattern = (WORD0_DROP, WORD1_DROP) if word0_first else (WORD1_DROP, WORD0_DROP)
    order = "word 0, then word 1" if word0_first else "word 1, then word 0"
    dut._log.info(f"port {port} at card phase {phase}, L = {latency}: link drops on {order} in turn for "
                  f"{fault_slots} slots")
    await discarded_port(dut, pattern, 0, port, phase, "link", fault_slots, latency, use_model=True)


@cocotb.test()
async def link_drops_word0_then_word1_phase1(dut):
    """Link drops on word 0 in slots f, f + 2 and so on, and on word 1 in slots f + 1, f + 3 and so on, of port 5
    at card phase 1 (cycles 4s - 3 and 4s - 2)."""
    await alternate_drops(dut, 1, True)


@cocotb.test()
async def link_drops_word1_then_word0_phase1(dut):
    """As link_drops_word0_then_word1_phase1, with the drop on word 1 in slot f."""
    await alternate_drops(dut, 1, False)


@cocotb.test()
async def link_drops_word0_then_word1_phase2(dut):
    """Link drops on word 0 and word 1 in turn of port 6 at card phase 2 (cycles 4s - 4 and 4s - 3), word 0
    first."""
    await alternate_drops(dut, 2, True)


@cocotb.test()
async def link_drops_word1_then_word0_phase2(dut):
    """As link_drops_word0_then_word1_phase2, with the drop on word 1 in slot f."""
    await alternate_drops(dut, 2, False)


@cocotb.test()
async def link_drops_word0_then_word1_latency40(dut):
    """As link_drops_word0_then_word1_phase1 at loop latency 40."""
    await alternate_drops(dut, 1, True, ALTERNATE_LATENCY)


def place_plan(env, port, plan, first_slot):
    """Schedule the faults of `plan` on the cells of `port` from `first_slot`."""
    for offset, symbol in enumerate(plan):
        if symbol == "D":
            env.pcs[port].schedule(first_slot + offset, FRAMING_CUT, 1)
        elif symbol == "B":
            env.pcs[port].schedule(first_slot + offset, HEADER_BIT)


@cocotb.test()
async def mixed_lost_headers(dut):
    """Every port, at its own card phase, under uniform load 0.5. Cells cut after word 0 in slots a, a + 1,
    a + 3 and a + 4 around a good cell in a + 2 leave every port UP. A cut cell, a header error and a cut cell
    in slots b to b + 2 make a run of three lost headers, so every port is DOWN from tx slot b + 2, RESYNC
    from b + 4 after the whole cells of b + 3 and b + 4, and readmitted. Each port counts six framing errors
    and one header error, and every cell is delivered once or counted."""
    env = await start_env(dut)
    await env.bring_up()
    nports = env.nports
    first = env.slot + 2
    keep_slot = first + MIXED_LEAD_SLOTS
    down_plan_slot = keep_slot + MIXED_SPACING_SLOTS
    last = down_plan_slot + MIXED_SPACING_SLOTS + STATE_SLACK_SLOTS
    env.set_load(uniform_rates(nports, MIXED_LOAD, CLASS1_SHARE), first, last)
    for port in range(nports):
        place_plan(env, port, PLAN_KEEPS_UP, keep_slot)
        place_plan(env, port, PLAN_TAKES_DOWN, down_plan_slot)
    await env.wait_slot(last)
    env.stop_load(env.slot)
    await env.drain()
    wrong = []
    down_expected = down_plan_slot + len(PLAN_TAKES_DOWN) - 1
    resync_expected = down_plan_slot + len(PLAN_TAKES_DOWN) + 1
    for port in range(nports):
        history = env.cards[port].fence_history
        early = [(slot, crc.FENCE_NAMES[state]) for slot, state in history if keep_slot <= slot < down_plan_slot]
        if early:
            wrong.append(f"port {port}: plan {PLAN_KEEPS_UP} from slot {keep_slot} changed the state: {early}")
        down_slot = first_entry(history, down_plan_slot, crc.FENCE_DOWN)
        resync_slot = first_entry(history, down_plan_slot, crc.FENCE_RESYNC)
        if (down_slot, resync_slot) != (down_expected, resync_expected):
            wrong.append(f"port {port} card phase {env.pcs[port].phase}: plan {PLAN_TAKES_DOWN} from slot "
                         f"{down_plan_slot}, DOWN and RESYNC from tx slots {(down_slot, resync_slot)}, "
                         f"expected {(down_expected, resync_expected)}")
    if wrong:
        env.fail("; ".join(wrong))
    for port in range(nports):
        check_readmission(env, port, down_expected)
    counters = await env.check_accounting(allow_fabric_drops=True)
    cuts = PLAN_KEEPS_UP.count("D") + PLAN_TAKES_DOWN.count("D")
    expected = {"FRAMING_ERRORS": cuts, "HEADER_ERRORS": PLAN_TAKES_DOWN.count("B")}
    for port in range(nports):
        seen = {name: counters[port][name] for name in expected}
        if seen != expected:
            wrong.append(f"port {port}: {seen}, expected {expected}")
    if wrong:
        env.fail("; ".join(wrong))


@cocotb.test()
async def pcs_flag_before_late_cut(dut):
    """Granted data cells at card phases 0 and 1 with a PCS flag on word 1 or 2 and valid low from a later
    word that comes after the slot has begun, so the cell is cut late and forwarded marked. Each such cell
    counts one PCS_ERRORS, one FRAMING_ERRORS and one PAYLOAD_ERRORS, no HEADER_ERRORS, and counts in
    CELLS_RX, which rises by one a slot. Every cell is delivered once or counted."""
    env = await start_env(dut)
    await env.bring_up()
    plans = {}
    for port in range(env.nports):
        phase = env.pcs[port].phase
        plans[port] = [(flag, cut) for case_phase, flag, cut in LATE_PCS_CASES if case_phase == phase]
    ports = [port for port in plans if plans[port]]
    first_rx = await read_cells_rx(env)
    before = await env.read_counters(ports)

    # Place each case in turn on every port of its phase
    async def place_all(port):
        placed = []
        for flag, cut in plans[port]:
            give_backlog(env, [port], env.slot)
            faults = ((PCS_PAYLOAD, flag), (FRAMING_GAP, cut))
            slots = await place_on_granted(env, port, faults, count=LATE_PCS_REPEATS)
            placed += [(slot, flag, cut) for slot in slots]
        return placed

    tasks = {port: cocotb.start_soon(place_all(port)) for port in ports}
    placed = {port: await task for port, task in tasks.items()}
    await env.drain()
    last_rx = await read_cells_rx(env)
    counters = await env.check_accounting(allow_fabric_drops=False)
    wrong = []
    for port in ports:
        hit = {injection.cell_type for injection in env.pcs[port].injections}
        if hit != {crc.CELL_DATA}:
            wrong.append(f"port {port}: faults hit cell types {hit}, expected data cells only")
        taken, _ = env.pcs[port].framing_outcome()
        early = [slot for slot, _, _ in placed[port] if slot not in taken or not taken[slot].late]
        if early:
            wrong.append(f"port {port}: cells of slots {early} were not cut late in the PCS model")
        count = len(placed[port])
        expected = {"PCS_ERRORS": count, "FRAMING_ERRORS": count, "PAYLOAD_ERRORS": count, "HEADER_ERRORS": 0}
        seen = {name: counters[port][name] - before[port][name] for name in expected}
        if seen != expected:
            wrong.append(f"port {port} card phase {env.pcs[port].phase}: faults (slot, flag, cut) {placed[port]}, "
                         f"counters {seen}, expected {expected}")
        (first_slot, first_count), (last_slot, last_count) = first_rx[port], last_rx[port]
        if last_count - first_count != last_slot - first_slot:
            wrong.append(f"port {port}: CELLS_RX rose by {last_count - first_count} from slot {first_slot} to "
                         f"{last_slot}, expected {last_slot - first_slot}")
        env.log.info(f"port {port} card phase {env.pcs[port].phase}: {count} late cut cells with a PCS flag, "
                     f"counters {seen}")
    if wrong:
        env.fail("; ".join(wrong))


TESTCASES = [
    "every_cell_cut_after_word0",
    "every_cell_cut_by_stray_sop",
    "mixed_lost_headers",
    "pcs_flag_before_late_cut",
    "every_cell_cut_by_link_phase1",
    "every_cell_cut_by_link_phase2",
    "every_cell_cut_by_link_phase3",
    "link_drops_word0_then_word1_phase1",
    "link_drops_word1_then_word0_phase1",
    "link_drops_word0_then_word1_phase2",
    "link_drops_word1_then_word0_phase2",
    "link_drops_word0_then_word1_latency40",
]


@pytest.mark.parametrize(
    ("nports", "testcase"),
    cases(TESTCASES, tuple((32, testcase) for testcase in TESTCASES)),
)
def test_top_discard(nports, testcase):
    run_top(__file__, nports, testcase)
