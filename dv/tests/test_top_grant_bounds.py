"""Top-level grant bound test."""

import os

import cocotb
import pytest

from tb.env import Env, uniform_rates
from tb.top_run import BUILDS, run_top

LOAD = 0.5
LOAD_SLOTS = {8: 1500, 32: 400}
LOOP_LATENCY = 3


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


@cocotb.test()
async def grants_find_cells(dut):
    """Uniform load 0.5 spreads the cells over every VOQ, so most VOQs hold zero or one cell and many
    estimates sit at 1 while grants are in flight. With no fault on any link, a grant needs a cell that
    the card still holds: no grant may be answered with an idle cell, EMPTY_SLOTS stays zero on every
    port, and every cell is delivered once."""
    env = await start_env(dut, 8000, latency=LOOP_LATENCY)
    await env.bring_up()
    first = env.slot + 2
    last = first + LOAD_SLOTS[env.nports]
    env.set_load(uniform_rates(env.nports, LOAD), first, last)
    await env.wait_slot(last)
    await env.drain()
    grants = sum(card.stats.grants for card in env.cards)
    idle = {card.port: card.stats.sent_idle_granted for card in env.cards if card.stats.sent_idle_granted}
    counters = await env.read_counters()
    empty = {port: counts["EMPTY_SLOTS"] for port, counts in counters.items() if counts["EMPTY_SLOTS"]}
    env.log.info(f"slot {env.slot}: {grants} grants, idle answers per port {idle}, EMPTY_SLOTS per port {empty}")
    if idle or empty:
        env.fail(f"slot {env.slot}: grants answered idle {idle}, EMPTY_SLOTS {empty}, expected none without faults")
    await env.check_accounting(counters)


@pytest.mark.parametrize("nports", BUILDS)
def test_top_grant_bounds(nports):
    run_top(__file__, nports, "grants_find_cells")
