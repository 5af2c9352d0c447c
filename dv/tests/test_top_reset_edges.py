"""Top-level reset edge cases."""

import os

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from tb import crc
from tb.env import CLOCK_PS, Env, diagonal_rates
from tb.top_run import cases, run_top
from tb.apb import COUNTER_NAMES, GLOBAL_COUNTERS
from test_top_csr import CREDIT_LIMIT_RESET, GLOBAL_RESET, ID_MAGIC
from test_top_reset import change_configuration

CYCLE0_EDGE = 3
RESET_LOAD = 0.8
TRAFFIC_SLOTS = {8: 400, 32: 160}
# Long enough for a full report round on either build
QUIET_SLOTS = 40
GRANT_COUNT_MOD = 4096
LIVE_GLOBAL_COUNTERS = ("MATCHINGS", "CONVERGED")
# rst_n falls 100 ps after a rising edge and rises 500 ps after the next falling edge, so the pulse
# (1,442 ps) spans a falling edge and no rising edge
PULSE_FALL_PS = CLOCK_PS // 2 + 100
PULSE_RISE_PS = 500
# Every card at phase 2 starts its cells on cycle 0, so no cell straddles the end of reset
ALIGNED_PHASE = 2
NOISE_CYCLES = 24
NOISE_SEED = 4242
IRQ_ENABLE_ALL = 0xF
AGE_THRESHOLD_WRITTEN = 0x0321
# A reset asserted in the cycle after the transfer ends is three cycles after the APPLY access cycle
APPLY_RESET_GAP = 3
RX_ERROR_COUNTERS = ("CELLS_RX", "HEADER_ERRORS", "PCS_ERRORS", "FRAMING_ERRORS", "PAYLOAD_ERRORS", "PROTOCOL_ERRORS", "UNEXPECTED")


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def check_cycle0(env):
    if env.first_valid_edge != CYCLE0_EDGE:
        env.fail(f"pcs_tx_valid rose {env.first_valid_edge} rising edges after rst_n, expected {CYCLE0_EDGE}")


def check_quiet(env):
    """No grant and no data cell since reset, delivered counts at zero, and every port DOWN."""
    for card in env.cards:
        if card.grant_log or card.stats.received_data:
            env.fail(f"slot {env.slot} port {card.port}: grants {card.grant_log[:2]} data {card.stats.received_data} after reset")
        if card.last_delivered != (0, 0):
            env.fail(f"slot {env.slot} port {card.port}: delivered counts {card.last_delivered} after reset, expected (0, 0)")
        if card.fence_history[-1:] and card.fence_history[-1][1] != crc.FENCE_DOWN:
            env.fail(f"slot {env.slot} port {card.port}: fence state {card.fence_history[-1:]} after reset, expected DOWN")


async def check_registers_after_reset(env):
    """Every register reads its reset value, except counters that the traffic since reset moves: CELLS_RX
    counts the idle cells, a matching is committed every slot, and the first report of a VOQ whose card
    grant count is nonzero reconciles once, because the fabric's charged count restarts at zero."""
    apb = env.apb
    wrong = []
    reset_slot = env.slot
    values = {"ID": ID_MAGIC << 8 | env.nports, **GLOBAL_RESET}
    for name, expected in values.items():
        seen = await apb.read_reg(name)
        if seen != expected:
            wrong.append(f"{name} {seen:#010x}, expected {expected:#010x}")
    for name in GLOBAL_COUNTERS:
        seen = await apb.read_reg(name)
        bound = env.slot + 1 if name in LIVE_GLOBAL_COUNTERS else 0
        if seen > bound:
            wrong.append(f"{name} {seen}, at most {bound} expected")
    for port in range(env.nports):
        seen = await apb.read_reg("CREDIT_LIMIT", port=port)
        if seen != CREDIT_LIMIT_RESET:
            wrong.append(f"port {port} CREDIT_LIMIT {seen:#010x}, expected {CREDIT_LIMIT_RESET:#010x}")
        card = env.cards[port]
        expected = dict.fromkeys(COUNTER_NAMES, 0)
        loaded_before = env.pcs[port].loaded
        expected["RECONCILES"] = sum(1 for count in card.grant_count if count % GRANT_COUNT_MOD)
        counts = {name: await apb.read_reg(name, port=port) for name in COUNTER_NAMES}
        # Cells keep arriving during the reads, and up to two are between the card and the counter
        if loaded_before - 2 <= counts["CELLS_RX"] <= env.pcs[port].loaded:
            expected["CELLS_RX"] = counts["CELLS_RX"]
        else:
            expected["CELLS_RX"] = f"{loaded_before - 2} to {env.pcs[port].loaded}"
        if counts != expected:
            wrong.append(f"port {port} counters {counts}, expected {expected}")
    if wrong:
        env.fail(f"slot {reset_slot}: after reset {'; '.join(wrong)}")


