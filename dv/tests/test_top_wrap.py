"""Top-level grant count wrap on both builds."""

import cocotb
import pytest

from model.params import OCC_MOD
from tb.top_run import cases, run_top
from test_top_sched import SETTLE_SLOTS, finish, start_sched

# Start every card's count close to the wrap, as a card does that kept its counts over a fabric reset
CARRIED_COUNT = OCC_MOD - 96
CELLS_PER_VOQ = 256
FULL_SLOTS = 160


def log_reports(card, reports):
    """Append (slot, VOQ index, grant count) to `reports` for every valid report the card sends."""
    build_report = card._report

    def logged(voq, slot):
        report = build_report(voq, slot)
        if report.valid:
            reports.append((slot, voq, report.grant_count))
        return report

    card._report = logged


def wrap_slots(reports, voq):
    """Slots whose report of `voq` carries 4095 or a count that wrapped since the VOQ's previous report."""
    slots = []
    previous = None
    for slot, reported, count in reports:
        if reported != voq:
            continue
        if count == OCC_MOD - 1 or (previous is not None and count < previous):
            slots.append(slot)
        previous = count
    return slots


@cocotb.test()
async def grant_count_carried_wrap(dut):
    """Input p holds 256 high-class cells for output p, and its card's grant count for that VOQ starts at
    4,000, as after a fabric reset that the card did not see. The VOQ is granted in every slot, so its
    count wraps from 4095 to 0 about 96 slots into the service while the VOQ is still reported (at least
    every 16 slots on the 8-port build, every 32 on the 32-port build). Every port sees a report of a
    wrapped count and a grant of the same VOQ in one slot, and every tx slot of the service window carries
    a grant on every input. No grant is answered idle, RECONCILES and PROTOCOL_ERRORS equal the tracker model's
    counts, each card's final count is 4,000 plus 256 mod 4096, and every cell is delivered once."""
    reports = {}

    # Preset the counts and the cells before the ports come up
    def preload(env):
        for card in env.cards:
            voq = 2 * card.port
            card.grant_count[voq] = CARRIED_COUNT
            card.add_cells(card.port, 0, CELLS_PER_VOQ, env.slot)
            reports[card.port] = []
            log_reports(card, reports[card.port])

    env, monitor = await start_sched(dut, CELLS_PER_VOQ + 2000, preload=preload)
    n = env.nports
    first = env.slot + SETTLE_SLOTS
    monitor.enabled = True
    await env.wait_slot(first + FULL_SLOTS)
    monitor.enabled = False
    env.log.info(f"slot {env.slot}: checking {FULL_SLOTS} tx slots from {first}")
    extra = []

    # Check that every input was granted in every slot of the window
    short = [slot for slot in range(first, first + FULL_SLOTS) if len(env.grants_by_slot.get(slot, {})) != n]
    if short:
        extra.append(f"{len(short)} tx slots without {n} grants, first {short[:4]}: {env.grants_by_slot.get(short[0])}")

    # Check a wrapped report and a grant of the same VOQ in one slot on every port
    paired = {}
    for card in env.cards:
        voq = 2 * card.port
        slots = wrap_slots(reports[card.port], voq)
        granted = [slot for slot in slots if env.grants_by_slot.get(slot + 1, {}).get(card.port) == (card.port, 0)]
        paired[card.port] = granted
        if not paired[card.port]:
            extra.append(
                f"port {card.port}: no slot with a wrapped report and a grant of VOQ ({card.port}, 0); "
                f"wrapped reports in slots {slots}"
            )
    env.log.info(f"slots with a wrapped report and a grant of the VOQ, per port: {paired}")

    await env.drain()
    counters = await env.check_accounting()

    # Compare the counts with the card and the tracker model
    for card in env.cards:
        port = card.port
        expected_count = (CARRIED_COUNT + CELLS_PER_VOQ) % OCC_MOD
        if card.grant_count[2 * port] != expected_count:
            extra.append(f"port {port}: card grant count {card.grant_count[2 * port]}, expected {expected_count}")
        events = monitor.tracker.events[port]
        expected = {
            "RECONCILES": events.reconciles,
            "PROTOCOL_ERRORS": events.occupancy_clamps + events.bad_report_ports,
            "EMPTY_SLOTS": 0,
        }
        for name, value in expected.items():
            if counters[port][name] != value:
                extra.append(f"port {port}: {name} {counters[port][name]}, expected {value}")
    finish(env, monitor, extra)


@pytest.mark.parametrize(("nports", "testcase"), cases(["grant_count_carried_wrap"]))
def test_top_wrap(nports, testcase):
    run_top(__file__, nports, testcase)
