"""Top-level fence tests: a port failing under traffic (use case 3), failure by corrupted headers, a fence
while every auction context holds the port, readmission only with no grant in flight (DR-7), and the
degraded, fence-on-degrade and lost-resync transitions."""

import os

import cocotb
import pytest

from model.params import SLOT_CYCLES
from tb import crc
from tb.env import TRACE_AFTER_DELIVERY_CYCLES, Env, diagonal_rates, uniform_rates
from tb.pcs import FRAMING_GAP, FRAMING_SOP, HEADER_BIT, LINK_CUT, LINK_DOWN, LINK_SILENT, PCS_HEADER
from tb.top_run import cases, run_top

LOAD = 0.8
WARMUP_SLOTS = {8: 400, 32: 150}
FAILED_SLOTS = {8: 1500, 32: 400}
READMIT_SLOTS = {8: 600, 32: 250}
LEAVE_MATCHING_SLOTS = 8
# Detection takes two slots (three header errors take three), the mask one more, forwarding one more
DETECT_SLOTS = {"link": 2, "headers": 3, "silent": 2, "admin": 2, "headers_between_silence": 3, "cuts_between_silence": 3}
MASK_AND_FORWARD_SLOTS = 2
OTHER_PORTS_LOSS = 0.01
RESYNC_SLACK_SLOTS = 8
DR7_LATENCY = 40
CREDIT_PROBE_LIMIT = 12
DEGRADE_LOAD = 0.3
DEGRADE_THRESHOLD = 2
CLEAR_THRESHOLD = 1
WINDOW_CELLS = 1024
ERROR_SPACING_SLOTS = 100
LINK_LOSS_SLOTS = 20
WINDOW_SLACK_SLOTS = 8
STAY_UP_SLOTS = 200
# Faults on every other cell from the failure on, with no cell sent in the slots between
ALTERNATING_FAULTS = {"headers_between_silence": (HEADER_BIT, None), "cuts_between_silence": (LINK_CUT, 1)}
LOST_HEADER_RUN = 3


# Uplink faults that keep a cell's header from the fabric
HEADER_DESTROYING = (HEADER_BIT, PCS_HEADER, FRAMING_GAP, FRAMING_SOP, LINK_DOWN, LINK_SILENT)


def report_round(nports):
    """Slots of one full report round (interface specification, Loop contract)."""
    return 32 if nports == 32 else 2 * nports


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def check_port_isolated(env, port, since_slot, method, until_slot):
    """From `since_slot` + 8 slots to `until_slot` no matching names `port`; from the detection bound of
    `method` plus two slots to `until_slot`, no grant names it and no data cell moves to or from it. A matching
    counts from one slot after its delivery to commit, the shortest commit, so a longer commit pipeline
    checks the same matchings."""
    for record in env.trace:
        counted = record.cycle - TRACE_AFTER_DELIVERY_CYCLES + SLOT_CYCLES
        if not 4 * (since_slot + LEAVE_MATCHING_SLOTS) <= counted < 4 * until_slot:
            continue
        inputs = [i for i, o in record.match.items() if i == port or o == port]
        granted = [i for i, (o, _) in record.grants.items() if i == port or o == port]
        if inputs or granted:
            env.fail(
                f"tx slot {record.slot} (cycle {record.cycle}): port {port} failed at slot {since_slot} but the "
                f"matching {record.match} or grants {record.grants} still name it"
            )
    limit = since_slot + DETECT_SLOTS[method] + MASK_AND_FORWARD_SLOTS
    for card in env.cards:
        for grant in card.grant_log:
            if limit <= grant.tx_slot < until_slot and (card.port == port or grant.port == port):
                env.fail(f"tx slot {grant.tx_slot}: grant {card.port} -> {grant.port} after port {port} failed at {since_slot}")
        for key, cell in card.received.items():
            source = cell.source
            if limit <= cell.tx_slot < until_slot and (card.port == port or source == port):
                env.fail(f"tx slot {cell.tx_slot}: cell {source} -> {card.port} moved after port {port} failed at {since_slot}")


