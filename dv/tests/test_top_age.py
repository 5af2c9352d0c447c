"""Top-level age and boost tests."""

import os

import cocotb
import pytest

from model.params import NCONTEXTS, WEIGHT_W
from tb.apb import apply_live_cycle
from tb.env import Env, diagonal_rates
from tb.top_run import run_top
from test_top_sched import finish, start_sched, unpack

BOOST_ADD = 1024
HI_SHIFT = 1
ZERO_LOAD = 0.9
ZERO_LOW_FRACTION = 0.5
ZERO_WARMUP_SLOTS = 100
ZERO_SLOTS = int(os.environ.get("CHX_AGE_ZERO_SLOTS", "400"))
# Fewest snapshot weights the models must have held nonzero, so that the run checked boosted pairs
ZERO_NONZERO_CHECKS = 100

WRAP_THRESHOLD = 200
AGE_MOD = 4096
WRAP_CELLS = 3
LOW_CLASS = 1
CREDIT_FULL = 64
# Observed VOQ (input, output) and the age in slots at which its low class gets credit again. The flag
# is computed at the VOQ's events, and report A reaches every VOQ within 16 slots, so each age keeps
# more than 16 slots from the threshold and from the wrap.
WRAP_PLAN = (
    (4, 5, WRAP_THRESHOLD + 60, True),
    (6, 7, AGE_MOD - 26, True),
    (0, 1, AGE_MOD + 60, False),
    (2, 3, AGE_MOD + WRAP_THRESHOLD + 90, True),
)
# Snapshot starts counted from the first cycle of the new credit limit: a start latches the weights of
# the cycle before it, which use the credit of the cycle before that, and the first grant that the new
# credit allows (edge check in the first live cycle) reaches the weight matrix nine cycles later
OBSERVE_FIRST_CYCLES = 2
OBSERVE_LAST_CYCLES = 9
WRAP_TAIL_SLOTS = 40


class SnapshotProbe:
    """Reads the auction's snapshot of chosen pairs at every context start."""

    def __init__(self, env):
        self.env = env
        self.auction = env.dut.u_top.u_sched.u_auction
        self.pairs = set()
        self.seen = []
        self.scan = None

    def cycle(self, cycle):
        start = int(self.auction.ctx_start_q.value)
        if not start or not (self.pairs or self.scan):
            return
        n = self.env.nports
        snapshots = unpack(int(self.auction.ctx_snapshot_q.value), NCONTEXTS * n * n, WEIGHT_W)
        for context in range(NCONTEXTS):
            if not start >> context & 1:
                continue
            row = [snapshots[(context * n + i) * n : (context * n + i + 1) * n] for i in range(n)]
            for i, j in self.pairs:
                self.seen.append((cycle, context, i, j, row[i][j]))
            if self.scan is not None:
                self.scan(cycle, context, row)


class ProbeEnv(Env):
    """Env that hands every cycle to a SnapshotProbe."""

    probe = None

    def _monitor_tx(self, cycle, all_ports):
        super()._monitor_tx(cycle, all_ports)
        if self.probe is not None:
            self.probe.cycle(cycle)


@cocotb.test()
async def threshold_zero_boosts_every_voq(dut):
    """With AGE_THRESHOLD 0, every VOQ with a nonzero estimate is boosted at every event, a grant included.
    Under the diagonal pattern at load 0.9 with half the cells in the low class, every snapshot weight is
    either zero or above boost_add, and the scheduling monitor checks every snapshot weight, matching and
    grant against the tracker, weight, auction and credit models run with the same threshold."""
    registers = {"AGE_THRESHOLD": 0, "WEIGHT": HI_SHIFT | BOOST_ADD << 16}
    env, monitor = await start_sched(dut, ZERO_WARMUP_SLOTS + ZERO_SLOTS + 4000, registers=registers)
    weak = []

    # Scan every started snapshot for a nonzero weight without the boost
    hook_cycle = monitor.cycle
    auction = dut.u_top.u_sched.u_auction
    n = env.nports

    def cycle(cycle_number):
        hook_cycle(cycle_number)
        start = int(auction.ctx_start_q.value)
        if not start or not monitor.enabled:
            return
        snapshots = unpack(int(auction.ctx_snapshot_q.value), NCONTEXTS * n * n, WEIGHT_W)
        for context in range(NCONTEXTS):
            if not start >> context & 1:
                continue
            for i in range(n):
                for j in range(n):
                    weight = snapshots[(context * n + i) * n + j]
                    if 0 < weight <= BOOST_ADD:
                        weak.append((cycle_number, context, i, j, weight))

    monitor.cycle = cycle
    first = env.slot + 1
    last = first + ZERO_WARMUP_SLOTS + ZERO_SLOTS
    env.set_load(diagonal_rates(n, ZERO_LOAD, ZERO_LOW_FRACTION), first, last)
    await env.wait_slot(first + ZERO_WARMUP_SLOTS)
    monitor.enabled = True
    env.log.info(f"slot {env.slot}: checking {ZERO_SLOTS} slots with AGE_THRESHOLD 0")
    await env.wait_slot(last)
    monitor.enabled = False
    await env.drain()
    await env.check_accounting()

    # Require boosted weights to have been checked
    env.log.info(f"slot {env.slot}: weight checks {monitor.weight_checks}, {len(weak)} unboosted nonzero weights")
    extra = []
    if weak:
        extra.append(f"{len(weak)} snapshot weights between 1 and boost_add {BOOST_ADD}, first (cycle, context, i, j, weight) {weak[:4]}")
    if monitor.weight_checks["nonzero"] < ZERO_NONZERO_CHECKS:
        extra.append(f"only {monitor.weight_checks['nonzero']} nonzero snapshot weights checked, at least {ZERO_NONZERO_CHECKS} needed")
    finish(env, monitor, extra)


