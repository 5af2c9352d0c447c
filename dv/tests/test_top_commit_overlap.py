"""Top-level tests of consecutive matchings on one credit or one cell."""

import os
import re
from dataclasses import dataclass

import cocotb
import pytest

from tb import crc
from tb.env import Env
from tb.runner import RTL_ROOT
from tb.top_run import cases, run_top

ROUNDS = 4
CONTEXT_SLOTS = 4
# Slots from the seed to the report that makes the cells live
REPORT_LEAD_SLOTS = 2
QUIET_SLOTS = 24
QUIET_TIMEOUT_SLOTS = 400
ROUND_SLOTS = 40
WATCHDOG_SLOTS = 6000
CREDIT_CELLS = 3
CLASS_HI = 0
CLASS_LO_LIMIT = 64


@dataclass
class Round:
    """One seeding: the slot of the hook, the slot whose report A names every seeded VOQ, the output of each
    input and the cells put in its VOQ."""

    seed_slot: int
    report_slot: int
    outputs: dict
    cells: dict


def first_grant_slots():
    """Slots from a report to the first tx slot whose grants can take it: the matching delivered in the next
    slot sees it, and its grants go out COMMIT_TX_SLOT_AHEAD slots after that, in the package simulated."""
    package = RTL_ROOT / "rtl" / "pkg" / "chx_pkg.sv"
    found = re.search(r"COMMIT_TX_SLOT_AHEAD\s*=\s*(\d+)\s*;", package.read_text())
    if found is None:
        raise AssertionError(f"{package}: no COMMIT_TX_SLOT_AHEAD")
    return 1 + int(found.group(1))


FIRST_GRANT_SLOTS = first_grant_slots()


async def start_env(dut):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")))
    env.set_watchdog(4 * WATCHDOG_SLOTS)
    await env.start()
    await env.bring_up()
    return env


def rotation(record, nports):
    """Offset d of a matching that sends every input i to output (i + d) mod NPORTS, or None."""
    offsets = {(output - port) % nports for port, output in record.match.items()}
    if len(record.match) != nports or len(offsets) != 1:
        return None
    return offsets.pop()