def carried_between_others(env, port, first_slot, last_slot):
    """Cells delivered in tx slots first .. last-1 between ports other than `port`."""
    return sum(
        1
        for card in env.cards
        if card.port != port
        for cell in card.received.values()
        if cell.source != port and first_slot <= cell.tx_slot < last_slot
    )


def reported_voqs(env, port, first_slot, last_slot):
    """VOQs (output, class) that card `port` reported in uplink cells entering in slots first .. last whose
    header no injected fault destroyed."""
    destroyed = {injection.slot for injection in env.pcs[port].injections if injection.kind in HEADER_DESTROYING}
    return {
        voq
        for slot, voqs in env.cards[port].report_log
        if first_slot <= slot <= last_slot and slot not in destroyed
        for voq in voqs
    }


def check_readmission(env, port, readmit_slot):
    """The port went DOWN, then RESYNC, then UP only after every one of its VOQs had been reported in a good
    header since it entered RESYNC, and no grant issued to or from it after UP was answered idle (no stale
    tracker state)."""
    full = env.cards[port].fence_history
    history = [(slot, state) for slot, state in full if slot >= readmit_slot]
    states = [state for _, state in history]
    if crc.FENCE_RESYNC not in states:
        env.fail(f"port {port}: no RESYNC after slot {readmit_slot}: fence history {full}")
    index = states.index(crc.FENCE_RESYNC)
    if states[index : index + 2] != [crc.FENCE_RESYNC, crc.FENCE_UP]:
        env.fail(f"port {port}: fence history after slot {readmit_slot}: {history}, expected RESYNC then UP")
    resync_slot, up_slot = history[index][0], history[index + 1][0]
    every = {(output, cls) for output in range(env.nports) for cls in range(2)}
    missing = sorted(every - reported_voqs(env, port, resync_slot, up_slot - 1))
    if missing:
        env.fail(
            f"port {port}: RESYNC at tx slot {resync_slot}, UP at {up_slot} before VOQs {missing} were reported "
            f"in a good header since RESYNC"
        )
    for card in env.cards:
        for answer in card.answers:
            grant = answer.grant
            involved = card.port == port or grant.port == port
            if involved and grant.tx_slot is not None and grant.tx_slot >= up_slot and answer.empty:
                env.fail(
                    f"tx slot {grant.tx_slot}: grant {card.port} -> ({grant.port}, {grant.cls}) after readmission "
                    f"of port {port} found the VOQ empty"
                )
    return resync_slot, up_slot


def alternate_with_silence(pcs, first_slot, last_slot, fault):
    """Put `fault` on the cells of slots `first_slot`, `first_slot` + 2 and so on up to `last_slot`, and send
    nothing in the slots between, so that no two slots in a row lack a start-of-cell."""
    load = pcs.load_cell

    def load_or_silence(slot, cell, cell_type):
        if first_slot <= slot < last_slot and (slot - first_slot) % 2:
            pcs.silence(slot, cell_type)
            return
        if first_slot <= slot < last_slot:
            pcs.schedule(slot, *fault)
        load(slot, cell, cell_type)

    pcs.load_cell = load_or_silence


async def failure_run(dut, fail_port, method):
    """Run load 0.8 diagonal, fail `fail_port` by `method` (None, "link", "headers", "silent" or one of
    ALTERNATING_FAULTS), keep it failed, restore
    it and wait for readmission. Returns the env and the failure and restore slots."""
    env = await start_env(dut, 20000)
    await env.bring_up()
    nports = env.nports
    first = env.slot + 2
    fail_slot = first + WARMUP_SLOTS[nports]
    restore_slot = fail_slot + FAILED_SLOTS[nports]
    last = restore_slot + READMIT_SLOTS[nports]
    env.set_load(diagonal_rates(nports, LOAD), first, last)
    pcs = env.pcs[fail_port]
    if method in ALTERNATING_FAULTS:
        alternate_with_silence(pcs, fail_slot, restore_slot, ALTERNATING_FAULTS[method])
    await env.wait_slot(fail_slot)
    if method == "link":
        pcs.link_up = 0
    elif method == "headers":
        pcs.header_error_rate = 1.0
        pcs.errors_enabled = True
    elif method == "silent":
        pcs.sending = False
    await env.wait_slot(restore_slot)
    pcs.link_up = 1
    pcs.sending = True
    pcs.header_error_rate = 0.0
    pcs.errors_enabled = False
    await env.wait_slot(last)
    return env, fail_slot, restore_slot, last


