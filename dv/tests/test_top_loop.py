"""Top-level loop protocol tests"""

import os

import cocotb
import pytest

from model.params import COMMIT_TX_SLOT_AHEAD
from tb import crc
from tb.env import Env
from tb.linecard import GRANT_COUNT_MOD
from tb.pcs import HEADER_BIT
from tb.top_run import cases, run_top

LOOP_LATENCY = 3
BACKLOG_CELLS = 400
LOSS_SPACING_SLOTS = 40
LOSSES_PER_PORT = 6
SETTLE_SLOTS = 64
REPORTED_OCCUPANCY_MAX = 4095
WRAP_CELLS = 4400
WRAP_WINDOW_SLOTS = 4200
# Commit grants tx slot m + COMMIT_TX_SLOT_AHEAD in slot m from estimates that do not yet hold the reports of
# slot m
REPORT_TO_GRANT_SLOTS = COMMIT_TX_SLOT_AHEAD


async def start_loop(dut, watchdog_slots):
    env = Env(dut, latency=LOOP_LATENCY, seed=int(os.environ.get("CHX_TEST_SEED", "1")))
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    await env.bring_up()
    return env


def steer_reports(card, choose):
    """Let `choose(slot)` rename report A or B of a slot: (VOQ or None, VOQ or None), None keeping the
    card's own choice, or "drop" to send the field invalid."""
    own_reports = card._reports

    def reports(slot):
        chosen = choose(slot)
        report_a, report_b = own_reports(slot)
        if chosen is None:
            return report_a, report_b
        fields = []
        for own, voq in zip((report_a, report_b), chosen):
            if voq is None:
                fields.append(own)
            elif voq == "drop":
                fields.append(crc.Report())
            else:
                fields.append(card._report(voq, slot))
        return tuple(fields)

    card._reports = reports


async def back_to_back_events(dut, field_a, field_b):
    """Input p holds a backlog for output p, granted in every slot, so its answer, reports and grant
    meet the same VOQ in consecutive cycles. `field_a` and `field_b` steer reports A and B: "voq" names
    the backlogged VOQ, "drop" sends the field invalid and None leaves the card's own choice.
    A header error on one data answer per LOSS_SPACING_SLOTS makes the fabric write off a cell that the
    card served, which the next report must reconcile exactly once."""
    env = await start_loop(dut, BACKLOG_CELLS * 2 + 2000)
    n = env.nports

    # Queue the backlogs and steer the reports onto them
    for card in env.cards:
        voq = 2 * card.port
        card.add_cells(card.port, 0, BACKLOG_CELLS, env.slot)
        chosen = tuple(voq if field == "voq" else field for field in (field_a, field_b))
        steer_reports(card, lambda slot, chosen=chosen: chosen)
    await env.wait_slots(SETTLE_SLOTS)

    # Hit one data answer per spacing on every port
    first = env.slot + 4
    for pcs in env.pcs:
        for index in range(LOSSES_PER_PORT):
            pcs.schedule(first + index * LOSS_SPACING_SLOTS + pcs.port, HEADER_BIT)
    env.log.info(f"slot {env.slot}: {LOSSES_PER_PORT} answer header errors scheduled per port from slot {first}")
    await env.wait_slot(first + LOSSES_PER_PORT * LOSS_SPACING_SLOTS + n)

    # Drain and compare the counters with one reconcile per lost data answer
    await env.drain()
    counters = await env.check_accounting()
    wrong = []
    for port in range(n):
        lost = len(env.pcs[port].injected(HEADER_BIT, crc.CELL_DATA))
        if lost != LOSSES_PER_PORT:
            wrong.append(f"port {port}: {lost} header errors hit data cells, expected {LOSSES_PER_PORT}")
        if counters[port]["RECONCILES"] != lost:
            wrong.append(f"port {port}: RECONCILES {counters[port]['RECONCILES']}, expected {lost}")
        if counters[port]["EMPTY_SLOTS"]:
            wrong.append(f"port {port}: EMPTY_SLOTS {counters[port]['EMPTY_SLOTS']}, expected 0")
        if counters[port]["PROTOCOL_ERRORS"]:
            wrong.append(f"port {port}: PROTOCOL_ERRORS {counters[port]['PROTOCOL_ERRORS']}, expected 0")
    env.log.info(f"slot {env.slot}: RECONCILES {[counters[p]['RECONCILES'] for p in range(n)]}")
    if wrong:
        env.fail(f"slot {env.slot}: " + "; ".join(wrong))


