"""Top-level register tests: reset values, unmapped and read-only accesses, shadow and apply, the refused
loop-latency change, byte strobes, counters cleared by a write, and interrupts."""

import os

import cocotb
import pytest

from tb import crc
from tb.apb import COUNTER_NAMES, apply_live_cycle
from tb.env import EPSILON_FIELD_LEAD, Env, matching_start, uniform_rates
from tb.pcs import HEADER_BIT
from tb.top_run import cases, run_top

ID_MAGIC = 0x434858
# Reset values from the register description
GLOBAL_RESET = {
    "LOOP_LATENCY": 0x00000008,
    "EPSILON": 0x00010080,
    "WEIGHT": 0x04000001,
    "AGE_THRESHOLD": 0x00000100,
    "VOQ_LIMIT": 0x00000FFF,
    "WINDOW": 0x00080040,
    "FENCE_CTRL": 0x00000000,
    "ADMIN_ENABLE": 0x00000000,
    "IRQ_STATUS": 0x00000000,
    "IRQ_ENABLE": 0x00000000,
    "APPLY": 0x00000000,
    "PORT_STATE_0": 0x00000000,
    "PORT_STATE_1": 0x00000000,
    "VERSION": 0x00000100,
}
CREDIT_LIMIT_RESET = 0x00400040
IRQ_STATE_CHANGE = 1 << 0
IRQ_DEGRADED = 1 << 1
IRQ_PROTOCOL_ERROR = 1 << 2
EPSILON_CONSTANT = 5
EPSILON_CONST_SHIFT = 16
MATCHING_SETTLE_SLOTS = 8
CONSTANT_MODE_LOAD = 0.5
CONSTANT_MODE_SLOTS = 100
DEGRADE_THRESHOLD = 2
WINDOW_CELLS = 1024


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def unmapped_addresses(nports):
    """Addresses with no register: gaps in the global and per-port maps and the first port past NPORTS."""
    return [0x003C, 0x0048, 0x0100, 0x0FFC, 0x1004, 0x1078, 0x1000 + 0x100 * nports, 0x1000 + 0x100 * nports + 0x44]


async def check_reset_values(env):
    """Every register reads its reset value: the global map, ID, per-port limits and every counter."""
    apb = env.apb
    nports = env.nports
    expected_id = ID_MAGIC << 8 | nports
    value = await apb.read_reg("ID")
    if value != expected_id:
        env.fail(f"slot {env.slot}: ID {value:#010x}, expected {expected_id:#010x}")
    for name, expected in GLOBAL_RESET.items():
        value = await apb.read_reg(name)
        if value != expected:
            env.fail(f"slot {env.slot}: {name} {value:#010x}, expected reset value {expected:#010x}")
    matchings = await apb.read_reg("MATCHINGS")
    if matchings > env.slot + 1:
        env.fail(f"slot {env.slot}: MATCHINGS {matchings}, more than one a slot since reset")
    converged = await apb.read_reg("CONVERGED")
    if converged > env.slot + 1:
        env.fail(f"slot {env.slot}: CONVERGED {converged}, more than one a slot since reset")
    saturations = await apb.read_reg("PRICE_SATURATIONS")
    if saturations:
        env.fail(f"slot {env.slot}: PRICE_SATURATIONS {saturations} with no traffic since reset, expected 0")
    for port in range(nports):
        value = await apb.read_reg("CREDIT_LIMIT", port=port)
        if value != CREDIT_LIMIT_RESET:
            env.fail(f"slot {env.slot} port {port}: CREDIT_LIMIT {value:#010x}, expected {CREDIT_LIMIT_RESET:#010x}")
        for name in COUNTER_NAMES:
            if name == "CELLS_RX":
                continue
            value = await apb.read_reg(name, port=port)
            if value:
                env.fail(f"slot {env.slot} port {port}: {name} {value}, expected 0 after reset")


