"""Top-level error tests: injected faults counted per reason and port, unexpected and late cells,
idle cells after reset (DR-3), late answers with a bad header (DR-10), a served cell lost to a header
error, report coverage of the card model (DR-9) and the bad-links use case. The last two top-level
cases carry the scheduling monitor."""

import os

import cocotb
import numpy as np
import pytest

from model.params import COMMIT_TX_SLOT_AHEAD
from tb import crc
from tb.env import Env, diagonal_rates, uniform_rates
from tb.linecard import GRANT_COUNT_MOD, Grant, LineCard
from tb.pcs import FRAMING_GAP, FRAMING_SOP, HEADER_BIT, PAYLOAD_BIT, PCS_HEADER, PCS_PAYLOAD
from tb.top_run import cases, run_top
from test_top_sched import SchedEnv, SchedMonitor, finish, start_sched
from test_top_wrap import log_reports

LIGHT_LOAD = 0.3
FAULT_SPACING_SLOTS = 7
FAULT_PLAN = (HEADER_BIT, PCS_HEADER, PAYLOAD_BIT, PCS_PAYLOAD, HEADER_BIT, PAYLOAD_BIT, PCS_PAYLOAD)
FRAMING_PLAN = (FRAMING_GAP,)
FAULT_ROUNDS = {8: 6, 32: 2}
WINDOW_SLOTS = 1100
UNSOLICITED_PER_PORT = 3
# Word 2 of a phase-0 card is on the pins in cycle 4s, after the cell's slot has begun
LATE_CUT_PHASE = 0
LATE_CUT_BACKLOG = 60
LATE_CUT_DELAY_SLOTS = 40
BAD_LINKS_LOAD = 0.8
BAD_LINKS_SLOTS = {8: 4000, 32: 800}
BAD_LINKS_WARMUP = {8: 500, 32: 150}
HEADER_ERROR_RATE = 1e-3
REPORT_DROP_RATE = 0.01
THROUGHPUT_TOLERANCE = 0.02
TRACKER_SETTLE_SLOTS = 40
QUIET_SLOTS_AFTER_DRAIN = 100
COUNTERS_CHECKED = ("EMPTY_SLOTS", "HEADER_ERRORS", "PCS_ERRORS", "PAYLOAD_ERRORS", "FRAMING_ERRORS")
# One port of each word phase loses the one cell of a VOQ to a header error
LOST_CELL_PORTS = (1, 2, 3, 4)
LOST_CELL_LATENCY = 8
LOST_CELL_SLOTS = 200
# Ports 3 and 4 report the emptied VOQ one and two slots after the drop, before the grant on the excess
# is charged, so that grant takes the estimate below zero
EARLY_REPORT_DELAY = {3: 1, 4: 2}