@cocotb.test()
async def answer_then_report_a(dut):
    """Report A names the answered VOQ in every slot and report B is left out, so A is applied in the
    cycle after the answer."""
    await back_to_back_events(dut, field_a="voq", field_b="drop")


@cocotb.test()
async def report_a_then_report_b(dut):
    """Reports A and B both name the answered VOQ in every slot: B is applied in the cycle after A and
    must not reconcile a second time."""
    await back_to_back_events(dut, field_a="voq", field_b="voq")


@cocotb.test()
async def report_b_then_grant(dut):
    """Report B names the answered VOQ in every slot, so B and the VOQ's next grant are applied in
    consecutive cycles and report A two cycles before the grant is left to the card's own walk."""
    await back_to_back_events(dut, field_a=None, field_b="voq")


@cocotb.test()
async def late_answer_reconciled_once(dut):
    """Input 2 holds 3 cells for output 5 and answers its first grant one slot late. The late cell is
    dropped as a mismatch or as unexpected, and the VOQ's next report carries a grant count one ahead of
    the fabric's charged count less the grants in flight. That report must reconcile exactly once and the
    other two cells must be delivered. Until the report arrives the estimate holds the dropped cell, and
    every write-off of a grant on it restores it, so it can be granted again. Every grant answered idle,
    other than the late slot, must have been decided before commit could see that report."""
    env = await start_loop(dut, 1000)
    card = env.cards[2]
    voq = 2 * 5
    reported = []
    own_report = card._report

    def report(index, slot):
        reported.append((slot, index))
        return own_report(index, slot)

    # Log every report and defer the first answer by one slot
    card._report = report
    card.late_next.append((1, None))
    card.add_cells(5, 0, 3, env.slot)
    await env.wait_slots(SETTLE_SLOTS)
    await env.drain()
    counters = await env.check_accounting(allow_fabric_drops=True)
    counts = counters[2]

    # Find the late cell, the first report of the VOQ from its slot on, and the idle answers
    late = [answer for answer in card.answers if answer.late_by]
    empty = [answer for answer in card.answers if answer.empty]
    delivered = sum(1 for key in env.received_cells() if key[0] == 2)
    wrong = []
    if len(late) != 1 or card.late_next or card.late_pending:
        env.fail(f"slot {env.slot} port 2: {len(late)} late answers sent, expected 1")
    late_slot = late[0].grant.answer_slot + late[0].late_by
    first_report = min((slot for slot, index in reported if index == voq and slot >= late_slot), default=None)
    excess = [answer.grant.tx_slot for answer in empty if answer.deferred_to is None]
    env.log.info(
        f"slot {env.slot}: port 2 counters {counts}, late cell in slot {late_slot}, next report of the VOQ in slot "
        f"{first_report}, idle answers to grants of tx slots {excess} besides the late slot, {delivered} cells delivered"
    )
    if counts["MISMATCHES"] + counts["UNEXPECTED"] != 1:
        wrong.append(f"MISMATCHES {counts['MISMATCHES']} + UNEXPECTED {counts['UNEXPECTED']}, expected 1")
    if counts["RECONCILES"] != 1:
        wrong.append(f"RECONCILES {counts['RECONCILES']}, expected 1")
    if counts["EMPTY_SLOTS"] != len(empty):
        wrong.append(f"EMPTY_SLOTS {counts['EMPTY_SLOTS']}, card answered {len(empty)} grants idle")
    if first_report is None or any(tx_slot > first_report + REPORT_TO_GRANT_SLOTS for tx_slot in excess):
        wrong.append(f"grants of tx slots {excess} answered idle, after the report of slot {first_report}")
    if delivered != 2:
        wrong.append(f"{delivered} cells of port 2 delivered, expected 2")
    if wrong:
        env.fail(f"slot {env.slot} port 2: " + "; ".join(wrong))


