"""Top-level protocol error tests."""

import os

import cocotb
import pytest

from tb import crc
from tb.env import Env, uniform_rates
from tb.top_run import BUILDS, run_top

VOQ_LIMIT = 4
CLAMP_INPUT = 0
CLAMP_OUTPUT = 1
CLAMP_CELLS = 12
CLAMP_WAIT_SLOTS = 200
FREED_PORT = 2
FREED_AHEAD = 5
OUT_OF_RANGE_INPUT = 1
OUT_OF_RANGE_PORT = 9
SETTLE_SLOTS = 20
CLAMPED_LIMIT = 2
CLAMPED_OUTPUT = 2
IRQ_PROTOCOL_ERROR = 1 << 2
LIGHT_LOAD = 0.3
LIGHT_SLOTS = 200


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def record_reports(card):
    """Wrap the card's cell builder and list every report it puts in an uplink header."""
    sent = []
    build = card.build_cell

    def build_cell(slot):
        cell, cell_type = build(slot)
        fields, crc_ok = crc.header_fields(cell[: crc.HDR_BYTES])
        if crc_ok:
            header = crc.UpHeader.unpack(fields)
            sent.extend((slot, report) for report in (header.report_a, header.report_b) if report.valid)
        return cell, cell_type

    card.build_cell = build_cell
    return sent


def record_freed(card):
    """Wrap the card's downlink header reader and list (tx slot, freed counts) of every good header."""
    seen = []
    read = card.downlink_header

    def downlink_header(tx_slot, header):
        fields, crc_ok = crc.header_fields(header)
        if crc_ok:
            seen.append((tx_slot, crc.DownHeader.unpack(fields).freed))
        return read(tx_slot, header)

    card.downlink_header = downlink_header
    return seen


def send_freed_ahead(card, slot, ahead_by):
    """Make `card` send, in the uplink cell of `slot` only, freed counts that are `ahead_by` (class 0,
    class 1) ahead of its true ones, and return the counts it will send."""
    honest = card.freed()
    ahead = tuple((count + extra) & crc.COUNT_MASK for count, extra in zip(honest, ahead_by))
    honest_freed = card.freed
    build = card.build_cell
    state = {"ahead": False}

    # Switch the freed counts while the chosen slot's cell is built
    def build_cell(cell_slot):
        state["ahead"] = cell_slot == slot
        try:
            return build(cell_slot)
        finally:
            state["ahead"] = False

    card.freed = lambda: ahead if state["ahead"] else honest_freed()
    card.build_cell = build_cell
    return ahead


async def check_protocol_errors(env, expected, where):
    """PROTOCOL_ERRORS of every port equals `expected` ({port: count}, zero elsewhere), and IRQ_STATUS has
    protocol_error set exactly when one was counted."""
    counts = await env.read_counters(names=("PROTOCOL_ERRORS",))
    wrong = [
        f"port {port} {counts[port]['PROTOCOL_ERRORS']}, expected {expected.get(port, 0)}"
        for port in range(env.nports)
        if counts[port]["PROTOCOL_ERRORS"] != expected.get(port, 0)
    ]
    status = await env.apb.read_reg("IRQ_STATUS")
    if bool(status & IRQ_PROTOCOL_ERROR) != any(expected.values()):
        wrong.append(f"IRQ_STATUS {status:#x}")
    if wrong:
        env.fail(f"slot {env.slot}: {where}: PROTOCOL_ERRORS {'; '.join(wrong)}")


@cocotb.test()
async def voq_limit_clamps_reports(dut):
    """With VOQ_LIMIT 4 and L 8, input 0 holds 12 cells for output 1 and reports them. Every report above
    the limit counts one protocol error on port 0, and the clamped occupancy is used, so at most 4 grants
    of the VOQ are in flight in any L consecutive tx slots (12 cells alone would allow L). No grant is
    answered idle, and every cell is delivered once."""
    env = await start_env(dut, 4000)
    card = env.cards[CLAMP_INPUT]
    reports = record_reports(card)
    await env.bring_up(registers={"VOQ_LIMIT": VOQ_LIMIT})
    await env.apb.write_reg("IRQ_STATUS", 0xF)
    start = env.slot + 2
    card.add_cells(CLAMP_OUTPUT, 0, CLAMP_CELLS, start)
    await env.wait_slot(start + CLAMP_WAIT_SLOTS)
    await env.drain()

    # Count the reports above the limit, which can only name the loaded VOQ
    above = [(slot, report.occupancy) for slot, report in reports if report.occupancy > VOQ_LIMIT]
    env.log.info(f"slot {env.slot}: {len(above)} reports above VOQ_LIMIT {VOQ_LIMIT}, first {above[:4]}")
    if not above:
        env.fail(f"slot {env.slot}: the card sent no report above VOQ_LIMIT, so the clamp was not exercised")
    await check_protocol_errors(env, {CLAMP_INPUT: len(above)}, "reports above VOQ_LIMIT")

    # Count the grants in flight
    grants = sorted(grant.tx_slot for grant in card.grant_log if (grant.port, grant.cls) == (CLAMP_OUTPUT, 0))
    busiest = max(sum(1 for slot in grants if first <= slot < first + env.latency) for first in grants)
    env.log.info(f"slot {env.slot}: {len(grants)} grants, at most {busiest} in {env.latency} consecutive tx slots")
    if busiest > VOQ_LIMIT:
        env.fail(f"slot {env.slot}: {busiest} grants of the VOQ within {env.latency} tx slots, clamped limit {VOQ_LIMIT}")
    if card.stats.sent_idle_granted:
        env.fail(f"slot {env.slot}: {card.stats.sent_idle_granted} grants answered idle")
    await env.check_accounting()


