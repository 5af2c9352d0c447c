"""Top-level datapath tests: bring-up, idle cells, no data without a grant, forwarding and accounting, credit"""

import os

import cocotb
import numpy as np
import pytest

from tb import crc
from tb.env import Env, uniform_rates
from tb.linecard import LineCard
from tb.top_run import cases, run_top

IDLE_SLOTS = 300
LOAD_SLOTS = {8: 2000, 32: 400}
LIGHT_LOAD = 0.3
RESYNC_SLACK_SLOTS = 8
CREDIT_LIMITS = (5, 3)
CREDIT_CELLS = {8: 2, 32: 1}
CREDIT_HOLD_SLOTS = 200
LATENCY_MIN = 2
LATENCY_MAX = 64
LATENCY_LOAD = 0.6
LATENCY_LOAD_SLOTS = {8: 800, 32: 300}


def report_round(nports):
    """Slots of one full report round (interface specification, Loop contract)."""
    return 32 if nports == 32 else 2 * nports


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def check_idle_downlink(env, first_slot):
    """Every card read only idle cells since `first_slot`: no grant, nothing delivered."""
    for card in env.cards:
        if card.stats.received_data:
            env.fail(f"slot {env.slot} port {card.port}: {card.stats.received_data} data cells left the fabric")
        late = [grant for grant in card.grant_log if grant.tx_slot >= first_slot]
        if late:
            env.fail(f"slot {env.slot} port {card.port}: granted with no data offered, first {late[0]}")
        if card.last_delivered != (0, 0):
            env.fail(f"slot {env.slot} port {card.port}: delivered counts {card.last_delivered}, expected (0, 0)")


@cocotb.test()
async def ports_come_up(dut):
    """Ports stay DOWN after reset without admin enable, then pass RESYNC to UP: DOWN -> RESYNC -> UP
    in the downlink fence state, UP no sooner than one full report round after RESYNC. Idle cells carry
    control-only headers with good CRC-16 and zero payload throughout (checked by the card models)."""
    env = await start_env(dut, 2000)
    round_slots = report_round(env.nports)
    await env.wait_slot(IDLE_SLOTS)
    for card in env.cards:
        if card.fence_history != [(card.fence_history[0][0], crc.FENCE_DOWN)]:
            env.fail(f"slot {env.slot} port {card.port}: fence history {card.fence_history}, expected DOWN only")
        if card.stats.received_idle < IDLE_SLOTS - 2:
            env.fail(f"slot {env.slot} port {card.port}: {card.stats.received_idle} idle cells read, expected every slot")
    states = await env.read_port_states()
    if any(states):
        env.fail(f"slot {env.slot}: PORT_STATE {states}, expected all DOWN")
    check_idle_downlink(env, 0)
    await env.bring_up()
    for card in env.cards:
        states = [state for _, state in card.fence_history]
        if states != [crc.FENCE_DOWN, crc.FENCE_RESYNC, crc.FENCE_UP]:
            env.fail(f"slot {env.slot} port {card.port}: fence history {card.fence_history}, expected DOWN, RESYNC, UP")
        resync_slot = card.fence_history[1][0]
        up_slot = card.fence_history[2][0]
        if not round_slots <= up_slot - resync_slot <= round_slots + RESYNC_SLACK_SLOTS:
            env.fail(
                f"port {card.port}: RESYNC at tx slot {resync_slot}, UP at {up_slot}: "
                f"expected one report round of {round_slots} to {round_slots + RESYNC_SLACK_SLOTS} slots"
            )
    await env.wait_slots(IDLE_SLOTS)
    check_idle_downlink(env, 0)
    counters = await env.read_counters()
    for port, counts in counters.items():
        for name in ("FORWARDED", "HEADER_ERRORS", "MISMATCHES", "UNEXPECTED", "EMPTY_SLOTS", "PAYLOAD_ERRORS",
                     "FRAMING_ERRORS", "FENCED", "PCS_ERRORS", "PROTOCOL_ERRORS"):
            if counts[name]:
                env.fail(f"slot {env.slot} port {port}: {name} {counts[name]} with idle traffic, expected 0")


@cocotb.test()
async def no_data_without_admin_enable(dut):
    """With data offered but every port admin-disabled, no port leaves DOWN, no grant is issued and no
    data cell ever leaves the fabric; the cells stay queued in the cards."""
    env = await start_env(dut, 2000)
    env.set_load(uniform_rates(env.nports, LIGHT_LOAD), 4, 4 + IDLE_SLOTS)
    await env.configure(latency=env.latency, admin_enable=0)
    await env.wait_slot(IDLE_SLOTS + 50)
    check_idle_downlink(env, 0)
    queued = sum(card.occupancy_total() for card in env.cards)
    offered = env.offered(0, IDLE_SLOTS + 4)
    if queued != offered:
        env.fail(f"slot {env.slot}: cards hold {queued} cells, {offered} offered and none may leave")
    states = await env.read_port_states()
    if any(states):
        env.fail(f"slot {env.slot}: PORT_STATE {states}, expected all DOWN")
    counters = await env.read_counters(names=("FORWARDED", "UNEXPECTED", "FENCED"))
    for port, counts in counters.items():
        if any(counts.values()):
            env.fail(f"slot {env.slot} port {port}: {counts}, expected all 0 with no cell sent")


