"""Top-level latency test (use case 4): report to grant-out at zero load on both builds."""

import os
from pathlib import Path

import cocotb
import pytest

from tb import crc
from tb.env import Env
from tb.runner import run
from tb.top_run import BUILDS, DEFAULT_VERILATOR_SEED, FILELISTS, toplevel

LOOP_LATENCY = 3
LATENCY_LIMIT_CYCLES = 40
TRIALS = 16
TRIAL_SLOTS = {8: 40, 32: 72}
CYCLES_PER_SLOT = 4
RX_ALIGN = 2


def uplink_sop_cycle(slot, phase):
    """Cycle of word 0 of the uplink cell that enters the crossbar in `slot` from a card at `phase`."""
    return CYCLES_PER_SLOT * slot - RX_ALIGN - phase


def downlink_sop_cycle(tx_slot):
    """Cycle of word 0 of the downlink cell of `tx_slot` (interface specification, Transmit)."""
    return CYCLES_PER_SLOT * tx_slot + crc.CELL_WORDS - 1


class ReportLog:
    """Records, per card, the uplink slots whose reports named each VOQ with a nonzero occupancy."""

    def __init__(self, env):
        self.nonzero = {}
        for card in env.cards:
            self._wrap(card)

    def _wrap(self, card):
        build = card.build_cell

        def build_cell(slot):
            cell, cell_type = build(slot)
            fields, crc_ok = crc.header_fields(cell[: crc.HDR_BYTES])
            if crc_ok:
                header = crc.UpHeader.unpack(fields)
                for report in (header.report_a, header.report_b):
                    if report.valid and report.occupancy:
                        self.nonzero.setdefault((card.port, report.port, report.cls), []).append(slot)
            return cell, cell_type

        card.build_cell = build_cell

    def first_after(self, key, slot):
        """First uplink slot at or after `slot` whose report named VOQ `key` nonzero, or None."""
        return next((s for s in self.nonzero.get(key, []) if s >= slot), None)


@cocotb.test()
async def zero_load_report_to_grant(dut):
    """At zero load every port gets one cell (input p to output p+1, class 0), 16 times at successive slot
    offsets so the report meets every context start phase. Each cell's grant must leave at most 40 cycles
    after the start-of-cell of the uplink cell whose report first named it: from that start-of-cell to the
    start-of-cell of the downlink cell carrying the grant, on every port."""
    env = Env(dut, latency=LOOP_LATENCY, seed=int(os.environ.get("CHX_TEST_SEED", "1")))
    n = env.nports
    env.set_watchdog(CYCLES_PER_SLOT * (TRIALS * (TRIAL_SLOTS[n] + 1) + 2000))
    await env.start()
    reports = ReportLog(env)
    await env.bring_up()
    failures = []
    worst = 0
    best = None
    measured = 0
    for trial in range(TRIALS):
        await env.wait_slots(1 + trial % CYCLES_PER_SLOT)
        start = env.slot
        for card in env.cards:
            card.add_cells((card.port + 1) % n, 0, 1, start)
        await env.wait_slots(TRIAL_SLOTS[n])
        for card in env.cards:
            key = (card.port, (card.port + 1) % n, 0)
            report_slot = reports.first_after(key, start)
            grant = next((g for g in card.grant_log if g.tx_slot >= start and (g.port, g.cls) == key[1:]), None)
            where = f"trial {trial} slot {start} port {card.port}"
            if report_slot is None or grant is None:
                failures.append(f"{where}: report slot {report_slot}, grant {grant}")
                continue
            latency = downlink_sop_cycle(grant.tx_slot) - uplink_sop_cycle(report_slot, env.phases[card.port])
            worst = max(worst, latency)
            best = latency if best is None else min(best, latency)
            measured += 1
            if latency <= 0 or latency > LATENCY_LIMIT_CYCLES:
                failures.append(
                    f"{where}: report in uplink slot {report_slot}, grant in tx slot {grant.tx_slot}: "
                    f"{latency} cycles, limit {LATENCY_LIMIT_CYCLES}"
                )
    await env.drain()
    await env.check_accounting()
    env.log.info(f"{n} ports: report to grant-out at zero load, {best} to {worst} cycles over {measured} cells")
    if failures:
        raise AssertionError("; ".join(failures[:8]) + f" ({len(failures)} failures)")


@pytest.mark.parametrize("nports", BUILDS)
def test_top_latency(nports):
    run(
        name=f"sched_latency_{nports}p",
        toplevel=toplevel(nports),
        filelists=FILELISTS,
        test_module="test_top_latency",
        module_dir=Path(__file__).parent,
        testcase="zero_load_report_to_grant",
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{DEFAULT_VERILATOR_SEED}"],
        extra_env={"CHX_TEST_SEED": "1"},
        build_name=f"top_{toplevel(nports)}",
    )