def check_alternating_down(env, port, fail_slot, restore_slot, method):
    """The first lost slot is `fail_slot`, the slot after it has no cell and the one after that is lost again,
    so the run of lost headers reaches three there and the port is DOWN from tx slot `fail_slot` + 2 and
    stays DOWN until the faults end at `restore_slot`."""
    pcs = env.pcs[port]
    kind = ALTERNATING_FAULTS[method][0]
    faulted = [injection.slot for injection in pcs.injected(kind)][:LOST_HEADER_RUN - 1]
    silent = [injection.slot for injection in pcs.injected(LINK_SILENT)][:1]
    if faulted != [fail_slot, fail_slot + 2] or silent != [fail_slot + 1]:
        env.fail(f"port {port}: {kind} in slots {faulted} and no cell in {silent}, expected {[fail_slot, fail_slot + 2]} "
                 f"and {[fail_slot + 1]}")
    if kind == LINK_CUT and pcs.word_cycle(fail_slot, 1) >= 4 * fail_slot - 1:
        env.fail(f"port {port}: card phase {pcs.phase} puts word 1 in cycle 4s - 1 or later, so the cut is not a discard")
    down_slot = fail_slot + LOST_HEADER_RUN - 1
    history = [(slot, crc.FENCE_NAMES[state]) for slot, state in env.cards[port].fence_history
               if fail_slot <= slot <= restore_slot]
    if history != [(down_slot, "DOWN")]:
        env.fail(f"port {port}: {method} from slot {fail_slot}: fence history {history[:4]}, expected DOWN from tx slot "
                 f"{down_slot}")
    env.log.info(f"port {port}: {method} from slot {fail_slot}, DOWN from tx slot {down_slot}")


async def port_failure(dut, method):
    fail_port = 3
    clean_env, fail_slot, restore_slot, last = await failure_run(dut, fail_port, None)
    clean_carried = carried_between_others(clean_env, fail_port, fail_slot, restore_slot)
    clean_env.stop()
    env, fail_slot, restore_slot, last = await failure_run(dut, fail_port, method)
    if method in ("headers", "silent"):
        # The first corrupted or missing cell enters after the cell already on the link
        fail_slot = env.pcs[fail_port].injections[0].slot
    if method in ALTERNATING_FAULTS:
        check_alternating_down(env, fail_port, fail_slot, restore_slot, method)
    check_port_isolated(env, fail_port, fail_slot, method, restore_slot)
    carried = carried_between_others(env, fail_port, fail_slot, restore_slot)
    env.log.info(f"port {fail_port} failed by {method}: other ports carried {carried}, {clean_carried} without the failure")
    if carried < (1.0 - OTHER_PORTS_LOSS) * clean_carried:
        env.fail(f"other ports carried {carried} cells while port {fail_port} was down, {clean_carried} without: above 1% loss")
    check_readmission(env, fail_port, restore_slot)
    await env.drain()
    counters = await env.check_accounting(allow_fabric_drops=True)
    if method == "headers":
        injected = len(env.pcs[fail_port].injections)
        if counters[fail_port]["HEADER_ERRORS"] != injected:
            env.fail(f"port {fail_port}: HEADER_ERRORS {counters[fail_port]['HEADER_ERRORS']}, expected {injected}")
    if method in ALTERNATING_FAULTS:
        pcs = env.pcs[fail_port]
        expected = {"HEADER_ERRORS": len(pcs.injected(HEADER_BIT)), "FRAMING_ERRORS": 0}
        seen = {name: counters[fail_port][name] for name in expected}
        if seen != expected:
            env.fail(f"port {fail_port}: counters {seen} after {method}, expected {expected}")


@cocotb.test()
async def port_failure_link_down(dut):
    """Use case 3: under load 0.8, port 3's link_up drops. Port 3 leaves every matching within 8 slots
    (trace matchings and grants), no grant names it and no cell moves to or from it from 4 slots on,
    the other ports carry at least 99% of what they carry in a run without the failure (same seed), every
    lost cell is counted, and after link_up returns the port is readmitted through RESYNC after one full
    report round with no grant answered idle."""
    await port_failure(dut, "link")