@cocotb.test()
async def forwarding_and_accounting(dut):
    """Uniform load 0.3 on every port: every cell is delivered exactly once to its own output with a good
    CRC-32 and no marks, the downlink delivered counts step by one per data cell, the trace's final
    grants equal the downlink grants, grants form a partial permutation, and FORWARDED per input equals
    the cells delivered from it."""
    env = await start_env(dut, 6000)
    await env.bring_up()
    first = env.slot + 2
    last = first + LOAD_SLOTS[env.nports]
    env.set_load(uniform_rates(env.nports, LIGHT_LOAD), first, last)
    await env.wait_slot(last)
    await env.drain()
    offered = env.offered(first, last)
    received = env.received_cells()
    if len(received) != offered:
        env.fail(f"slot {env.slot}: {len(received)} cells delivered, {offered} offered")
    for key, (port, cell) in received.items():
        if any(cell.marks) or not cell.crc_ok:
            env.fail(f"tx slot {cell.tx_slot} port {port}: cell {key} marks {cell.marks} crc_ok {cell.crc_ok}")
    checked = env.check_trace(first, env.slot - 2)
    if checked < (env.slot - 2 - first) // 2:
        env.fail(f"slot {env.slot}: only {checked} trace records matched the downlink grants")
    await env.check_accounting()


async def loop_latency_run(dut, latency, phases):
    """Uniform load at loop latency `latency` with the card phases given: every offered cell is delivered
    once, unmarked and with a good CRC-32, the trace grants equal the downlink grants, and no slot is
    counted empty, mismatched or unexpected, because no fault is injected."""
    env = await start_env(dut, 6000, latency=latency, phases=phases)
    await env.bring_up()
    first = env.slot + 2
    last = first + LATENCY_LOAD_SLOTS[env.nports]
    env.set_load(uniform_rates(env.nports, LATENCY_LOAD), first, last)
    await env.wait_slot(last)
    await env.drain()
    offered = env.offered(first, last)
    received = env.received_cells()
    env.log.info(f"slot {env.slot}: L = {latency}, {len(received)} cells delivered of {offered} offered")
    if len(received) != offered:
        env.fail(f"slot {env.slot}: L = {latency}: {len(received)} cells delivered, {offered} offered")
    for key, (port, cell) in received.items():
        if any(cell.marks) or not cell.crc_ok:
            env.fail(f"tx slot {cell.tx_slot} port {port}: cell {key} marks {cell.marks} crc_ok {cell.crc_ok}")
    checked = env.check_trace(first, env.slot - 2)
    if checked < (env.slot - 2 - first) // 2:
        env.fail(f"slot {env.slot}: only {checked} trace records matched the downlink grants")
    counters = await env.check_accounting()
    for port, counts in counters.items():
        lost = {name: counts[name] for name in ("EMPTY_SLOTS", "MISMATCHES", "UNEXPECTED", "FENCED") if counts[name]}
        if lost:
            env.fail(f"slot {env.slot} port {port}: L = {latency}: {lost} with no fault injected")


@cocotb.test()
async def shortest_loop_latency(dut):
    """Traffic at L = 2, the shortest loop latency, with every card at phase 0, 1 or 2, because a card at
    phase 3 has no cycle to react at L = 2."""
    await loop_latency_run(dut, LATENCY_MIN, [port % 3 for port in range(64)])


@cocotb.test()
async def longest_loop_latency(dut):
    """Traffic at L = 64, the longest loop latency, with cards at every phase, so up to 65 grants of a port
    are in flight and answer stamps run over a quarter of their range."""
    await loop_latency_run(dut, LATENCY_MAX, [port % 4 for port in range(64)])


@cocotb.test()
async def credit_with_egress_held(dut):
    """Every output has credit limits of 5 (class 0) and 3 (class 1), and every egress holds the cells it
    receives, so its freed counts stand still. Every input offers cells of both classes to every output;
    each output must take exactly its limit per class. Once the egress drains, the freed counts return the
    credit and every cell is delivered once."""
    env = await start_env(dut, 3000)
    await env.bring_up()
    await env.configure(credit_limits={port: CREDIT_LIMITS for port in range(env.nports)})
    for card in env.cards:
        card.drain_rate = 0.0

    # Offer more cells than the limits allow
    start = env.slot
    cells = CREDIT_CELLS[env.nports]
    for card in env.cards:
        for output in range(env.nports):
            for cls in (0, 1):
                card.add_cells(output, cls, cells, start)
    await env.wait_slots(CREDIT_HOLD_SLOTS)

    # Check each output took its limit per class
    for card in env.cards:
        taken = [0, 0]
        for cell in card.received.values():
            if cell.tx_slot > start:
                taken[cell.cls] += 1
        if tuple(taken) != CREDIT_LIMITS:
            env.fail(f"slot {env.slot} output {card.port}: took {tuple(taken)} cells per class with egress held, limits {CREDIT_LIMITS}")
    env.log.info(f"slot {env.slot}: every output took {CREDIT_LIMITS} cells per class with egress held")

    # Release the egress and drain
    for card in env.cards:
        card.drain_rate = float("inf")
    await env.drain()
    await env.check_accounting()