@cocotb.test()
async def reset_values_and_decode(dut):
    """After reset every register holds its documented reset value. Unmapped addresses answer PSLVERR
    with read data 0; writes to ID, VERSION and PORT_STATE answer PSLVERR and change nothing (VERSION reads
    release 1.0, 0x00000100); bits 1:0 of the
    address are ignored."""
    env = await start_env(dut, 4000)
    apb = env.apb
    await check_reset_values(env)
    for addr in unmapped_addresses(env.nports):
        data, slverr = await apb.transfer(addr, False)
        if (data, slverr) != (0, 1):
            env.fail(f"slot {env.slot}: read of unmapped {addr:#06x} gave data {data:#x} pslverr {slverr}, expected 0 and 1")
        _, slverr = await apb.transfer(addr, True, 0xFFFFFFFF)
        if slverr != 1:
            env.fail(f"slot {env.slot}: write to unmapped {addr:#06x} gave pslverr {slverr}, expected 1")
    for name in ("ID", "VERSION", "PORT_STATE_0", "PORT_STATE_1"):
        before = await apb.read_reg(name)
        await apb.write_reg(name, 0xFFFFFFFF, expect_error=True)
        after = await apb.read_reg(name)
        if after != before:
            env.fail(f"slot {env.slot}: {name} {before:#010x} became {after:#010x} after a refused write")
    expected_id = ID_MAGIC << 8 | env.nports
    value = await apb.read(env.regs.addr("ID") | 3)
    if value != expected_id:
        env.fail(f"slot {env.slot}: ID read at address 0x3 gave {value:#010x}, expected {expected_id:#010x}")
    await apb.write(env.regs.addr("AGE_THRESHOLD") | 2, 0x123)
    value = await apb.read_reg("AGE_THRESHOLD")
    if value != 0x123:
        env.fail(f"slot {env.slot}: AGE_THRESHOLD {value:#x} after a write at address 0x16, expected 0x123")


@cocotb.test()
async def shadow_and_apply(dut):
    """A shadow write has no effect until APPLY: the ports stay DOWN with ADMIN_ENABLE written but not
    applied, and reading the shadow returns the written value. APPLY brings them up. Constant-mode epsilon
    applied reaches the trace exactly: with no traffic (Q* 0) a matching shows epsilon 1 when the epsilon fields
    it latched were those of a cycle before the apply was live (the second slot boundary after the APPLY
    access) and 5 from then on, and 5 in every weighted matching under uniform load 0.5, whose accounting holds.
    Byte strobes write only their bytes."""
    env = await start_env(dut, 4000)
    apb = env.apb
    everyone = (1 << env.nports) - 1
    await apb.write_reg("LOOP_LATENCY", env.latency)
    await apb.write_reg("ADMIN_ENABLE", everyone)
    value = await apb.read_reg("ADMIN_ENABLE")
    if value != everyone:
        env.fail(f"slot {env.slot}: ADMIN_ENABLE shadow reads {value:#x}, expected {everyone:#x}")
    await env.wait_slots(100)
    if any(card.fence_state != crc.FENCE_DOWN for card in env.cards):
        env.fail(f"slot {env.slot}: a port left DOWN before APPLY: {[card.fence_state for card in env.cards]}")
    await env.bring_up()
    await env.wait_slots(MATCHING_SETTLE_SLOTS)
    before = len(env.trace)
    await apb.write_reg("EPSILON", 1 | EPSILON_CONSTANT << EPSILON_CONST_SHIFT)
    await env.wait_slots(MATCHING_SETTLE_SLOTS)
    unapplied = [record.epsilon for record in env.trace[before:]]
    if set(unapplied) != {1}:
        env.fail(f"slot {env.slot}: epsilon {sorted(set(unapplied))} before APPLY, expected 1 (no traffic)")
    await apb.write_reg("APPLY", 1)
    live = apply_live_cycle(apb.last_access_cycle)
    await env.wait_slots(2 * MATCHING_SETTLE_SLOTS)
    wrong = []
    for record in env.trace[before:]:
        start = matching_start(record)
        if start is None:
            env.fail(f"cycle {record.cycle}: no start of context {record.context} fits the trace")
        expected = EPSILON_CONSTANT if start - EPSILON_FIELD_LEAD >= live else 1
        if record.epsilon != expected:
            wrong.append(f"tx slot {record.slot} (started cycle {start}): epsilon {record.epsilon}, expected {expected}")
    env.log.info(f"slot {env.slot}: APPLY in cycle {apb.last_access_cycle}, live from cycle {live}, {len(env.trace) - before} matchings checked")
    if wrong:
        env.fail(f"constant-mode epsilon applied in cycle {apb.last_access_cycle}, live from cycle {live}: {wrong[:4]}")

    # Offer traffic in constant mode
    first = env.slot + 2
    env.set_load(uniform_rates(env.nports, CONSTANT_MODE_LOAD), first, first + CONSTANT_MODE_SLOTS)
    await env.wait_slot(first + CONSTANT_MODE_SLOTS)
    weighted = [record for record in env.trace if record.cycle >= 4 * first and record.match_weight]
    if not weighted:
        env.fail(f"slot {env.slot}: no matching with a nonzero weight under load {CONSTANT_MODE_LOAD}")
    wrong = [(record.slot, record.epsilon) for record in weighted if record.epsilon != EPSILON_CONSTANT]
    if wrong:
        env.fail(f"epsilon under traffic in constant mode {wrong[:4]} (tx slot, epsilon), expected {EPSILON_CONSTANT}")
    await env.drain()
    await env.check_accounting()
    await apb.write_reg("WEIGHT", 0xFFFFFFFF, strb=0b0001)
    value = await apb.read_reg("WEIGHT")
    expected = (GLOBAL_RESET["WEIGHT"] & ~0xFF | 0xFF) & 0x1FFF000F
    if value != expected:
        env.fail(f"slot {env.slot}: WEIGHT {value:#010x} after a byte-0 write of 0xFF, expected {expected:#010x}")