@cocotb.test()
async def port_failure_bad_headers(dut):
    """Use case 3 by header errors: every uplink header of port 3 is corrupted while link_up and
    start-of-cell stay correct. Three header errors in a row fence it; the same checks as for a link
    failure follow, and HEADER_ERRORS counts every corrupted header."""
    await port_failure(dut, "headers")


@cocotb.test()
async def port_failure_silent_link(dut):
    """Use case 3 by a silent link: port 3's PCS stops presenting words (valid and start-of-cell low) while
    link_up stays high. No start-of-cell where one is due for two slots fences it, and the same checks as
    for a link failure follow: it leaves every matching within 8 slots, nothing moves to or from it, the
    other ports lose under 1%, and it is readmitted through RESYNC with no grant answered idle."""
    await port_failure(dut, "silent")


@cocotb.test()
async def port_failure_headers_between_silence(dut):
    """Use case 3 by a card that sends a cell with a bad CRC-16 in every other slot and nothing in the slots
    between. Every slot without a cell adds to the run of lost headers, so the port is DOWN from the third
    slot of the failure, leaves every matching within 8 slots, the other ports lose under 1%, HEADER_ERRORS
    counts every bad header, and the port is readmitted through RESYNC with no grant answered idle."""
    await port_failure(dut, "headers_between_silence")


@cocotb.test()
async def port_failure_cuts_between_silence(dut):
    """Use case 3 by pcs_rx_link_up low on word 1 of every other cell (port 3, card phase 3, so the drop
    discards the cell before its slot and never falls in cycle 4s - 1) and no cell in the slots between.
    The port is DOWN from the third slot of the failure, leaves every matching within 8 slots, the other
    ports lose under 1%, no drop counts as a framing error, and the port is readmitted through RESYNC with no
    grant answered idle."""
    await port_failure(dut, "cuts_between_silence")


def context_hooks(dut):
    """The auction's per-context test registers."""
    return dut.u_top.u_sched.u_auction


def contexts_holding_output(dut, nports, output):
    """Contexts whose snapshot gives `output` a nonzero weight from some input and schedule it."""
    auction = context_hooks(dut)
    holding = []
    for context in range(4):
        scheduled = int(auction.ctx_scheduled_q[context].value)
        weights = [int(auction.ctx_snapshot_q[context][i][output].value) for i in range(nports)]
        if scheduled >> output & 1 and any(weights):
            holding.append(context)
    return holding


@cocotb.test()
async def fence_with_all_contexts(dut):
    """A fence while all four contexts hold grants to the port: every input sends to output 2 and the
    fence (admin disable) lands when every context's snapshot weighs output 2. The port leaves every
    matching within 8 slots, no cell reaches it afterwards, the reclaimed grants are counted, and after
    readmission its credit is whole: with its egress card not draining, the fabric grants exactly
    CREDIT_LIMIT cells to it and no more."""
    env = await start_env(dut, 8000)
    nports = env.nports
    target = 2
    await env.bring_up()
    rates = uniform_rates(nports, 0.0)
    for port in range(nports):
        rates[port, target, 0] = 0.9 / nports * 2
    first = env.slot + 2
    env.set_load(rates, first, first + 400)
    await env.wait_slot(first + 200)
    for _ in range(64):
        if len(contexts_holding_output(dut, nports, target)) == 4:
            break
        await env.wait_slots(1)
    else:
        env.fail(f"slot {env.slot}: contexts holding output {target}: {contexts_holding_output(dut, nports, target)}")
    fence_slot = env.slot
    mask = ((1 << nports) - 1) & ~(1 << target)
    await env.configure(admin_enable=mask)
    check_slot = env.slot
    await env.wait_slots(LEAVE_MATCHING_SLOTS + 8)
    check_port_isolated(env, target, check_slot, "admin", env.slot)
    env.log.info(f"fence at slot {fence_slot}, apply done at {check_slot}")
    env.stop_load(env.slot)
    await env.wait_slots(env.latency + 8)
    await env.configure(
        admin_enable=(1 << nports) - 1,
        credit_limits={target: (CREDIT_PROBE_LIMIT, CREDIT_PROBE_LIMIT)},
    )
    await env.drain()
    await env.wait_slots(report_round(nports) + 2 * env.latency)
    if env.cards[target].fence_state != crc.FENCE_UP:
        env.fail(f"slot {env.slot}: port {target} is {env.cards[target].fence_state} after readmission, expected UP")
    await env.check_accounting(allow_fabric_drops=True)
    egress = env.cards[target]
    egress.drain_rate = 0.0
    probe_slot = env.slot
    env.cards[0].add_cells(target, 0, 3 * CREDIT_PROBE_LIMIT, probe_slot)
    await env.wait_slots(8 * env.latency + 100)
    granted = sum(1 for grant in env.cards[0].grant_log if grant.tx_slot >= probe_slot and grant.port == target)
    if granted != CREDIT_PROBE_LIMIT:
        env.fail(
            f"slot {env.slot}: output {target} granted {granted} cells with its card holding every one, "
            f"expected exactly its credit limit {CREDIT_PROBE_LIMIT}"
        )
    egress.drain_rate = float("inf")
    await env.drain()


