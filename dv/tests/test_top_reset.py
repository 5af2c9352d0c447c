"""Top-level reset tests: reset alone, reset in mid-traffic, an APB access and a cell in the first cycle
after reset, the APB port held off during reset, and a run from a different random initial state."""

import os

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from tb import crc
from tb.env import Env, diagonal_rates, uniform_rates
from tb.top_run import BUILDS, cases, run_top
from test_top_csr import GLOBAL_RESET, ID_MAGIC, check_reset_values

# The logic leaves reset at the third rising edge after rst_n rises; that edge starts cycle 0
CYCLE0_EDGE = 3
RESET_LOAD = 0.8
TRAFFIC_SLOTS = {8: 600, 32: 200}
HELD_OFF_CYCLES = 6
CELL_PORT = 2
CELL_PHASE = 2


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def check_cycle0(env):
    """pcs_tx_valid rose exactly at cycle 0, the third rising edge after rst_n rose (the driver checks
    that it stays high and that pcs_tx_sop marks cycles 4t + 3)."""
    if env.first_valid_edge != CYCLE0_EDGE:
        env.fail(f"pcs_tx_valid rose {env.first_valid_edge} rising edges after rst_n, expected {CYCLE0_EDGE}")


def check_quiet_after_reset(env, reset_slot_count):
    """After reset no grant was issued and no data cell left while no port was admitted, and the downlink
    delivered counts restarted at zero."""
    for card in env.cards:
        if card.grant_log or card.stats.received_data:
            env.fail(f"slot {env.slot} port {card.port}: grants {card.grant_log[:2]} data {card.stats.received_data} after reset")
        if card.last_delivered != (0, 0):
            env.fail(f"slot {env.slot} port {card.port}: delivered counts {card.last_delivered} after reset, expected (0, 0)")
        states = {state for _, state in card.fence_history[-1:]}
        if states != {crc.FENCE_DOWN}:
            env.fail(f"slot {env.slot} port {card.port}: fence state {card.fence_history[-1:]} after reset, expected DOWN")


async def change_configuration(env):
    """Move every writable register away from its reset value."""
    apb = env.apb
    await apb.write_reg("EPSILON", 0x00020051)
    await apb.write_reg("WEIGHT", 0x00100002)
    await apb.write_reg("AGE_THRESHOLD", 0x80)
    await apb.write_reg("VOQ_LIMIT", 0x7FF)
    await apb.write_reg("WINDOW", 0x00040020)
    await apb.write_reg("FENCE_CTRL", 1)
    await apb.write_reg("IRQ_ENABLE", 0xF)
    for port in range(env.nports):
        await apb.write_reg("CREDIT_LIMIT", 0x00300030, port=port)
    await apb.write_reg("APPLY", 1)