async def start_traffic(env):
    await env.bring_up()
    await change_configuration(env)
    first = env.slot + 2
    slots = TRAFFIC_SLOTS[env.nports]
    env.set_load(diagonal_rates(env.nports, RESET_LOAD), first, first + slots)
    await env.wait_slot(first + slots // 2)
    # Slot numbers restart after reset, so arrivals end here and the queued cells stay
    env.stop_load(env.slot)


async def pulse_reset(env):
    """Pulse rst_n low between two rising edges, keeping the Env's reset bookkeeping, and return at the
    falling edge of cycle 0."""
    dut = env.dut
    await FallingEdge(dut.clk)
    await Timer(PULSE_FALL_PS, unit="ps")
    env.coverage.reset("mid-traffic")
    env._check_before_reset()
    env.out_of_reset.clear()
    dut.rst_n.value = 0
    env._rst_n = 0
    await FallingEdge(dut.clk)
    await Timer(PULSE_RISE_PS, unit="ps")
    dut.rst_n.value = 1
    env._rst_n = 1
    env._edges_since_release = 0
    await env.out_of_reset.wait()


async def drive_noise(env, rng, after_release=0):
    """Drive every receive pin with noise while rst_n is low, up to the falling edge after which it rises,
    then silence the pins for the last reset cycle. The noise holds well-formed data cells with good CRC-16 and CRC-32
    and large reports, words with the PCS error flag, stray start-of-cell and gaps. With `after_release`
    the noise goes on for that many more falling edges after rst_n rises and the driver of cycle 0 takes
    over the pins from it."""
    dut = env.dut
    nports = env.nports
    cells = []
    for port in range(nports):
        report = crc.Report(1, (port + 1) % nports, 0, crc.OCC_MASK, 0)
        header = crc.UpHeader(
            cell_type=crc.CELL_DATA, dest=(port + 1) % nports, report_a=report, report_b=report, freed=(0x1234, 0x4321)
        )
        payload = crc.build_payload(port, (port + 1) % nports, 0, 0, 0)
        cells.append(crc.cell_words(crc.build_cell(header.pack(), payload)))
    cycle = 0
    driven = 0
    released = 0
    while True:
        if env._rst_n:
            if released >= after_release:
                break
            released += 1
        valid = sop = error = 0
        words = []
        for port in range(nports):
            word_index = cycle % crc.CELL_WORDS
            noisy = rng.random() < 0.25
            bit = 1 << port
            if not noisy or rng.random() < 0.7:
                valid |= bit
            if word_index == 0 or (noisy and rng.random() < 0.5):
                sop |= bit
            if noisy and rng.random() < 0.5:
                error |= bit
            words.append(bytes(rng.integers(0, 256, crc.WORD_BYTES, dtype=np.uint8)) if noisy else cells[port][word_index])
        dut.pcs_rx_valid.value = valid
        dut.pcs_rx_sop.value = sop
        dut.pcs_rx_error.value = error
        dut.pcs_rx_link_up.value = (1 << nports) - 1
        dut.pcs_rx_data.value = int.from_bytes(b"".join(words), "little")
        driven += 1
        await FallingEdge(dut.clk)
        await Timer(1, unit="ps")
        cycle += 1
    if not after_release:
        env._drive_rx_silent()
    env.log.info(f"reset: drove {driven} cycles of receive noise, {released} of them after rst_n rose")
    return driven


@cocotb.test()
async def reset_pulse_between_clock_edges(dut):
    """rst_n pulses low for 1,442 ps under load 0.8, with no rising clock edge while it is low. The
    asynchronous assertion must reset the whole block: pcs_tx_valid falls and rises again at the second
    rising edge after rst_n rises, every register reads its reset value, every port is DOWN and nothing
    is granted. After bring-up the queued cells drain, each delivered once."""
    env = await start_env(dut, 6000)
    await start_traffic(env)
    await pulse_reset(env)
    check_cycle0(env)
    env.log.info(f"reset pulse in mid-traffic: {len(env.lost_in_reset)} cells were in the fabric")
    env.new_epoch()
    await env.wait_slots(QUIET_SLOTS)
    check_quiet(env)
    await check_registers_after_reset(env)
    await env.bring_up()
    await env.drain()
    await env.check_accounting()


async def receive_noise_reset(dut, after_release):
    """Reset in mid-traffic with receive noise, then check that nothing received in reset counted."""
    env = await start_env(dut, 6000, phases=[ALIGNED_PHASE] * 64)
    await start_traffic(env)
    rng = np.random.Generator(np.random.PCG64(NOISE_SEED))

    async def noise_then_release():
        cocotb.start_soon(drive_noise(env, rng, after_release))
        await ClockCycles(dut.clk, NOISE_CYCLES, rising=False)

    await env.reset(cycles=1, offset_ps=700, during_reset=noise_then_release())
    check_cycle0(env)
    env.new_epoch()
    await env.wait_slots(QUIET_SLOTS)
    check_quiet(env)
    for pcs in env.pcs:
        pcs.sending = False
    await env.wait_slots(4)
    counters = await env.read_counters(names=RX_ERROR_COUNTERS)
    wrong = []
    for port, counts in counters.items():
        expected = dict.fromkeys(RX_ERROR_COUNTERS, 0)
        expected["CELLS_RX"] = env.pcs[port].loaded
        if counts != expected:
            wrong.append(f"port {port}: {counts}, expected {expected}")
    if wrong:
        env.fail(f"slot {env.slot}: counters after a reset with receive noise: {'; '.join(wrong)}")
    for pcs in env.pcs:
        pcs.sending = True
    await env.wait_slots(4)
    await env.bring_up()
    await env.drain()
    await env.check_accounting()


@cocotb.test()
async def receive_ignored_through_release(dut):
    """As receive_ignored_in_reset, with the noise going on after rst_n rises until the pins that the edge
    of cycle 0 samples, so the synchronizer's three edges all see noise while the logic is still in reset.
    The first cell after reset starts in cycle 0, and nothing received before it may count."""
    await receive_noise_reset(dut, CYCLE0_EDGE - 1)


@cocotb.test()
async def receive_ignored_in_reset(dut):
    """A reset in mid-traffic during which every receive port carries noise (well-formed data cells with
    large reports, PCS error flags, stray start-of-cell and gaps) up to the edge at which rst_n rises.
    Every card is at phase 2, so the first cell after reset starts in cycle 0. Nothing received in reset
    may count: CELLS_RX equals the cells sent from cycle 0 on, and no header, PCS, framing, payload,
    protocol or unexpected-cell error is counted. The ports then come up and the queued cells drain, each
    delivered once."""
    await receive_noise_reset(dut, 0)


@cocotb.test()
async def write_in_first_cycle_after_traffic_reset(dut):
    """A reset in mid-traffic, then an APB write whose setup phase is in cycle 0 (IRQ_ENABLE) and a
    shadow write right after it (AGE_THRESHOLD). Both complete with one wait state and read back, every
    other register holds its reset value, and with every interrupt enabled irq stays low because no cause
    has been set since reset."""
    env = await start_env(dut, 6000)
    await start_traffic(env)
    await env.reset(offset_ps=300)
    check_cycle0(env)
    first_cycle = env.cycle
    await env.apb.write(env.regs.addr("IRQ_ENABLE"), IRQ_ENABLE_ALL, aligned=True)
    await env.apb.write_reg("AGE_THRESHOLD", AGE_THRESHOLD_WRITTEN)
    env.new_epoch()
    if first_cycle != 0 or env.apb.log[-2][5] != 2:
        env.fail(f"cycle {first_cycle}: the first write started in cycle {first_cycle} and took {env.apb.log[-2][5]} access cycles, expected 0 and 2")
    expected = dict(GLOBAL_RESET, IRQ_ENABLE=IRQ_ENABLE_ALL, AGE_THRESHOLD=AGE_THRESHOLD_WRITTEN)
    for name, value in expected.items():
        seen = await env.apb.read_reg(name)
        if seen != value:
            env.fail(f"slot {env.slot}: {name} {seen:#010x} after reset and two writes, expected {value:#010x}")
    if int(dut.irq.value):
        env.fail(f"slot {env.slot}: irq high with no cause since reset")
    await env.wait_slots(QUIET_SLOTS)
    check_quiet(env)
    await env.bring_up()
    await env.drain()
    await env.check_accounting()


async def hold_write_through_release(env, name, value, problems):
    """Drive a write of `name` from the first falling edge with rst_n low and hold its access phase through
    rst_n rising and the synchronizer's first two rising edges, noting in `problems` every edge after which
    apb_pready is high. The transfer is dropped before the edge of cycle 0, so the logic never sees it out
    of reset."""
    dut = env.dut
    while int(dut.rst_n.value):
        await FallingEdge(dut.clk)
    dut.apb_paddr.value = env.regs.addr(name)
    dut.apb_pwrite.value = 1
    dut.apb_pwdata.value = value
    dut.apb_pstrb.value = 0xF
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    edges_after_release = 0
    while edges_after_release < CYCLE0_EDGE - 1:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.rst_n.value):
            edges_after_release += 1
        if int(dut.apb_pready.value):
            where = f"rising edge {edges_after_release} after rst_n rose" if edges_after_release else "rst_n low"
            problems.append(f"apb_pready high after a {where} with the logic in reset")
        await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    return edges_after_release