@cocotb.test()
async def readmission_waits_for_grants(dut):
    """DR-7: with L = 40, port 5 is admin-disabled under load and enabled again at once. It must not reach
    UP before every grant issued to or from it before the fence has reached its answer slot, and no grant
    after readmission finds its VOQ empty."""
    env = await start_env(dut, 8000, latency=DR7_LATENCY)
    nports = env.nports
    port = 5
    await env.bring_up(timeout_slots=400)
    first = env.slot + 2
    env.set_load(uniform_rates(nports, 0.6), first, first + 600)
    await env.wait_slot(first + 200)
    everyone = (1 << nports) - 1
    await env.configure(admin_enable=everyone & ~(1 << port))
    fence_slot = env.slot
    await env.wait_slots(2)
    await env.configure(admin_enable=everyone)
    await env.wait_slot(fence_slot + 3 * DR7_LATENCY)
    before = [
        grant.tx_slot
        for card in env.cards
        for grant in card.grant_log
        if grant.tx_slot <= fence_slot + DETECT_SLOTS["admin"] + MASK_AND_FORWARD_SLOTS
        and (card.port == port or grant.port == port)
    ]
    last_answer = max(before) + DR7_LATENCY
    _, up_slot = check_readmission(env, port, fence_slot)
    if up_slot < last_answer:
        env.fail(f"port {port}: UP at tx slot {up_slot}, before the last in-flight grant's answer slot {last_answer}")
    await env.wait_slot(first + 600)
    await env.drain()
    await env.check_accounting(allow_fabric_drops=True)


async def wait_for_state(env, port, state, slots, action=None):
    """Wait until `port`'s downlink header shows `state`, calling `action` with the slot number each slot.
    Returns the tx slot of the first header that showed it."""
    for _ in range(slots):
        history = env.cards[port].fence_history
        if history and history[-1][1] == state:
            return history[-1][0]
        if action is not None:
            action(env.slot)
        await env.wait_slots(1)
    env.fail(f"slot {env.slot} port {port}: not {crc.FENCE_NAMES[state]} within {slots} slots, fence history {env.cards[port].fence_history}")