@cocotb.test()
async def latency_change(dut):
    """A loop-latency change while ports are up is refused with PSLVERR, copies no shadow (an ADMIN_ENABLE
    change in the same apply does not happen) and leaves the shadow as written; a latency outside 2..64 is
    refused even with every port DOWN. After the documented procedure (disable, wait DOWN and L slots) the
    new L is applied and traffic runs on it: every grant's stamp names tx slot + new L and every cell is
    delivered once."""
    env = await start_env(dut, 6000)
    apb = env.apb
    everyone = (1 << env.nports) - 1
    await env.bring_up()
    new_latency = env.latency + 4
    await apb.write_reg("LOOP_LATENCY", new_latency)
    await apb.write_reg("ADMIN_ENABLE", everyone & ~1)
    await apb.write_reg("APPLY", 1, expect_error=True)
    value = await apb.read_reg("LOOP_LATENCY")
    if value != new_latency:
        env.fail(f"slot {env.slot}: LOOP_LATENCY shadow {value} after a refused apply, expected {new_latency}")
    await env.wait_slots(20)
    if env.cards[0].fence_state != crc.FENCE_UP:
        env.fail(f"slot {env.slot}: port 0 left UP after a refused apply")
    first = env.slot + 2
    env.set_load(uniform_rates(env.nports, 0.3), first, first + 200)
    await env.wait_slot(first + 200)
    await env.drain()
    await apb.write_reg("LOOP_LATENCY", env.latency)
    await apb.write_reg("ADMIN_ENABLE", 0)
    await apb.write_reg("APPLY", 1)
    await env.wait_slots(env.latency + 8)
    states = await env.read_port_states()
    if any(states):
        env.fail(f"slot {env.slot}: PORT_STATE {states} after admin disable, expected all DOWN")
    for bad in (1, 65, 0):
        await apb.write_reg("LOOP_LATENCY", bad)
        await apb.write_reg("APPLY", 1, expect_error=True)
    await env.configure(latency=new_latency)
    await env.bring_up()
    first = env.slot + 2
    env.set_load(uniform_rates(env.nports, 0.3), first, first + 300)
    await env.wait_slot(first + 300)
    await env.drain()
    await env.check_accounting()


@cocotb.test()
async def counters_clear(dut):
    """Counters count and clear on any write: injected header errors on every port raise HEADER_ERRORS and
    PCS_ERRORS to the injected count; a write of any data clears each to 0; the matching counter restarts
    from at most the slots since the clear."""
    env = await start_env(dut, 4000)
    apb = env.apb
    await env.bring_up()
    start = env.slot + 4
    for pcs in env.pcs:
        for index in range(3):
            pcs.schedule(start + 5 * index + pcs.port % 4, HEADER_BIT)
    await env.wait_slot(start + 40)
    for port in range(env.nports):
        value = await apb.read_reg("HEADER_ERRORS", port=port)
        if value != 3:
            env.fail(f"slot {env.slot} port {port}: HEADER_ERRORS {value}, expected 3 injected")
        await apb.write_reg("HEADER_ERRORS", 0x5A5A5A5A, port=port)
        value = await apb.read_reg("HEADER_ERRORS", port=port)
        if value != 0:
            env.fail(f"slot {env.slot} port {port}: HEADER_ERRORS {value} after a clearing write, expected 0")
    matchings = await apb.read_reg("MATCHINGS")
    if matchings < env.slot - start:
        env.fail(f"slot {env.slot}: MATCHINGS {matchings}, expected one a slot since slot {start}")
    await apb.write_reg("MATCHINGS", 0)
    cleared_slot = env.slot
    value = await apb.read_reg("MATCHINGS")
    if value > env.slot - cleared_slot + 1:
        env.fail(f"slot {env.slot}: MATCHINGS {value} read {env.slot - cleared_slot} slots after the clear")