@cocotb.test()
async def write_held_through_release(dut):
    """A reset in mid-traffic while an APB write of AGE_THRESHOLD is held in its access phase from the first
    cycle with rst_n low through the two rising edges after rst_n rises at which the logic is still in
    reset. apb_pready stays low at every edge of the transfer, so it is never accepted: AGE_THRESHOLD and
    every other register read their reset values from a read whose setup phase is in cycle 0, and nothing
    is granted until the ports are brought up again."""
    env = await start_env(dut, 6000)
    await start_traffic(env)
    problems = []
    holder = cocotb.start_soon(hold_write_through_release(env, "AGE_THRESHOLD", AGE_THRESHOLD_WRITTEN, problems))
    await env.reset(offset_ps=300)
    check_cycle0(env)
    edges = await holder
    if edges != CYCLE0_EDGE - 1:
        problems.append(f"the held write saw {edges} rising edges after rst_n rose, expected {CYCLE0_EDGE - 1}")
    first = await env.apb.read(env.regs.addr("AGE_THRESHOLD"), aligned=True)
    env.new_epoch()
    if first != GLOBAL_RESET["AGE_THRESHOLD"]:
        problems.append(f"AGE_THRESHOLD {first:#010x} from a read in cycle 0, expected {GLOBAL_RESET['AGE_THRESHOLD']:#010x}")
    for name, expected in GLOBAL_RESET.items():
        seen = await env.apb.read_reg(name)
        if seen != expected:
            problems.append(f"{name} {seen:#010x} after the reset, expected {expected:#010x}")
    if problems:
        env.fail(f"slot {env.slot}: {'; '.join(problems)}")
    env.log.info(f"slot {env.slot}: the write held through the release was refused")
    await env.wait_slots(QUIET_SLOTS)
    check_quiet(env)
    await env.bring_up()
    await env.drain()
    await env.check_accounting()