@cocotb.test()
async def age_wrap_drops_boost(dut):
    """Inputs 0, 2, 4 and 6 each hold three low-class cells for the next output, which has no low-class
    credit, so the VOQs are reported but never granted and their ages grow from the slot the cells arrive
    (AGE_THRESHOLD 200). At one chosen age per VOQ the output gets its credit back, and the snapshots
    latched before any grant can follow show the pair's weight: 3 + boost_add while the age is at least
    200, and 3 once it has wrapped past 4,096 slots and not yet reached 200 again. The ages are 260 and
    4,070 (boosted), 4,156 (wrapped, not boosted) and 4,386 (boosted again)."""
    env = ProbeEnv(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")))
    env.set_watchdog(4 * (AGE_MOD + WRAP_THRESHOLD + 2000))
    await env.start()
    probe = SnapshotProbe(env)
    env.probe = probe
    limits = {output: (CREDIT_FULL, 0) for _, output, _, _ in WRAP_PLAN}
    await env.configure(credit_limits=limits, apply=False)
    await env.bring_up(registers={"AGE_THRESHOLD": WRAP_THRESHOLD, "WEIGHT": HI_SHIFT | BOOST_ADD << 16})

    # Add the cells
    added = env.slot
    for ingress, output, _, _ in WRAP_PLAN:
        env.cards[ingress].add_cells(output, LOW_CLASS, WRAP_CELLS, added)
    env.log.info(f"slot {added}: {WRAP_CELLS} low-class cells added on inputs {[plan[0] for plan in WRAP_PLAN]}")

    # Give each output its credit back at its age and read the pair's snapshots
    problems = []
    for ingress, output, age, boosted in WRAP_PLAN:
        await env.wait_slot(added + age)
        early = [grant for grant in env.cards[ingress].grant_log if (grant.port, grant.cls) == (output, LOW_CLASS)]
        if early:
            problems.append(f"input {ingress}: low-class grants to output {output} without credit, first tx slot {early[0].tx_slot}")
        probe.pairs = {(ingress, output)}
        probe.seen = []
        await env.configure(credit_limits={output: (CREDIT_FULL, CREDIT_FULL)})
        live = apply_live_cycle(env.apb.last_access_cycle)
        await env.wait_slot((live + OBSERVE_LAST_CYCLES) // 4 + 2)
        probe.pairs = set()
        window = [entry for entry in probe.seen if live + OBSERVE_FIRST_CYCLES <= entry[0] <= live + OBSERVE_LAST_CYCLES]
        expected = WRAP_CELLS + (BOOST_ADD if boosted else 0)
        weights = [entry[4] for entry in window]
        env.log.info(
            f"slot {env.slot}: pair ({ingress}, {output}) at age {age}: snapshots {weights} from cycle "
            f"{live + OBSERVE_FIRST_CYCLES} to {live + OBSERVE_LAST_CYCLES}, expected {expected}"
        )
        if not window:
            problems.append(f"pair ({ingress}, {output}) at age {age}: no context started from cycle {live + OBSERVE_FIRST_CYCLES}")
        elif any(weight != expected for weight in weights):
            state = "boosted" if boosted else "not boosted"
            problems.append(
                f"pair ({ingress}, {output}) at age {age}: snapshot weights {window} (cycle, context, i, j, weight), "
                f"expected {expected} ({state})"
            )

    await env.wait_slots(WRAP_TAIL_SLOTS)
    await env.drain()
    await env.check_accounting()
    if problems:
        env.fail("; ".join(problems))


@pytest.mark.parametrize("testcase", ["threshold_zero_boosts_every_voq", "age_wrap_drops_boost"])
def test_top_age(testcase):
    run_top(__file__, 8, testcase)