def test_cell_format_model():
    """CRC-16/CCITT-FALSE and CRC-32 give their catalogue check values; uplink and downlink headers
    round-trip through pack and unpack; a field lands on the bit the specification's table names."""
    assert crc.crc16(b"123456789") == 0x29B1
    assert crc.crc32(b"123456789") == 0xCBF43926
    up = crc.UpHeader(
        cell_type=1, dest=21, cls=1, stamp=0xA5,
        report_a=crc.Report(1, 30, 1, 0xABC, 0x123), report_b=crc.Report(1, 2, 0, 0x456, 0xFED),
        freed=(0x1234, 0xBEEF),
    )
    assert crc.UpHeader.unpack(up.pack()) == up
    assert up.pack() >> 108 & 3 == 1 and up.pack() >> 94 & 0xFF == 0xA5 and up.pack() >> 16 & 0xFFFF == 0xBEEF
    down = crc.DownHeader(
        cell_type=1, source=17, cls=1, mark_crc_error=1, grant_valid=1, grant_port=9, grant_cls=1,
        grant_stamp=0x3C, fence_state=crc.FENCE_DEGRADED, delivered=(7, 65535), freed=(1, 2),
    )
    assert crc.DownHeader.unpack(down.pack()) == down
    assert down.pack() >> 81 & 1 == 1 and down.pack() >> 66 & 0xFF == 0x3C and down.pack() >> 48 & 0xFFFF == 65535
    header = crc.header_bytes(up.pack())
    fields, crc_ok = crc.header_fields(header)
    assert crc_ok and fields == up.pack()
    assert header[14] == crc.crc16(header[:14]) >> 8
    for bit in range(128):
        assert not crc.header_fields(crc.flip_bit(header, bit))[1], f"flip of header bit {bit} not detected"
    payload = crc.build_payload(3, 5, 1, 77, 1000)
    data = crc.parse_payload(payload)
    assert (data.source, data.dest, data.cls, data.seq, data.arrival_slot, data.crc_ok) == (3, 5, 1, 77, 1000, True)
    assert not crc.parse_payload(crc.flip_bit(payload, 100)).crc_ok


def test_linecard_answers_model():
    """The card answers a grant at its answer slot with a data cell of the granted VOQ carrying the
    stamp, answers idle when the VOQ is empty, counts grants served mod 4096 in its reports, and frees
    a cell at the next good header once it no longer holds it."""
    failures = []
    card = LineCard(2, 8, 4, 5, np.random.default_rng(1), failures.append)
    card.add_cells(dest=6, cls=0, count=1, slot=0)
    grant = crc.DownHeader(grant_valid=1, grant_port=6, grant_cls=0, grant_stamp=14, fence_state=crc.FENCE_UP)
    card.downlink_header(10, crc.header_bytes(grant.pack()))
    card.downlink_cell(10, crc.build_cell(grant.pack()))
    second = crc.DownHeader(grant_valid=1, grant_port=6, grant_cls=0, grant_stamp=15, fence_state=crc.FENCE_UP)
    card.downlink_header(11, crc.header_bytes(second.pack()))
    card.downlink_cell(11, crc.build_cell(second.pack()))
    cell, cell_type = card.build_cell(14)
    up = crc.UpHeader.unpack(crc.header_fields(cell)[0])
    assert cell_type == crc.CELL_DATA and (up.dest, up.cls, up.stamp) == (6, 0, 14)
    cell, cell_type = card.build_cell(15)
    assert cell_type == crc.CELL_IDLE and card.stats.sent_idle_granted == 1
    assert card.grant_count[12] == 1
    data = crc.DownHeader(cell_type=1, source=6, cls=1, delivered=(0, 1), fence_state=crc.FENCE_UP)
    card.drain_rate = 0.0
    card.downlink_header(16, crc.header_bytes(data.pack()))
    card.downlink_cell(16, crc.build_cell(data.pack(), crc.build_payload(6, 2, 1, 0, 3)))
    assert card.freed() == (0, 0) and card.held == [0, 1]
    card.drain_rate = 1.0
    card.build_cell(17)
    assert card.freed() == (0, 1)
    assert failures == [], failures


@pytest.mark.parametrize(("nports", "testcase"), cases(["ports_come_up", "no_data_without_admin_enable", "forwarding_and_accounting", "shortest_loop_latency", "longest_loop_latency", "credit_with_egress_held"], ((32, "credit_with_egress_held"), (32, "shortest_loop_latency"), (32, "longest_loop_latency"))))
def test_top_datapath(nports, testcase):
    run_top(__file__, nports, testcase)