@cocotb.test()
async def reset_while_apply_pending(dut):
    """An accepted APPLY of ADMIN_ENABLE for every port, with every port DOWN and sending good headers, is
    cut by a reset three cycles after its access cycle: once with the access at phase 0, so the reset lands
    before the staging boundary, and once at phase 1, so the reset lands after staging and before the live
    configuration loads. After each reset no port leaves DOWN and every register reads its reset value,
    so the cut apply never lands. The ports then come up through an ordinary apply."""
    env = await start_env(dut, 4000)
    everyone = (1 << env.nports) - 1
    await env.wait_slots(QUIET_SLOTS)
    for phase, cut in ((0, "before staging"), (1, "after staging, before the live load")):
        await env.apb.write_reg("ADMIN_ENABLE", everyone)
        await env.wait_slot(env.slot + 2)
        setup_phase = (phase - 1) % 4
        if setup_phase:
            await ClockCycles(dut.clk, setup_phase, rising=False)
        await env.apb.write_reg("APPLY", 1, aligned=True)
        access = env.apb.last_access_cycle
        await ReadOnly()
        reset_cycle = env.cycle + 1
        env.log.info(f"APPLY access in cycle {access} (phase {access % 4}), reset asserted in cycle {reset_cycle}, {cut}")
        if access % 4 != phase or reset_cycle != access + APPLY_RESET_GAP:
            env.fail(f"APPLY access in cycle {access} and reset in cycle {reset_cycle}, expected phase {phase} and a gap of {APPLY_RESET_GAP}")
        await env.reset(offset_ps=300)
        check_cycle0(env)
        env.new_epoch()
        await env.wait_slots(QUIET_SLOTS)
        check_quiet(env)
        await check_registers_after_reset(env)
    await env.bring_up()


@pytest.mark.parametrize(
    ("nports", "testcase"),
    cases(
        [
            "reset_pulse_between_clock_edges",
            "receive_ignored_in_reset",
            "write_in_first_cycle_after_traffic_reset",
            "write_held_through_release",
            "receive_ignored_through_release",
            "reset_while_apply_pending",
        ],
        (),
    ),
)
def test_top_reset_edges(nports, testcase):
    run_top(__file__, nports, testcase)