@cocotb.test()
async def reset_alone(dut):
    """Reset with no traffic after a configuration change and bring-up: pcs_tx_valid is low in reset and
    rises at cycle 0, every register returns to its reset value, every port is DOWN, no grant is issued,
    delivered counts restart at zero, and the ports come up again."""
    env = await start_env(dut, 4000)
    check_cycle0(env)
    await env.bring_up()
    await change_configuration(env)
    await env.wait_slots(50)
    await env.reset()
    check_cycle0(env)
    env.new_epoch()
    await env.wait_slots(50)
    check_quiet_after_reset(env, env.reset_count)
    await check_reset_values(env)
    await env.bring_up()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset asserted asynchronously (mid-cycle) under load 0.8: every cell that entered the crossbar
    three or more slots before the reset was delivered once; after reset the registers hold reset values,
    every port is DOWN and nothing is granted; after bring-up the cards' queues, including VOQs whose grant
    counts the fabric never saw, drain completely with every cell delivered once and no duplicate across
    the reset."""
    env = await start_env(dut, 8000)
    await env.bring_up()
    first = env.slot + 2
    env.set_load(diagonal_rates(env.nports, RESET_LOAD), first, first + TRAFFIC_SLOTS[env.nports])
    await env.wait_slot(first + TRAFFIC_SLOTS[env.nports] // 2)
    # Slot numbers restart after reset, so arrivals end here and the queued cells stay
    env.stop_load(env.slot)
    await env.reset(offset_ps=700)
    check_cycle0(env)
    env.log.info(f"reset in mid-traffic: {len(env.lost_in_reset)} cells were in the fabric")
    env.new_epoch()
    await env.wait_slots(30)
    check_quiet_after_reset(env, env.reset_count)
    for name, expected in GLOBAL_RESET.items():
        value = await env.apb.read_reg(name)
        if value != expected:
            env.fail(f"slot {env.slot}: {name} {value:#010x} after reset, expected {expected:#010x}")
    await env.bring_up()
    await env.drain()
    await env.check_accounting()


@cocotb.test()
async def first_cycle_after_reset(dut):
    """While rst_n is low a pending APB transfer gets no pready. In cycle 0 an APB setup phase starts and
    completes (ID reads its value); port 2 (phase 2) puts word 0 of a cell on the pins in cycle 0 and that
    cell is delineated: CELLS_RX of every port equals the cells its card sent, with no framing or header
    error."""
    env = await start_env(dut, 4000, phases=[CELL_PHASE if port == CELL_PORT else 0 for port in range(64)])
    dut_ = env.dut

    async def held_off():
        dut_.apb_paddr.value = env.regs.addr("ID")
        dut_.apb_pwrite.value = 0
        dut_.apb_psel.value = 1
        await FallingEdge(dut_.clk)
        dut_.apb_penable.value = 1
        for cycle in range(HELD_OFF_CYCLES):
            await ReadOnly()
            if int(dut_.apb_pready.value):
                env.fail(f"reset: apb_pready high {cycle} cycles into an access while rst_n is low")
            await FallingEdge(dut_.clk)
        dut_.apb_psel.value = 0
        dut_.apb_penable.value = 0

    await env.reset(during_reset=held_off())
    env.new_epoch()
    check_cycle0(env)
    first_cycle = env.cycle
    value = await env.apb.read(env.regs.addr("ID"), aligned=True)
    expected_id = ID_MAGIC << 8 | env.nports
    if first_cycle != 0 or value != expected_id:
        env.fail(f"cycle {first_cycle}: ID {value:#010x} from an access in cycle 0, expected {expected_id:#010x}")
    await env.wait_slot(40)
    for pcs in env.pcs:
        pcs.sending = False
    stop_slot = env.slot
    await env.wait_slots(4)
    counters = await env.read_counters(names=("CELLS_RX", "FRAMING_ERRORS", "HEADER_ERRORS"))
    for port, counts in counters.items():
        expected = {"CELLS_RX": env.pcs[port].loaded, "FRAMING_ERRORS": 0, "HEADER_ERRORS": 0}
        if counts != expected:
            env.fail(f"slot {env.slot} port {port}: {counts}, expected {expected} for cells sent up to slot {stop_slot}")
    # Word 0 of the cell entering slot 1 at phase 2 is in cycle 4 * 1 - 2 - 2 = 0
    if env.pcs[CELL_PORT].first_load_slot != 1:
        env.fail(f"port {CELL_PORT}: first cell entered slot {env.pcs[CELL_PORT].first_load_slot}, expected slot 1 (cycle 0)")


@cocotb.test()
async def reset_other_seed(dut):
    """The bring-up and a short loaded run from another random initial state (another Verilator seed):
    the ports come up, every cell is delivered once, and the accounting holds."""
    env = await start_env(dut, 4000)
    check_cycle0(env)
    await env.bring_up()
    first = env.slot + 2
    env.set_load(uniform_rates(env.nports, 0.5), first, first + 200)
    await env.wait_slot(first + 200)
    await env.drain()
    await env.check_accounting()


@pytest.mark.parametrize(("nports", "testcase"), cases(["reset_alone", "reset_mid_traffic", "first_cycle_after_reset"], ()))
def test_top_reset(nports, testcase):
    run_top(__file__, nports, testcase)


@pytest.mark.parametrize("nports", BUILDS)
def test_top_reset_other_seed(nports):
    run_top(__file__, nports, "reset_other_seed", verilator_seed=7)