@cocotb.test()
async def freed_ahead_refused(dut):
    """Port 2's card sends, once, a class-0 freed count 5 ahead of what the fabric granted to output 2. The
    count is refused: PROTOCOL_ERRORS of port 2 is 1, protocol_error is set in IRQ_STATUS, and every
    later downlink header of port 2 carries the freed counts of before. Traffic then runs with every cell
    delivered once."""
    env = await start_env(dut, 4000)
    card = env.cards[FREED_PORT]
    freed_seen = record_freed(card)
    await env.bring_up()
    await env.apb.write_reg("IRQ_STATUS", 0xF)
    honest = card.freed()
    slot = env.slot + 4
    ahead = send_freed_ahead(card, slot, (FREED_AHEAD, 0))
    env.log.info(f"slot {env.slot}: port {FREED_PORT} sends freed {ahead} in slot {slot}, granted {honest}")
    await env.wait_slot(slot + SETTLE_SLOTS)
    await check_protocol_errors(env, {FREED_PORT: 1}, "one freed count ahead of granted")
    later = [counts for tx_slot, counts in freed_seen if tx_slot > slot]
    if not later or any(counts != honest for counts in later):
        env.fail(f"slot {env.slot}: port {FREED_PORT} downlink freed counts {sorted(set(later))}, expected {honest}")
    first = env.slot + 2
    env.set_load(uniform_rates(env.nports, LIGHT_LOAD), first, first + LIGHT_SLOTS)
    await env.wait_slot(first + LIGHT_SLOTS)
    await env.drain()
    await env.check_accounting()


@cocotb.test()
async def report_port_out_of_range(dut):
    """On the 8-port build input 1 sends one report that names port 9. It counts one protocol error on
    port 1 and is refused: no grant names a port outside the build, and the other reports keep the
    traffic running with every cell delivered once."""
    env = await start_env(dut, 4000)
    card = env.cards[OUT_OF_RANGE_INPUT]
    await env.bring_up()
    await env.apb.write_reg("IRQ_STATUS", 0xF)
    slot = env.slot + 4
    bad = crc.Report(1, OUT_OF_RANGE_PORT, 0, 3, 0)
    card.report_override[slot] = (bad, crc.Report())
    await env.wait_slot(slot + SETTLE_SLOTS)
    await check_protocol_errors(env, {OUT_OF_RANGE_INPUT: 1}, f"a report naming port {OUT_OF_RANGE_PORT}")
    first = env.slot + 2
    env.set_load(uniform_rates(env.nports, LIGHT_LOAD), first, first + LIGHT_SLOTS)
    await env.wait_slot(first + LIGHT_SLOTS)
    await env.drain()
    await env.check_accounting()


@cocotb.test()
async def three_protocol_errors_in_one_cell(dut):
    """On the 8-port build, with VOQ_LIMIT 2, one uplink cell of input 1 carries all three protocol errors:
    report A names VOQ (2, 0) with occupancy 3, report B names port 9, and its class-0 freed count is 5
    ahead of what the fabric granted to output 1. Each is counted, so PROTOCOL_ERRORS of port 1 is 3. The
    clamped occupancy of 2 is used, so one or two grants reach the VOQ before its next report and are
    answered idle, each counted in EMPTY_SLOTS, and every cell of a later run is delivered once."""
    env = await start_env(dut, 4000)
    card = env.cards[OUT_OF_RANGE_INPUT]
    await env.bring_up(registers={"VOQ_LIMIT": CLAMPED_LIMIT})
    await env.apb.write_reg("IRQ_STATUS", 0xF)
    slot = env.slot + 4

    # Load one cell with every protocol error
    over = crc.Report(1, CLAMPED_OUTPUT, 0, CLAMPED_LIMIT + 1, card.grant_count[2 * CLAMPED_OUTPUT])
    card.report_override[slot] = (over, crc.Report(1, OUT_OF_RANGE_PORT, 0, 3, 0))
    send_freed_ahead(card, slot, (FREED_AHEAD, 0))
    env.log.info(f"slot {env.slot}: input {card.port} sends three protocol errors in slot {slot}")
    await env.wait_slot(slot + SETTLE_SLOTS)
    await check_protocol_errors(env, {OUT_OF_RANGE_INPUT: 3}, "three protocol errors in one uplink cell")

    # Check that the clamped occupancy was used
    idle = card.stats.sent_idle_granted
    empty = await env.apb.read_reg("EMPTY_SLOTS", port=OUT_OF_RANGE_INPUT)
    env.log.info(f"slot {env.slot}: {idle} grants answered idle on the clamped VOQ, EMPTY_SLOTS {empty}")
    if not 1 <= idle <= CLAMPED_LIMIT or empty != idle:
        env.fail(f"slot {env.slot}: {idle} grants answered idle and EMPTY_SLOTS {empty}, expected 1 to {CLAMPED_LIMIT} and equal")
    first = env.slot + 2
    env.set_load(uniform_rates(env.nports, LIGHT_LOAD), first, first + LIGHT_SLOTS)
    await env.wait_slot(first + LIGHT_SLOTS)
    await env.drain()
    await env.check_accounting()


@pytest.mark.parametrize("nports", BUILDS)
@pytest.mark.parametrize("testcase", ["voq_limit_clamps_reports", "freed_ahead_refused"])
def test_top_protocol_errors(nports, testcase):
    run_top(__file__, nports, testcase)


@pytest.mark.parametrize("testcase", ["report_port_out_of_range", "three_protocol_errors_in_one_cell"])
def test_top_protocol_errors_small_build(testcase):
    run_top(__file__, 8, testcase)