@cocotb.test()
async def degrade_fence_and_resync_loss(dut):
    """Fence transitions under uniform load 0.3. With degrade threshold 2 and clear threshold 1, header
    errors on port 2 every 100 slots make it DEGRADED at the end of a window. Fence-on-degrade is then
    applied with the errors going on, so the port goes DOWN at the end of the next window, no sooner. It
    passes to RESYNC by itself, its link drops while it is in RESYNC, which sends it DOWN again, and when the
    link returns it is readmitted to UP and, with no more errors, stays UP. The port's fence history shows
    exactly UP, DEGRADED, DOWN, RESYNC, DOWN, RESYNC, UP, it leaves the matchings while DOWN, and every cell is
    delivered once or counted. Every discrepancy is listed at the end, so the whole sequence always runs."""
    env = await start_env(dut, 12000)
    nports = env.nports
    port = 2
    problems = []
    await env.bring_up(registers={"WINDOW": DEGRADE_THRESHOLD | CLEAR_THRESHOLD << 16})
    first = env.slot + 2
    env.set_load(uniform_rates(nports, DEGRADE_LOAD), first, first + 20 * WINDOW_CELLS)
    history_start = len(env.cards[port].fence_history) - 1

    # Inject spaced header errors until the port is DEGRADED
    def spaced_errors(slot):
        if slot % ERROR_SPACING_SLOTS == 0:
            env.pcs[port].schedule(slot + 4, HEADER_BIT)

    degraded_slot = await wait_for_state(env, port, crc.FENCE_DEGRADED, 3 * WINDOW_CELLS, spaced_errors)
    env.log.info(f"port {port} DEGRADED at tx slot {degraded_slot}")

    # Apply fence-on-degrade and keep the errors coming
    await env.configure(registers={"FENCE_CTRL": 1})
    down_slot = await wait_for_state(env, port, crc.FENCE_DOWN, 2 * WINDOW_CELLS, spaced_errors)
    env.log.info(f"port {port} DOWN at tx slot {down_slot} with fence-on-degrade")
    if down_slot < degraded_slot + WINDOW_CELLS - WINDOW_SLACK_SLOTS:
        problems.append(
            f"port {port}: DOWN at tx slot {down_slot}, {down_slot - degraded_slot} slots after DEGRADED; "
            f"fence-on-degrade must wait for the window that ends near tx slot {degraded_slot + WINDOW_CELLS}"
        )

    # Drop the link while the port is in RESYNC
    resync_slot = await wait_for_state(env, port, crc.FENCE_RESYNC, 16)
    env.pcs[port].link_up = 0
    lost_slot = await wait_for_state(env, port, crc.FENCE_DOWN, 8)
    env.log.info(f"port {port} RESYNC at tx slot {resync_slot}, DOWN again at {lost_slot} after link loss")
    await env.wait_slots(LINK_LOSS_SLOTS)
    restore_slot = env.slot
    env.pcs[port].link_up = 1
    up_slot = await wait_for_state(env, port, crc.FENCE_UP, 4 * report_round(nports))
    await env.wait_slots(STAY_UP_SLOTS)

    # Check the path through the states and the isolation while DOWN
    history = [(slot, state) for slot, state in env.cards[port].fence_history[history_start:]]
    states = [state for slot, state in history if slot <= up_slot]
    expected = [crc.FENCE_UP, crc.FENCE_DEGRADED, crc.FENCE_DOWN, crc.FENCE_RESYNC, crc.FENCE_DOWN, crc.FENCE_RESYNC, crc.FENCE_UP]
    if states != expected:
        names = [crc.FENCE_NAMES[state] for state in states]
        problems.append(f"port {port}: fence history {names}, expected {[crc.FENCE_NAMES[state] for state in expected]}")
    later = [(slot, crc.FENCE_NAMES[state]) for slot, state in history if slot > up_slot]
    if later:
        problems.append(f"port {port}: readmitted at tx slot {up_slot} with no errors, then left UP: {later[:6]}")
    check_port_isolated(env, port, down_slot, "link", restore_slot)
    check_readmission(env, port, restore_slot)

    # Drain with fence-on-degrade cleared
    await env.configure(registers={"FENCE_CTRL": 0})
    env.stop_load(env.slot)
    await env.drain()
    await env.check_accounting(allow_fabric_drops=True)
    if problems:
        env.fail("; ".join(problems))


TESTCASES = (
    "port_failure_link_down",
    "port_failure_bad_headers",
    "port_failure_silent_link",
    "port_failure_headers_between_silence",
    "port_failure_cuts_between_silence",
    "fence_with_all_contexts",
    "readmission_waits_for_grants",
    "degrade_fence_and_resync_loss",
)
LONG_CASES = {(8, "port_failure_link_down"), (8, "port_failure_bad_headers")} | {(32, testcase) for testcase in TESTCASES}


@pytest.mark.parametrize(("nports", "testcase"), cases(TESTCASES, LONG_CASES))
def test_top_fence(nports, testcase):
    run_top(__file__, nports, testcase)