async def start_env(dut, watchdog_slots, env_class=Env, **kwargs):
    env = env_class(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def expected_fault_counters(env, port):
    """Counters that the injected faults on `port` must produce, from the PCS injection log.

    EMPTY_SLOTS: grants the card answered idle, and granted data cells discarded for framing (no cell
    in a granted slot); a header error in a granted slot counts only as a header error.
    HEADER_ERRORS: uplink header bit errors and PCS errors on word 0, any cell. PCS_ERRORS: cells with a
    PCS-flagged word. PAYLOAD_ERRORS: data cells with a payload bit error or a PCS error on words 1-3.
    FRAMING_ERRORS: cells with a gap in their words."""
    pcs = env.pcs[port]
    # A header error comes before an idle cell in the fate order, so an idle answer whose header was hit
    # counts as a header error and not as an empty slot
    header_hit = {injection.slot for kind in (HEADER_BIT, PCS_HEADER) for injection in pcs.injected(kind)}
    idle_answers = sum(1 for answer in env.cards[port].answers
                       if answer.empty and answer.grant.answer_slot not in header_hit)
    return {
        "EMPTY_SLOTS": idle_answers + len(pcs.injected(FRAMING_GAP, crc.CELL_DATA)),
        "HEADER_ERRORS": len(pcs.injected(HEADER_BIT)) + len(pcs.injected(PCS_HEADER)),
        "PCS_ERRORS": len(pcs.injected(PCS_HEADER)) + len(pcs.injected(PCS_PAYLOAD)),
        "PAYLOAD_ERRORS": len(pcs.injected(PAYLOAD_BIT, crc.CELL_DATA)) + len(pcs.injected(PCS_PAYLOAD, crc.CELL_DATA)),
        "FRAMING_ERRORS": len(pcs.injected(FRAMING_GAP)) + len(pcs.injected(FRAMING_SOP)),
    }


def check_marks(env):
    """A delivered cell carries the PCS mark exactly when its uplink cell had a PCS error on a payload word,
    the CRC mark exactly when a payload bit was flipped, and no degraded mark."""
    flagged = {}
    for pcs in env.pcs:
        for injection in pcs.injections:
            if injection.cell_type == crc.CELL_DATA and injection.kind in (PCS_PAYLOAD, PAYLOAD_BIT):
                flagged[(pcs.port, injection.slot)] = injection.kind
    sent_slot = {(card.port, seq): sent.slot for card in env.cards for seq, sent in card.sent.items()}
    for card in env.cards:
        for key, cell in card.received.items():
            if key[0] == "corrupt":
                if cell.marks != (0, 0, 1):
                    env.fail(f"tx slot {cell.tx_slot} port {card.port}: CRC-32 bad, marks {cell.marks}, expected (0, 0, 1)")
                continue
            kind = flagged.get((key[0], sent_slot[key]))
            expected = (0, int(kind == PCS_PAYLOAD), 0)
            if cell.marks != expected:
                env.fail(
                    f"tx slot {cell.tx_slot} port {card.port}: cell {key} marks (degraded, pcs, crc) {cell.marks}, "
                    f"expected {expected} for uplink fault {kind}"
                )


async def faults_run(dut, plan):
    """Inject `plan` at known slots on every port under load 0.3, drain, and check every counter the
    injection log predicts, the marks and the accounting."""
    env = await start_env(dut, 8000)
    await env.bring_up()
    first = env.slot + 4
    rounds = FAULT_ROUNDS[env.nports]
    last = first + FAULT_SPACING_SLOTS * len(FAULT_PLAN) * rounds + 40
    env.set_load(uniform_rates(env.nports, LIGHT_LOAD), first, last)
    for port, pcs in enumerate(env.pcs):
        slot = first + 20 + port
        for _ in range(rounds * len(FAULT_PLAN) // len(plan)):
            for kind in plan:
                pcs.schedule(slot, kind)
                slot += FAULT_SPACING_SLOTS
    await env.wait_slot(last)
    await env.drain()
    counters = await env.read_counters()
    wrong = []
    for port in range(env.nports):
        expected = expected_fault_counters(env, port)
        for name in COUNTERS_CHECKED:
            if counters[port][name] != expected[name]:
                wrong.append(f"port {port} {name} {counters[port][name]} expected {expected[name]}")
    if wrong:
        log = [(injection.slot, injection.kind, injection.cell_type) for injection in env.pcs[0].injections]
        env.fail(f"slot {env.slot}: counters differ: {'; '.join(wrong)}. Port 0 injections (slot, kind, cell type): {log}")
    check_marks(env)
    await env.check_accounting(counters)


@cocotb.test()
async def injected_faults_counted(dut):
    """Header bit errors, PCS errors on word 0 and on payload words and payload bit errors, injected at
    known slots on every port under load 0.3: each counter of each port equals the count the injection
    log predicts, payload-errored cells are forwarded with the right mark, header-errored data cells are
    lost and accounted, and every other cell is delivered once."""
    await faults_run(dut, FAULT_PLAN)


@cocotb.test()
async def framing_gap_discarded(dut):
    """Cells with a missing word (valid low on word 1), on data and idle cells under load 0.3: each is
    discarded and counted once as a framing error, never as a payload error; a discarded data cell is
    never forwarded and its granted slot counts as empty (no cell in a granted slot)."""
    await faults_run(dut, FRAMING_PLAN)


@cocotb.test()
async def start_of_cell_inside_cell(dut):
    """A start-of-cell on word 2 of an idle cell, once per port: the interrupted cell is discarded and so is
    the two-word fragment that starts at the stray start-of-cell (the next real start-of-cell falls inside
    it), so FRAMING_ERRORS counts two per fault; no header error is counted, the port stays UP, and the
    following cells are delineated again."""
    env = await start_env(dut, 2000)
    await env.bring_up()
    start = env.slot + 4
    for pcs in env.pcs:
        pcs.schedule(start + pcs.port, FRAMING_SOP)
    await env.wait_slot(start + env.nports + 40)
    counters = await env.read_counters(names=("FRAMING_ERRORS", "HEADER_ERRORS"))
    for port, counts in counters.items():
        expected = {"FRAMING_ERRORS": 2, "HEADER_ERRORS": 0}
        if counts != expected:
            env.fail(f"slot {env.slot} port {port}: {counts} after one start-of-cell inside a cell, expected {expected}")
        card = env.cards[port]
        if card.fence_state != crc.FENCE_UP:
            env.fail(f"slot {env.slot} port {port}: fence state {card.fence_state} after one framing fault, expected UP")


@cocotb.test()
async def late_cut_forwarded_marked(dut):
    """A start-of-cell on word 2 of a granted data cell from a card at phase 0 comes after the cell's slot
    has begun, so the cell cannot be stopped. Inputs 0 and 4 (phase 0) each hold a backlog for the next
    output, and one of their data cells takes the fault. That cell is forwarded to its own output with the
    CRC and PCS marks and no degraded mark, and with its card data in word 0 still naming it. Its port
    counts two framing errors (the cut and the fragment that the stray start-of-cell opens), one payload
    error and no header error, no slot counts empty or mismatched, and every other cell is delivered once."""
    env = await start_env(dut, 3000)
    await env.bring_up()
    ports = [port for port in range(env.nports) if env.pcs[port].phase == LATE_CUT_PHASE]
    if not ports:
        env.fail(f"no port at phase {LATE_CUT_PHASE}: the case has no cell to cut")
    for port in ports:
        env.cards[port].add_cells((port + 1) % env.nports, 0, LATE_CUT_BACKLOG, env.slot)
    fault_slot = env.slot + LATE_CUT_DELAY_SLOTS
    for port in ports:
        env.pcs[port].schedule(fault_slot, FRAMING_SOP)
    await env.wait_slot(fault_slot + 4)
    await env.drain()
    wrong = []
    for port in ports:
        hits = env.pcs[port].injected(FRAMING_SOP)
        if [hit.cell_type for hit in hits] != [crc.CELL_DATA]:
            wrong.append(f"port {port}: the fault hit {hits}, expected one data cell")
    counters = await env.read_counters()
    for port in ports:
        output = (port + 1) % env.nports
        corrupt = [cell for key, cell in env.cards[output].received.items() if key[0] == "corrupt"]
        seen = [(cell.source, cell.seq is not None, cell.marks) for cell in corrupt]
        if seen != [(port, True, (0, 1, 1))]:
            wrong.append(f"output {output}: cells with a bad CRC-32 (source, named, marks) {seen}, expected [({port}, True, (0, 1, 1))]")
        expected = {"FRAMING_ERRORS": 2, "PAYLOAD_ERRORS": 1, "HEADER_ERRORS": 0, "EMPTY_SLOTS": 0, "MISMATCHES": 0}
        counts = {name: counters[port][name] for name in expected}
        if counts != expected:
            wrong.append(f"port {port}: {counts}, expected {expected}")
    if wrong:
        env.fail(f"slot {env.slot}: {'; '.join(wrong)}")
    await env.check_accounting(counters)


@cocotb.test()
async def unexpected_data_cell(dut):
    """With no load, each card sends three data cells in slots it was not granted: every one is dropped,
    UNEXPECTED counts exactly three per port, nothing is forwarded and no output receives a data cell."""
    env = await start_env(dut, 2000)
    await env.bring_up()
    start = env.slot + 10
    for card in env.cards:
        for index in range(UNSOLICITED_PER_PORT):
            card.unsolicited[start + 11 * index + card.port] = ((card.port + 1 + index) % env.nports, index % 2)
    await env.wait_slot(start + 11 * UNSOLICITED_PER_PORT + env.nports + env.latency + 8)
    counters = await env.read_counters(names=("UNEXPECTED", "FORWARDED", "MISMATCHES", "FENCED"))
    for port, counts in counters.items():
        expected = {"UNEXPECTED": UNSOLICITED_PER_PORT, "FORWARDED": 0, "MISMATCHES": 0, "FENCED": 0}
        if counts != expected:
            env.fail(f"slot {env.slot} port {port}: counters {counts}, expected {expected}")
        if env.cards[port].stats.received_data:
            env.fail(f"slot {env.slot} port {port}: {env.cards[port].stats.received_data} data cells delivered")


@cocotb.test()
async def idle_cells_after_reset(dut):
    """DR-3: after reset the cards send only idle cells (zero payload) for more than one 1,024-cell error
    window; no PAYLOAD_ERRORS, HEADER_ERRORS or PCS_ERRORS are counted, every port reaches UP, and no port
    leaves UP (no DEGRADED) during a further window of idle traffic."""
    env = await start_env(dut, 3 * WINDOW_SLOTS)
    await env.wait_slot(WINDOW_SLOTS)
    await env.bring_up()
    up_slot = env.slot
    await env.wait_slots(WINDOW_SLOTS)
    for card in env.cards:
        after = [(slot, state) for slot, state in card.fence_history if slot > up_slot]
        if after:
            env.fail(f"port {card.port}: left UP with idle traffic: {after}")
    counters = await env.read_counters(names=("PAYLOAD_ERRORS", "HEADER_ERRORS", "PCS_ERRORS", "FRAMING_ERRORS"))
    for port, counts in counters.items():
        if any(counts.values()):
            env.fail(f"slot {env.slot} port {port}: {counts} with idle traffic, expected all 0")


@cocotb.test()
async def late_answer_bad_header(dut):
    """DR-10: one card answers a grant one slot late. With a corrupted header the late cell is dropped as a
    header error; with a good header it is dropped as a mismatch (stamp differs) or unexpected (no grant).
    In neither case does it reach any output, the original slot counts as empty, and every other cell is
    delivered once."""
    env = await start_env(dut, 4000)
    await env.bring_up()
    first = env.slot + 4
    last = first + 600
    env.set_load(uniform_rates(env.nports, LIGHT_LOAD), first, last)
    late_port = 4 % env.nports
    card = env.cards[late_port]
    await env.wait_slot(first + 100)
    card.late_next.append((1, HEADER_BIT))
    await env.wait_slot(first + 300)
    card.late_next.append((1, None))
    await env.wait_slot(last)
    await env.drain()
    if card.late_next or card.late_pending:
        env.fail(f"port {late_port}: late answers not used: {card.late_next} {card.late_pending}")
    late_cells = [answer for answer in card.answers if answer.late_by]
    if len(late_cells) != 2:
        env.fail(f"port {late_port}: {len(late_cells)} late cells sent, expected 2")
    received = env.received_cells()
    for answer in late_cells:
        if (late_port, answer.seq) in received:
            output, cell = received[(late_port, answer.seq)]
            env.fail(f"tx slot {cell.tx_slot}: late cell {answer.seq} of port {late_port} forwarded to output {output}")
    counters = await env.read_counters()
    counts = counters[late_port]
    empty = sum(1 for answer in card.answers if answer.empty)
    if counts["EMPTY_SLOTS"] != empty:
        env.fail(f"port {late_port}: EMPTY_SLOTS {counts['EMPTY_SLOTS']}, expected {empty} from the card's answers")
    if counts["HEADER_ERRORS"] != 1:
        env.fail(f"port {late_port}: HEADER_ERRORS {counts['HEADER_ERRORS']}, expected 1 (the corrupted late cell)")
    if counts["MISMATCHES"] + counts["UNEXPECTED"] != 1:
        env.fail(
            f"port {late_port}: MISMATCHES {counts['MISMATCHES']} + UNEXPECTED {counts['UNEXPECTED']}, "
            f"expected 1 (the good late cell)"
        )
    await env.check_accounting(counters, allow_fabric_drops=True)


async def bad_links_run(dut, with_errors):
    """One bad-links run under a SchedMonitor, which compares matchings, snapshot weights and the discount
    with the models. Returns (env, monitor, carried cells in the measured window, error stop slot)."""
    env = await start_env(dut, 30000, env_class=SchedEnv)
    monitor = SchedMonitor(env)
    env.monitor = monitor

    # Leave grant-time occupancy to the tracker check below, since lost reports and grants make it inexact
    monitor.check_occupancy = False
    await env.bring_up()
    monitor.enabled = True
    nports = env.nports
    first = env.slot + 2
    measure_first = first + BAD_LINKS_WARMUP[nports]
    stop = measure_first + BAD_LINKS_SLOTS[nports]
    env.set_load(diagonal_rates(nports, BAD_LINKS_LOAD), first, stop)
    await env.wait_slot(measure_first)
    if with_errors:
        env.set_error_rates(header=HEADER_ERROR_RATE, down_header=HEADER_ERROR_RATE, reports=REPORT_DROP_RATE)
    await env.wait_slot(stop)
    env.set_error_rates()
    carried = env.carried(measure_first + env.latency, stop + env.latency)
    check_every_port_up(env, first)
    return env, monitor, carried, stop


def check_every_port_up(env, first_slot):
    """No port's downlink header showed a state other than UP from `first_slot` on."""
    left = {card.port: [(slot, crc.FENCE_NAMES[state]) for slot, state in card.fence_history
                        if slot >= first_slot and state != crc.FENCE_UP]
            for card in env.cards}
    left = {port: entries[:4] for port, entries in left.items() if entries}
    if left:
        env.fail(f"slot {env.slot}: ports left UP under use case 2's error rates: {left}")
    env.log.info(f"slot {env.slot}: every port UP from slot {first_slot} on")


async def check_tracker_after_errors(env, stop):
    """Tracker state equals true occupancy within 40 slots after the errors stop, observed through grants.

    Arrivals stop with the errors. An estimate above the true occupancy shows as a grant the card
    answers idle; one below it leaves cells that are never granted. So: no grant issued 40 slots or
    more after the stop finds its VOQ empty, every VOQ drains, no grant follows the drain, and no
    reconcile is counted after the 40 slots."""
    await env.wait_slot(stop + TRACKER_SETTLE_SLOTS)
    reconciles = await env.read_counters(names=("RECONCILES",))
    await env.drain()
    await env.wait_slots(QUIET_SLOTS_AFTER_DRAIN)
    drained = env.slot - QUIET_SLOTS_AFTER_DRAIN
    for card in env.cards:
        for answer in card.answers:
            grant = answer.grant
            if grant.tx_slot is not None and grant.tx_slot >= stop + TRACKER_SETTLE_SLOTS and answer.empty:
                env.fail(
                    f"tx slot {grant.tx_slot} port {card.port}: grant for VOQ ({grant.port}, {grant.cls}) answered idle, "
                    f"the tracker overestimated {grant.tx_slot - stop} slots after the errors stopped"
                )
        late = [grant for grant in card.grant_log if grant.tx_slot >= drained]
        if late:
            env.fail(f"port {card.port}: granted after every VOQ drained: {late[:3]}")
    after = await env.read_counters(names=("RECONCILES",))
    for port in range(env.nports):
        if after[port]["RECONCILES"] != reconciles[port]["RECONCILES"]:
            env.fail(
                f"port {port}: RECONCILES {reconciles[port]['RECONCILES']} at slot {stop + TRACKER_SETTLE_SLOTS}, "
                f"{after[port]['RECONCILES']} at slot {env.slot}: reconciled after the tracker should be exact"
            )


@cocotb.test()
async def bad_links(dut):
    """Use case 2: load 0.8 diagonal, one uplink and one downlink header in 1,000 corrupted and 1% of
    reports dropped. No cell is duplicated or misrouted (checked per cell), every lost cell is counted
    with a reason (accounting), carried throughput is within 2% of an error-free run with the same seed,
    and the tracker is exact within 40 slots after the errors stop."""
    clean_env, clean_monitor, clean_carried, _ = await bad_links_run(dut, with_errors=False)
    await clean_env.drain()
    await clean_env.check_accounting()
    clean_monitor.enabled = False
    finish(clean_env, clean_monitor)
    clean_env.stop()
    env, monitor, carried, stop = await bad_links_run(dut, with_errors=True)
    env.log.info(
        f"bad links: carried {carried} with errors, {clean_carried} without; "
        f"{sum(len(pcs.injections) for pcs in env.pcs)} headers corrupted, "
        f"{sum(card.stats.report_drops for card in env.cards)} reports dropped"
    )
    if not any(pcs.injections for pcs in env.pcs):
        env.fail("bad links: no header was corrupted")
    if abs(carried - clean_carried) > THROUGHPUT_TOLERANCE * clean_carried:
        env.fail(
            f"slot {env.slot}: carried {carried} cells with errors, {clean_carried} without: "
            f"more than {THROUGHPUT_TOLERANCE:.0%} apart"
        )
    await check_tracker_after_errors(env, stop)
    await env.check_accounting()
    monitor.enabled = False
    finish(env, monitor)


@cocotb.test()
async def served_cell_header_lost(dut):
    """Ports 1 to 4 each get one cell for their own VOQ, and the answer that carries it has a header bit
    error, so the card serves the cell and the fabric drops it. The estimate then stays one cell high until
    the VOQ's next good report in slot r, which ports 3 and 4 send one and two slots after the drop. Every
    later grant of the VOQ is answered idle and counted as an empty slot, none is in a tx slot after
    r + COMMIT_TX_SLOT_AHEAD,
    every grant found a nonzero estimate in commit's view, at least one grant fell on an excess and at
    least one was charged after the report had taken the excess off, and the lost cell is counted as a
    header error."""
    env, monitor = await start_sched(dut, 3000, latency=LOST_CELL_LATENCY)

    # Leave the effective occupancy to this test, since the excess grants find the VOQ empty by design
    monitor.check_occupancy = False
    monitor.enabled = True
    n = env.nports
    targets = {port: ((port + 1) % n, 0) for port in LOST_CELL_PORTS}
    reports = {port: [] for port in targets}
    for port, (output, cls) in targets.items():
        log_reports(env.cards[port], reports[port])
        env.cards[port].add_cells(output, cls, 1, env.slot)

    # Corrupt the header of the answer that carries each cell
    dropped = {}
    deadline = env.slot + LOST_CELL_SLOTS
    while len(dropped) < len(targets) and env.slot < deadline:
        await env.wait_slots(1)
        for port, voq in targets.items():
            grants = [grant for grant in env.cards[port].grants.values() if (grant.port, grant.cls) == voq]
            if port not in dropped and grants:
                dropped[port] = grants[0].answer_slot
                env.pcs[port].schedule(dropped[port], HEADER_BIT)
                if port in EARLY_REPORT_DELAY:
                    card = env.cards[port]
                    voq_index = 2 * voq[0] + voq[1]
                    slot = dropped[port] + EARLY_REPORT_DELAY[port]
                    count = (card.grant_count[voq_index] + 1) % GRANT_COUNT_MOD
                    card.report_override[slot] = (crc.Report(1, voq[0], voq[1], 0, count), crc.Report())
                    reports[port].append((slot, voq_index, count))
    if len(dropped) != len(targets):
        env.fail(f"slot {env.slot}: only ports {sorted(dropped)} of {sorted(targets)} were granted their cell")
    await env.wait_slots(LOST_CELL_SLOTS)
    monitor.enabled = False

    # Check every grant of each VOQ against the drop and the next good report
    excess_total = 0
    extra = []
    for port, (output, cls) in targets.items():
        card = env.cards[port]
        voq = 2 * output + cls
        answers = [answer for answer in card.answers if (answer.grant.port, answer.grant.cls) == (output, cls)]
        served = [answer for answer in answers if not answer.empty]
        if len(served) != 1 or served[0].grant.answer_slot != dropped[port]:
            seen = [(answer.grant.tx_slot, answer.seq) for answer in served]
            extra.append(f"port {port}: served answers (tx slot, seq) {seen}, expected one answered in slot {dropped[port]}")
        excess = [answer.grant.tx_slot for answer in answers if answer.empty]
        excess_total += len(excess)
        injected = {injection.slot for injection in env.pcs[port].injections}
        good = sorted(
            slot for slot, reported, _ in reports[port] if reported == voq and slot > dropped[port] and slot not in injected
        )
        if not good:
            extra.append(f"port {port}: VOQ ({output}, {cls}) not reported after slot {dropped[port]}")
            continue
        last = max(answer.grant.tx_slot for answer in answers)
        env.log.info(
            f"port {port}: cell dropped in slot {dropped[port]}, next good report in slot {good[0]}, "
            f"grants answered idle in tx slots {excess}"
        )
        if last > good[0] + COMMIT_TX_SLOT_AHEAD:
            extra.append(
                f"port {port}: VOQ ({output}, {cls}) granted in tx slot {last}, after report slot {good[0]} + "
                f"{COMMIT_TX_SLOT_AHEAD}")
    if not excess_total:
        extra.append("no grant fell on the excess of a dropped cell: the case was not exercised")
    if not monitor.counts["charged_below_zero"]:
        extra.append("no grant was charged after a report took its excess off: the case was not exercised")

    # Check the counters and the accounting
    await env.drain()
    counters = await env.check_accounting()
    for port in targets:
        empty = sum(1 for answer in env.cards[port].answers if answer.empty)
        expected = {"HEADER_ERRORS": 1, "EMPTY_SLOTS": empty}
        for name, value in expected.items():
            if counters[port][name] != value:
                extra.append(f"port {port}: {name} {counters[port][name]}, expected {value}")
    finish(env, monitor, extra)


def test_report_coverage_model():
    """DR-9: the line-card model reports every VOQ at least once every 32 slots on both builds (every 16
    slots by report A alone on the 8-port build), and every report carries the VOQ's occupancy and grant
    count as they stand after the cell's own answer."""
    for nports, bound in ((8, 16), (32, 32)):
        rng = np.random.default_rng(nports)
        failures = []
        card = LineCard(1, nports, 4, 11, rng, failures.append)
        card.set_traffic(uniform_rates(nports, 0.9)[1], 0, 3000)
        for slot in range(3000):
            if slot % 3 == 0:
                dest = int(rng.integers(0, nports))
                cls = int(rng.integers(0, 2))
                card.grants[slot] = Grant(slot - 4, slot, dest, cls, slot & crc.STAMP_MASK)
            cell, _ = card.build_cell(slot)
            up = crc.UpHeader.unpack(crc.header_fields(cell)[0])
            for report in (up.report_a, up.report_b):
                if report.valid:
                    voq = 2 * report.port + report.cls
                    assert report.occupancy == min(4095, len(card.voq[voq])), (nports, slot, report)
                    assert report.grant_count == card.grant_count[voq], (nports, slot, report)
        gap = max(card.max_report_gap)
        assert gap <= bound, f"{nports} ports: a VOQ went {gap} slots without a report, bound {bound}"
        assert all(last is not None for last in card.last_reported), f"{nports} ports: a VOQ was never reported"
        assert failures == [], failures


@pytest.mark.parametrize(
    ("nports", "testcase"),
    cases(
        [
            "injected_faults_counted",
            "framing_gap_discarded",
            "start_of_cell_inside_cell",
            "late_cut_forwarded_marked",
            "unexpected_data_cell",
            "idle_cells_after_reset",
            "late_answer_bad_header",
            "served_cell_header_lost",
            "bad_links",
        ],
        ((8, "bad_links"), (32, "bad_links"), (32, "idle_cells_after_reset")),
    ),
)
def test_top_errors(nports, testcase):
    run_top(__file__, nports, testcase)
