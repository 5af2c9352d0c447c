"""Top-level starvation boost test."""

import os

import cocotb
import pytest

from tb.env import Env
from tb.top_run import BUILDS, run_top

AGE_THRESHOLD = 40
STARVED_INPUT = 0
STARVED_OUTPUT = 1
HIGH_CELLS = 600
HIGH_CLASS = 0
LOW_CLASS = 1
ADD_DELAY_SLOTS = 20
# Full report round of each build, from the interface specification
REPORT_ROUND = {8: 16, 32: 32}
# Slots from a boosted event to the grant in the downlink: weight, latch, four iterations, commit
GRANT_PATH_SLOTS = 16


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


@cocotb.test()
async def starved_low_class_boosted(dut):
    """Input 0 holds 600 high-class cells for output 1, which are granted about once a slot, and then
    gets one low-class cell for the same output. Commit prefers high over low, so the low cell waits
    until its VOQ is boosted. With AGE_THRESHOLD 40 it must be granted no sooner than 40 slots after it
    was added, and no later than that plus two report rounds and the grant path, which is far short of
    the 600 slots that the high-class backlog would take."""
    env = await start_env(dut, 6000)
    card = env.cards[STARVED_INPUT]
    card.add_cells(STARVED_OUTPUT, HIGH_CLASS, HIGH_CELLS, 0)
    await env.bring_up(registers={"AGE_THRESHOLD": AGE_THRESHOLD})

    # Add the low-class cell behind the high-class backlog
    await env.wait_slots(ADD_DELAY_SLOTS)
    added = env.slot
    card.add_cells(STARVED_OUTPUT, LOW_CLASS, 1, added)
    latest = added + AGE_THRESHOLD + 2 * REPORT_ROUND[env.nports] + GRANT_PATH_SLOTS
    env.log.info(f"slot {added}: low-class cell added, grant expected in tx slots {added + AGE_THRESHOLD} to {latest}")
    while env.slot <= latest + env.latency:
        await env.wait_slots(1)
    low = [grant.tx_slot for grant in card.grant_log if (grant.port, grant.cls) == (STARVED_OUTPUT, LOW_CLASS)]
    high = [grant.tx_slot for grant in card.grant_log if (grant.port, grant.cls) == (STARVED_OUTPUT, HIGH_CLASS)]
    env.log.info(f"slot {env.slot}: low-class grants in tx slots {low}, {len(high)} high-class grants")
    if len(high) < (env.slot - added) // 2:
        env.fail(f"slot {env.slot}: only {len(high)} high-class grants since slot {added}, so the high class did not hold the pair")
    if len(low) != 1 or not added + AGE_THRESHOLD <= low[0] <= latest:
        env.fail(f"slot {env.slot}: low-class grants in tx slots {low}, expected one in {added + AGE_THRESHOLD} to {latest}")
    await env.drain()
    await env.check_accounting()


@pytest.mark.parametrize("nports", BUILDS)
def test_top_boost(nports):
    run_top(__file__, nports, "starved_low_class_boosted")