def predicted_rotation(env, target, now):
    """Offset of the matching on the trace in tx slot `target`, from the latest two of its context seen by
    tx slot `now`. With every weight zero and a context's prices equal, its matching is the rotation by its
    pointer, which moves on by one each matching; None when the context does not show that."""
    earlier = [record for record in env.trace if record.slot <= now and (target - record.slot) % CONTEXT_SLOTS == 0]
    if len(earlier) < 2:
        return None
    before, latest = earlier[-2:]
    offsets = (rotation(before, env.nports), rotation(latest, env.nports))
    if None in offsets or (offsets[1] - offsets[0]) % env.nports != 1:
        return None
    return (offsets[1] + (target - latest.slot) // CONTEXT_SLOTS) % env.nports


async def wait_quiet(env):
    """Wait until every cell has left and the matchings are rotations again after QUIET_SLOTS slots."""
    start = env.slot
    while True:
        last_grant = max((grant.answer_slot for card in env.cards for grant in card.grant_log), default=0)
        recent = env.trace[-2 * CONTEXT_SLOTS:]
        settled = len(recent) == 2 * CONTEXT_SLOTS and all(rotation(record, env.nports) is not None for record in recent)
        if env.idle() and env.slot - last_grant > QUIET_SLOTS and settled:
            return
        if env.slot - start > QUIET_TIMEOUT_SLOTS:
            env.fail(f"slot {env.slot}: no quiet rotation matchings {QUIET_TIMEOUT_SLOTS} slots after slot {start}")
        await env.wait_slots(1)


async def seed(env, cells_of, phase):
    """Put cells_of(input) class-0 cells in one VOQ of every input, on the outputs that the second matching to
    see them will pair with each input, and report them all in one slot. The hook runs at a seed slot whose
    number mod 4 is `phase`, so successive rounds meet every context."""
    seeded = []

    # Seed at phase 0 of the slot, before any card builds a cell in it
    def hook(slot):
        if slot % CONTEXT_SLOTS != phase:
            return
        env.slot_hooks.remove(hook)
        report_slot = slot + REPORT_LEAD_SLOTS
        target = report_slot + FIRST_GRANT_SLOTS + 1
        offset = predicted_rotation(env, target, slot)
        if offset is None:
            env.fail(f"slot {slot}: the matching of tx slot {target} cannot be predicted from the trace")
        outputs = {port: (port + offset) % env.nports for port in range(env.nports)}
        cells = {port: cells_of(port) for port in range(env.nports)}
        for port, card in enumerate(env.cards):
            voq = 2 * outputs[port] + CLASS_HI
            card.add_cells(outputs[port], CLASS_HI, cells[port], slot)

            # Report the VOQ only in report A of the report slot, so every input's cells go live at once
            card.changed_at[voq] = None
            card.report_override[slot + 1] = (crc.Report(), crc.Report())
            report = crc.Report(1, outputs[port], CLASS_HI, len(card.voq[voq]), card.grant_count[voq])
            card.report_override[report_slot] = (report, crc.Report())
        seeded.append(Round(slot, report_slot, outputs, cells))
        env.log.info(f"slot {slot}: seeded {cells} cells on rotation {offset}, reported in slot {report_slot}")

    env.slot_hooks.append(hook)
    await env.wait_slots(CONTEXT_SLOTS + 1)
    if not seeded:
        env.fail(f"slot {env.slot}: the seeding hook did not run")
    return seeded[0]


def log_round(env, seeded):
    """Log the matchings and grants of the first tx slots that can take the seeded cells."""
    first = seeded.report_slot + FIRST_GRANT_SLOTS
    for slot in range(first, first + 3):
        record = env.trace_by_slot.get(slot)
        if record is not None:
            ports = range(env.nports)
            env.log.info(f"tx slot {slot} context {record.context}: matching {[record.match.get(port) for port in ports]}, "
                         f"grants {[record.grants.get(port) for port in ports]}")


def voq_grants(env, port, output, first_slot, last_slot):
    """Tx slots in first .. last of the trace records that grant `port` its class-0 VOQ of `output`."""
    return [record.slot for record in env.trace
            if first_slot <= record.slot <= last_slot and record.grants.get(port) == (output, CLASS_HI)]


def edge_in(env, slot, port, output):
    """True when the matching on the trace in tx slot `slot` pairs `port` with `output`."""
    record = env.trace_by_slot.get(slot)
    return record is not None and record.match.get(port) == output


def dropped_edges(records):
    """Matched edges of each input that the records' grants do not carry."""
    dropped = {}
    for record in records:
        for port, output in record.match.items():
            if record.grants.get(port, (None,))[0] != output:
                dropped[port] = dropped.get(port, 0) + 1
    return dropped


async def check_dropped_edges(env, wrong):
    """DROPPED_EDGES of every input equals the matched edges without a grant on the trace before its read."""
    for port in range(env.nports):
        count = await env.apb.read_reg("DROPPED_EDGES", port=port)
        setup_cycle = env.apb.last_access_cycle - 1
        expected = dropped_edges(record for record in env.trace if record.cycle < setup_cycle).get(port, 0)
        if count != expected:
            wrong.append(f"port {port}: DROPPED_EDGES {count}, expected {expected} from the trace")


async def check_empty_slots(env, wrong):
    """No grant is answered with an idle cell and no port counts an empty slot."""
    for card in env.cards:
        idle = [answer.grant.answer_slot for answer in card.answers if answer.empty]
        empty = await env.apb.read_reg("EMPTY_SLOTS", port=card.port)
        if idle or empty:
            wrong.append(f"port {card.port}: grants answered idle in slots {idle[:6]}, EMPTY_SLOTS {empty}")


@cocotb.test()
async def last_cell_of_voq(dut):
    """Even inputs get a VOQ of one cell and odd inputs one of two, on the outputs that two consecutive
    matchings k and k + 1 both pair them with. Matching k grants the first cell of every VOQ, and k + 1 must
    drop its edge on each one-cell VOQ (no second grant, no empty slot) and grant the second cell of each
    two-cell VOQ, whose edge in k + 2 must then be dropped. Four rounds meet every context, each round is
    read back from the trace, and DROPPED_EDGES must equal the trace's dropped edges."""
    env = await start_env(dut)
    wrong = []
    instances = {"one cell": 0, "second cell": 0}
    for index in range(ROUNDS):
        await wait_quiet(env)
        seeded = await seed(env, lambda port: 1 + port % 2, index)
        await env.wait_slots(ROUND_SLOTS)
        log_round(env, seeded)
        first = seeded.report_slot + FIRST_GRANT_SLOTS
        for port, output in seeded.outputs.items():
            cells = seeded.cells[port]
            grants = voq_grants(env, port, output, first, env.slot)
            where = f"round {index} port {port} output {output} ({cells} cells)"
            if len(grants) != cells:
                wrong.append(f"{where}: granted in tx slots {grants}, expected {cells} grants")
                continue
            if grants[0] != first:
                wrong.append(f"{where}: first grant in tx slot {grants[0]}, expected {first}")

            # A matching whose edge meets the last cell granted by the matching before it
            last = grants[-1]
            if edge_in(env, last + 1, port, output):
                instances["one cell" if cells == 1 else "second cell"] += 1
            if cells == 2 and edge_in(env, grants[0] + 1, port, output) and grants[1] != grants[0] + 1:
                wrong.append(f"{where}: edge of tx slot {grants[0] + 1} on the second cell dropped, granted in {grants[1]}")
        env.log.info(f"slot {env.slot}: round {index} done, instances so far {instances}")
    await wait_quiet(env)
    await check_empty_slots(env, wrong)
    await check_dropped_edges(env, wrong)
    if wrong:
        env.fail(f"slot {env.slot}: {len(wrong)} checks failed: " + "; ".join(wrong[:12]))
    if min(instances.values()) < env.nports // 2:
        env.fail(f"slot {env.slot}: consecutive matchings met the last cell {instances} times, expected at least "
                 f"{env.nports // 2} of each")
    await env.check_accounting()
    env.log.info(f"slot {env.slot}: {instances} last-cell edges dropped in the next matching")


@cocotb.test()
async def last_credit_of_output(dut):
    """Every egress card holds its cells, even outputs have a class-0 credit limit of one and odd outputs two,
    and every input gets three class-0 cells on the output that two consecutive matchings k and k + 1 both
    pair it with. Matching k takes one credit of every output, the last one of the even outputs, so k + 1 must
    drop its edge into each even output and grant its edge into each odd one, whose edge in k + 2 must then be
    dropped. DROPPED_EDGES counts every dropped edge, and no output takes a grant past its limit while the
    cards hold. Four rounds meet every context, and the cards drain between them."""
    env = await start_env(dut)
    limits = {output: 1 + output % 2 for output in range(env.nports)}
    await env.configure(credit_limits={output: (limit, CLASS_LO_LIMIT) for output, limit in limits.items()})
    await env.wait_slots(CONTEXT_SLOTS)
    wrong = []
    instances = {"one credit": 0, "second credit": 0}
    for index in range(ROUNDS):
        await wait_quiet(env)
        for card in env.cards:
            card.drain_rate = 0.0
        seeded = await seed(env, lambda port: CREDIT_CELLS, index)
        await env.wait_slots(ROUND_SLOTS)
        log_round(env, seeded)
        first = seeded.report_slot + FIRST_GRANT_SLOTS
        for port, output in seeded.outputs.items():
            limit = limits[output]
            grants = voq_grants(env, port, output, first, env.slot)
            taken = sum(1 for tx_slot, slot_grants in env.grants_by_slot.items()
                        if tx_slot >= first and any(grant == (output, CLASS_HI) for grant in slot_grants.values()))
            where = f"round {index} output {output} (limit {limit}, input {port})"
            if taken != limit or len(grants) != limit:
                wrong.append(f"{where}: {taken} grants while the egress held, {len(grants)} on the trace in tx slots "
                             f"{grants}, expected {limit}")
                continue

            # A matching whose edge meets the last credit taken by the matching before it
            if edge_in(env, grants[-1] + 1, port, output):
                instances["one credit" if limit == 1 else "second credit"] += 1
            if limit == 2 and edge_in(env, grants[0] + 1, port, output) and grants[1] != grants[0] + 1:
                wrong.append(f"{where}: edge of tx slot {grants[0] + 1} with credit left dropped, granted in {grants[1]}")
        for card in env.cards:
            card.drain_rate = float("inf")
        env.log.info(f"slot {env.slot}: round {index} done, instances so far {instances}")
    await wait_quiet(env)
    await check_empty_slots(env, wrong)
    await check_dropped_edges(env, wrong)
    if wrong:
        env.fail(f"slot {env.slot}: {len(wrong)} checks failed: " + "; ".join(wrong[:12]))
    if min(instances.values()) < env.nports // 2:
        env.fail(f"slot {env.slot}: consecutive matchings met the last credit {instances} times, expected at least "
                 f"{env.nports // 2} of each")
    await env.check_accounting()
    env.log.info(f"slot {env.slot}: {instances} last-credit edges dropped in the next matching")


TESTCASES = ["last_cell_of_voq", "last_credit_of_output"]


# The 32-port cases run outside the CI budget until a run on that build has been timed
@pytest.mark.parametrize(("nports", "testcase"), cases(TESTCASES, long_cases={(32, case) for case in TESTCASES}))
def test_top_commit_overlap(nports, testcase):
    run_top(__file__, nports, testcase)