@cocotb.test()
async def reports_withheld_across_count_wrap(dut):
    """Input 0 holds 4,400 cells for output 1 and reports the VOQ at 4,095 cells. Its reports of that VOQ
    are then withheld for 4,200 slots, as if every one were lost, while its 12-bit grant counts wrap.
    The fabric must grant exactly 4,095 less the grants in flight at the last report and then stop,
    because its charged count can never run a whole count modulus ahead of the reported one."""
    env = await start_loop(dut, WRAP_CELLS * 2 + 2000)
    card = env.cards[0]
    voq = 2 * 1
    withheld = {"from": None, "until": None, "last": None}

    def choose(slot):
        if withheld["from"] is None or not withheld["from"] <= slot < withheld["until"]:
            return (None, None)
        if slot == withheld["from"]:
            withheld["last"] = card.last_reported[voq]
        return ("drop", "drop")

    # Queue the backlog and let the fabric see it reported
    steer_reports(card, choose)
    card.add_cells(1, 0, WRAP_CELLS, env.slot)
    await env.wait_slots(SETTLE_SLOTS)

    # Withhold the VOQ's reports from a slot whose cell is not built yet
    withheld["from"] = env.slot + 2
    withheld["until"] = withheld["from"] + WRAP_WINDOW_SLOTS
    await env.wait_slot(withheld["from"] + 1)
    last_report = withheld["last"]
    if last_report is None or len(card.voq[voq]) < REPORTED_OCCUPANCY_MAX:
        env.fail(f"slot {env.slot}: VOQ (0, 1, 0) last reported in slot {last_report} with {len(card.voq[voq])} cells left")
    in_flight = sum(
        1
        for tx_slot in range(last_report - LOOP_LATENCY + 1, last_report + 1)
        if env.grants_by_slot.get(tx_slot, {}).get(0) == (1, 0)
    )
    env.log.info(
        f"slot {env.slot}: last report of VOQ (0, 1, 0) in slot {last_report}, {in_flight} grants in flight, "
        f"reports withheld until slot {withheld['until']}"
    )
    await env.wait_slot(withheld["until"])

    # Count the grants charged after the last report and before the first one after the window
    granted = sum(
        1
        for tx_slot in range(last_report + 1, withheld["until"] + 1)
        if env.grants_by_slot.get(tx_slot, {}).get(0) == (1, 0)
    )
    expected = REPORTED_OCCUPANCY_MAX - in_flight
    env.log.info(f"slot {env.slot}: {granted} grants while reports were withheld, expected {expected}")
    await env.drain()
    counters = await env.check_accounting()
    wrong = []
    if granted != expected:
        wrong.append(f"{granted} grants to VOQ (0, 1, 0) while its reports were withheld, expected {expected}")
    if counters[0]["EMPTY_SLOTS"]:
        wrong.append(f"port 0: EMPTY_SLOTS {counters[0]['EMPTY_SLOTS']}, expected 0")
    if card.stats.sent_data != WRAP_CELLS or card.grant_count[voq] != WRAP_CELLS % GRANT_COUNT_MOD:
        wrong.append(f"{card.stats.sent_data} cells sent, grant count {card.grant_count[voq]}: the count did not wrap once")
    if wrong:
        env.fail(f"slot {env.slot}: " + "; ".join(wrong))


TESTCASES = (
    "answer_then_report_a",
    "report_a_then_report_b",
    "report_b_then_grant",
    "late_answer_reconciled_once",
    "reports_withheld_across_count_wrap",
)


@pytest.mark.parametrize("nports, testcase", cases(TESTCASES))
def test_top_loop(nports, testcase):
    run_top(__file__, nports, testcase)