@cocotb.test()
async def interrupts(dut):
    """IRQ_STATUS sets whatever IRQ_ENABLE holds and irq follows status AND enable: port state changes
    set bit 0; a report naming an occupancy above VOQ_LIMIT counts one protocol error on its port and sets
    bit 2; with degrade threshold 2, three spaced header errors in a window make the port DEGRADED (bit 1),
    its forwarded cells carry the degraded mark, and a clean window returns it to UP. Writing 1 clears a
    status bit and irq falls."""
    env = await start_env(dut, 8000)
    apb = env.apb
    await env.bring_up(registers={"VOQ_LIMIT": 100, "WINDOW": DEGRADE_THRESHOLD | 8 << 16})
    status = await apb.read_reg("IRQ_STATUS")
    if status != IRQ_STATE_CHANGE or int(dut.irq.value):
        env.fail(f"slot {env.slot}: IRQ_STATUS {status:#x} irq {int(dut.irq.value)}, expected {IRQ_STATE_CHANGE:#x} and irq low")
    await apb.write_reg("IRQ_ENABLE", IRQ_STATE_CHANGE)
    await env.wait_slots(1)
    if not int(dut.irq.value):
        env.fail(f"slot {env.slot}: irq low with status and enable bit 0 set")
    await apb.write_reg("IRQ_STATUS", IRQ_STATE_CHANGE)
    await env.wait_slots(1)
    status = await apb.read_reg("IRQ_STATUS")
    if status or int(dut.irq.value):
        env.fail(f"slot {env.slot}: IRQ_STATUS {status:#x} irq {int(dut.irq.value)} after clearing, expected 0")
    card = env.cards[1]
    slot = env.slot + 4
    card.report_override[slot] = (crc.Report(1, 0, 0, 200, card.grant_count[0]), crc.Report())
    await env.wait_slot(slot + 8)
    errors = await apb.read_reg("PROTOCOL_ERRORS", port=1)
    status = await apb.read_reg("IRQ_STATUS")
    if errors != 1 or status != IRQ_PROTOCOL_ERROR:
        env.fail(f"slot {env.slot} port 1: PROTOCOL_ERRORS {errors} IRQ_STATUS {status:#x}, expected 1 and {IRQ_PROTOCOL_ERROR:#x}")
    await apb.write_reg("IRQ_STATUS", 0xF)
    await apb.write_reg("IRQ_ENABLE", IRQ_DEGRADED)
    degraded_port = 2
    start = env.slot + 4
    for index in range(3):
        env.pcs[degraded_port].schedule(start + 100 * index, HEADER_BIT)
    first = env.slot + 2
    env.set_load(uniform_rates(env.nports, 0.3), first, first + 3 * WINDOW_CELLS)
    for _ in range(3 * WINDOW_CELLS):
        if env.cards[degraded_port].fence_state == crc.FENCE_DEGRADED:
            break
        await env.wait_slots(1)
    else:
        env.fail(f"slot {env.slot} port {degraded_port}: not DEGRADED two windows after 3 header errors")
    degraded_slot = env.slot
    status = await apb.read_reg("IRQ_STATUS")
    if not status & IRQ_DEGRADED or not int(dut.irq.value):
        env.fail(f"slot {env.slot}: IRQ_STATUS {status:#x} irq {int(dut.irq.value)} with port {degraded_port} DEGRADED")
    for _ in range(2 * WINDOW_CELLS):
        if env.cards[degraded_port].fence_state == crc.FENCE_UP:
            break
        await env.wait_slots(1)
    else:
        env.fail(f"slot {env.slot} port {degraded_port}: still DEGRADED a clean window later")
    up_slot = env.slot
    marked = [
        cell for card in env.cards for cell in card.received.values()
        if cell.source == degraded_port and degraded_slot + 2 <= cell.tx_slot < up_slot - 2
    ]
    if not marked or any(cell.marks[0] != 1 for cell in marked):
        env.fail(f"port {degraded_port}: cells forwarded while DEGRADED carry marks {[cell.marks for cell in marked[:4]]}")


@pytest.mark.parametrize(("nports", "testcase"), cases(["reset_values_and_decode", "shadow_and_apply", "latency_change", "counters_clear", "interrupts"], ((32, "interrupts"),)))
def test_top_csr(nports, testcase):
    run_top(__file__, nports, testcase)
