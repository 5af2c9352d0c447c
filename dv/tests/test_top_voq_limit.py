"""Top-level VOQ limit tests."""

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from model.commit_model import VIEW_SLOTS
from tb import crc
from tb.apb import APPLY_LIVE_SLOTS, apply_live_cycle
from tb.env import uniform_rates
from tb.linecard import OCC_MAX
from tb.top_run import cases, run_top
from test_top_sched import SchedEnv, SchedMonitor, arrival_seed, finish

LIMIT_HIGH = 4095
LIMIT_LOW = 3
CYCLES_PER_SLOT = 4
# Report A of slot s is applied in cycle 4s + 3 and report B in cycle 4s + 4, and their protocol errors are
# counted at the end of cycles 4s + 5 and 4s + 6
REPORT_APPLY_PHASE = (3, 4)
REPORT_COUNT_PHASE = (5, 6)
FIELD_NAMES = ("A", "B")
# Slots in which the cards report every VOQ once
REPORT_ROUND_SLOTS = {8: 16, 32: 32}

# Limit lowered while grants are in flight
HELD_INPUT = 4
HELD_VOQ = (0, 1)
HELD_CELLS = 60
APPLY_AFTER_SLOTS = 12
LOWERED_SLOTS = 60
FIRST_REPORT_SLOTS = 40
WATCHDOG_SLOTS = 4000

# Sweep of the live edge around the VOQ's reports
SWEEP_REPORTS = tuple((offset, field) for offset in (-2, -1, 0, 1) for field in (0, 1))
# The cards of inputs 4 to 7 send at phases 0 to 3
SWEEP_INPUTS = (4, 5, 6, 7)
SWEEP_FIRST_REPORT_LEAD = 4
HOLD_SLOTS = 12
CLAMPED_SLOTS = 40
SWEEP_WATCHDOG_SLOTS = 6000
WRITE_OFF_SPAN = 2
CLAMPED_WRITE_OFFS = 2

# Several VOQs and ports under load
LOAD = 0.8
LOW_FRACTION = 0.5
LOAD_WARMUP_SLOTS = 100
LOAD_LOWERED_SLOTS = 150
LOAD_RAISED_SLOTS = 100
BACKLOGS = ((1, (2, 0), 40), (4, (0, 1), 60), (6, (5, 0), 50), (7, (3, 1), 30))

# Raised and lowered again
CYCLE_INPUT = 2
CYCLE_VOQ = (5, 0)
CYCLE_CELLS = 150
CYCLE_LOWERED_SLOTS = 30
# The raise shows in the grants once the VOQ has been reported under it
CYCLE_RAISED_EXTRA_SLOTS = 16
ONE_SLOT_LEAD = 20
ONE_SLOT_AFTER_SLOTS = 30


class LimitRun:
    """VOQ_LIMIT applies with their live cycles, every report the cards sent, and the checks that use them.

    The monitor's tracker model takes, at each report, the limit live in the cycle in which the report is
    applied."""

    def __init__(self, env, monitor):
        self.env = env
        self.monitor = monitor
        self.limits = [(0, LIMIT_HIGH)]
        self.reports = [[] for _ in range(env.nports)]
        self.problems = []
        self._tracker_slot = None
        for card in env.cards:
            self._record_reports(card)
        self._follow_limit_in_model()

    # Recording

    def _record_reports(self, card):
        build = card.build_cell
        reports = self.reports[card.port]

        def build_cell(slot):
            cell, cell_type = build(slot)
            fields, crc_ok = crc.header_fields(cell[: crc.HDR_BYTES])
            if crc_ok:
                header = crc.UpHeader.unpack(fields)
                for field, report in enumerate((header.report_a, header.report_b)):
                    if report is not None and report.valid:
                        reports.append((slot, field, report))
            return cell, cell_type

        card.build_cell = build_cell

    def _follow_limit_in_model(self):
        monitor = self.monitor
        apply_tracker = monitor._apply_tracker
        report = monitor.tracker.report

        def follow_slot(slot, *args):
            self._tracker_slot = slot
            return apply_tracker(slot, *args)

        # Report A is called with the slot itself and report B with the next one
        def follow_report(ingress, output, cls, occupancy, grant_count, now):
            field = 0 if now == self._tracker_slot else 1
            monitor.tracker.voq_limit = self.limit_at(report_cycle(self._tracker_slot, field))
            return report(ingress, output, cls, occupancy, grant_count, now)

        monitor._apply_tracker = follow_slot
        monitor.tracker.report = follow_report

    def limit_at(self, cycle):
        """VOQ_LIMIT live in `cycle`."""
        value = self.limits[0][1]
        for live, limit in self.limits:
            if live <= cycle:
                value = limit
        return value

    # Applying

    async def apply_limit(self, value, access_cycle=None):
        """Write VOQ_LIMIT and APPLY, with the APPLY's first access cycle at `access_cycle` if given.
        Return the first cycle in which the value is live."""
        env = self.env
        await env.apb.write_reg("VOQ_LIMIT", value)
        if access_cycle is None:
            await env.apb.write_reg("APPLY", env.regs["APPLY_GO_MASK"])
        else:
            await wait_cycle(env, access_cycle - 1)
            await env.apb.write_reg("APPLY", env.regs["APPLY_GO_MASK"], aligned=True)
            if env.apb.last_access_cycle != access_cycle:
                env.fail(f"cycle {env.cycle}: APPLY first access cycle {env.apb.last_access_cycle}, planned {access_cycle}")
        live = apply_live_cycle(env.apb.last_access_cycle)
        self.limits.append((live, value))
        env.log.info(
            f"slot {env.slot}: VOQ_LIMIT {value} applied in cycle {env.apb.last_access_cycle}, live from cycle {live} "
            f"(slot {live // CYCLES_PER_SLOT})"
        )
        return live

    # Checks

    def clamped_reports(self, port, before_cycle=None):
        """Reports of `port` whose occupancy is above the limit live when each is applied, and with
        `before_cycle` only those counted before that cycle."""
        return [
            (slot, field, report)
            for slot, field, report in self.reports[port]
            if report.port < self.env.nports
            and report.occupancy > self.limit_at(report_cycle(slot, field))
            and (before_cycle is None or CYCLES_PER_SLOT * slot + REPORT_COUNT_PHASE[field] < before_cycle)
        ]

    async def check_protocol_errors(self, where, model=False):
        """PROTOCOL_ERRORS of every port counts exactly its reports above the live limit that were counted before
        the read's setup cycle. With `model`, once every report has been replayed, the tracker model must have
        clamped the same reports."""
        env = self.env
        for port in range(env.nports):
            seen = await env.apb.read_reg("PROTOCOL_ERRORS", port=port)
            clamped = self.clamped_reports(port, before_cycle=env.apb.last_access_cycle - 1)
            clamps = self.monitor.tracker.events[port].occupancy_clamps
            if seen != len(clamped) or (model and clamps != len(clamped)):
                first = [(slot, FIELD_NAMES[field], report.occupancy) for slot, field, report in clamped[:4]]
                self.problems.append(
                    f"{where}: port {port} PROTOCOL_ERRORS {seen}, {len(clamped)} reports above the live limit "
                    f"(first {first}), tracker model clamped {clamps}"
                )

    def grant_slots(self, port, voq):
        return sorted(grant.tx_slot for grant in self.env.cards[port].grant_log if (grant.port, grant.cls) == voq)

    def check_grant_bounds(self, ports=None):
        """Every grant of tx slot t finds the VOQ's last report r at or before slot t - VIEW_SLOTS, clamped to
        the limit live when r was applied. Grants of tx slots r - L + 1 to t are in flight at r or charged
        after it, so they can number at most the clamped occupancy of r. A grant that the card answered idle
        is written off in its answer slot, and commit sees the write-off if that slot is at most
        t - VIEW_SLOTS, so such a grant is not counted."""
        env = self.env
        latency = env.latency
        ports = range(env.nports) if ports is None else ports
        checked = 0
        for port in ports:
            by_voq = {}
            for slot, field, report in self.reports[port]:
                if report.port < env.nports:
                    by_voq.setdefault((report.port, report.cls), []).append((slot, field, report))
            idle = {
                (answer.grant.port, answer.grant.cls, answer.grant.tx_slot)
                for answer in env.cards[port].answers
                if answer.empty and answer.grant.tx_slot is not None
            }
            for voq in sorted({(grant.port, grant.cls) for grant in env.cards[port].grant_log}):
                grants = self.grant_slots(port, voq)
                written_off = [tx_slot for output, cls, tx_slot in idle if (output, cls) == voq]
                reports = sorted(by_voq.get(voq, []), key=lambda entry: (entry[0], entry[1]))
                for tx_slot in grants:
                    seen = [entry for entry in reports if entry[0] <= tx_slot - VIEW_SLOTS]
                    where = f"input {port} VOQ {voq} grant of tx slot {tx_slot}"
                    if not seen:
                        self.problems.append(f"{where}: no report of the VOQ at or before slot {tx_slot - VIEW_SLOTS}")
                        continue
                    slot, field, report = seen[-1]
                    limit = self.limit_at(report_cycle(slot, field))
                    allowed = min(report.occupancy, limit)
                    charged = sum(1 for grant in grants if slot - latency < grant <= tx_slot) - sum(
                        1 for grant in written_off if slot - latency < grant and grant + latency <= tx_slot - VIEW_SLOTS
                    )
                    checked += 1
                    if charged > allowed:
                        self.problems.append(
                            f"{where}: {charged} grants of tx slots {slot - latency + 1} to {tx_slot} against report "
                            f"{FIELD_NAMES[field]} of slot {slot} with occupancy {report.occupancy}, limit {limit}, "
                            f"allowed {allowed}"
                        )
        env.log.info(f"slot {env.slot}: {checked} grants checked against the clamped occupancy of their reports")
        return checked

    def busiest_window(self, port, voq, first, last):
        """Most grants of the VOQ in any L consecutive tx slots within first .. last."""
        grants = [slot for slot in self.grant_slots(port, voq) if first <= slot <= last]
        latency = self.env.latency
        return max((sum(1 for slot in grants if start <= slot < start + latency) for start in grants), default=0)

    async def finish(self, idle_answers=None):
        """Drain, check the grant bounds, protocol errors and accounting, and fail with every problem. Grants
        are answered idle only as `idle_answers` ({port: count}) plans, each counted in EMPTY_SLOTS."""
        env = self.env
        idle_answers = idle_answers or {}
        await env.drain()
        self.check_grant_bounds()
        await self.check_protocol_errors(f"slot {env.slot}", model=True)
        counters = await env.check_accounting()
        for card in env.cards:
            idle = card.stats.sent_idle_granted
            empty = counters[card.port]["EMPTY_SLOTS"]
            planned = idle_answers.get(card.port, 0)
            if idle != planned or empty != planned:
                self.problems.append(
                    f"port {card.port}: {idle} grants answered idle and EMPTY_SLOTS {empty}, expected {planned}"
                )
        finish(env, self.monitor, self.problems)


def report_cycle(slot, field):
    return CYCLES_PER_SLOT * slot + REPORT_APPLY_PHASE[field]


async def wait_cycle(env, cycle):
    """Return at the falling edge of `cycle`, where an aligned transfer starts its setup phase."""
    while env.cycle < cycle:
        await ClockCycles(env.dut.clk, cycle - env.cycle, rising=False)
    if env.cycle != cycle:
        env.fail(f"cycle {env.cycle}: too late for an APB setup phase in cycle {cycle}")


def steer_reports(card, voq, chosen):
    """Let `card` report `voq` only in the fields that `chosen` ({slot: fields, 0 for A and 1 for B}) names,
    with its true occupancy and grant count. Other reports of the VOQ are left out. Return a function that
    gives the card its own reports back."""
    own = card._reports
    index = 2 * voq[0] + voq[1]

    def reports(slot):
        fields = [
            crc.Report() if report.valid and (report.port, report.cls) == voq else report for report in own(slot)
        ]
        for field in chosen.get(slot, ()):
            fields[field] = crc.Report(1, *voq, min(OCC_MAX, len(card.voq[index])), card.grant_count[index])
        return tuple(fields)

    card._reports = reports

    def release():
        del card._reports

    return release


async def start_limit_run(dut, watchdog_slots):
    """Start a SchedEnv with its monitor and a LimitRun, and bring every port UP."""
    env = SchedEnv(dut, seed=arrival_seed())
    env.set_watchdog(CYCLES_PER_SLOT * watchdog_slots)
    await env.start()
    monitor = SchedMonitor(env)
    env.monitor = monitor
    run = LimitRun(env, monitor)
    await env.bring_up()
    monitor.enabled = True
    return run


@cocotb.test()
async def limit_lowered_with_grants_in_flight(dut):
    """Every port UP. The card of input 4 queues 60 cells in VOQ (0, 1) and reports them with VOQ_LIMIT at
    4095. Twelve slots later VOQ_LIMIT is written to 3 and applied while grants of the VOQ are in flight.
    The run finishes with the checkers on, every grant keeps within the estimate and credit rules and within
    the clamped occupancy of the report it was decided on, PROTOCOL_ERRORS of input 4 counts each report
    above the live limit, and every cell is delivered once."""
    run = await start_limit_run(dut, WATCHDOG_SLOTS)
    env = run.env
    card = env.cards[HELD_INPUT]
    card.add_cells(*HELD_VOQ, HELD_CELLS, env.slot)

    # Wait for the card to report the cells
    queued = env.slot
    reported = None
    while reported is None:
        if env.slot > queued + FIRST_REPORT_SLOTS:
            env.fail(f"slot {env.slot}: input {HELD_INPUT} has not reported VOQ {HELD_VOQ} since slot {queued}")
        await env.wait_slots(1)
        full = [
            slot
            for slot, _, report in run.reports[HELD_INPUT]
            if (report.port, report.cls, report.occupancy) == (*HELD_VOQ, HELD_CELLS)
        ]
        reported = full[0] if full else None
    await env.wait_slot(reported + APPLY_AFTER_SLOTS)
    live = await run.apply_limit(LIMIT_LOW)
    live_slot = live // CYCLES_PER_SLOT

    # Check that grants of the VOQ were in flight when the limit went live
    await env.wait_slot(live_slot + LOWERED_SLOTS)
    in_flight = [slot for slot in run.grant_slots(HELD_INPUT, HELD_VOQ) if live_slot - env.latency < slot <= live_slot]
    env.log.info(f"slot {env.slot}: grants of tx slots {in_flight} in flight at the live edge")
    if not in_flight:
        run.problems.append(f"no grant of input {HELD_INPUT} VOQ {HELD_VOQ} in flight when VOQ_LIMIT {LIMIT_LOW} went live")
    clamped = run.clamped_reports(HELD_INPUT)
    if not clamped:
        run.problems.append(f"input {HELD_INPUT} sent no report above VOQ_LIMIT {LIMIT_LOW}, so the clamp was not exercised")
    await run.apply_limit(LIMIT_HIGH)
    await run.finish()


async def sweep_point(run, port, offset, field, phase):
    """One point of the sweep: VOQ (0, 1) of input `port` is reported with 60 cells, then only in `field` of
    slot live + `offset` and in report A of slot live + HOLD_SLOTS, where the lower limit is live from cycle
    4 live and the APPLY's first access cycle is at `phase` of slot live - 2."""
    env = run.env
    card = env.cards[port]
    first = env.slot + SWEEP_FIRST_REPORT_LEAD
    live_slot = first + APPLY_AFTER_SLOTS + APPLY_LIVE_SLOTS
    edge = live_slot + offset
    clamp = live_slot + HOLD_SLOTS
    chosen = {first: (0,), clamp: (0,)}
    chosen[edge] = chosen.get(edge, ()) + (field,)
    release = steer_reports(card, HELD_VOQ, chosen)
    card.add_cells(*HELD_VOQ, HELD_CELLS, env.slot)
    where = f"input {port} live slot {live_slot}, report {FIELD_NAMES[field]} of slot {edge}, APPLY at phase {phase}"
    before = len(run.clamped_reports(port))

    # Lower the limit with the live edge at the planned slot
    live = await run.apply_limit(LIMIT_LOW, CYCLES_PER_SLOT * (live_slot - APPLY_LIVE_SLOTS) + phase)
    if live != CYCLES_PER_SLOT * live_slot:
        run.problems.append(f"{where}: VOQ_LIMIT live from cycle {live}, expected {CYCLES_PER_SLOT * live_slot}")
    await env.wait_slot(clamp + 1)
    release()
    await env.wait_slot(clamp + CLAMPED_SLOTS)

    # Check that an answer and a grant of the VOQ fall next to the live edge
    grants = run.grant_slots(port, HELD_VOQ)
    answered = live_slot - 1 - env.latency
    if answered not in grants or live_slot not in grants:
        run.problems.append(
            f"{where}: no grant of tx slot {answered} answered in slot {live_slot - 1} or no grant of tx slot {live_slot}, "
            f"so no update of the held estimate reached the edge"
        )

    # Check which limit judged the edge report and that a report judged on the old one kept Q
    judged_new = report_cycle(edge, field) >= live
    edge_report = [report for slot, fields, report in run.reports[port] if slot == edge and fields == field]
    if len(edge_report) != 1 or (edge_report[0].port, edge_report[0].cls) != HELD_VOQ:
        run.problems.append(f"{where}: the card sent {edge_report} in that field, expected one report of VOQ {HELD_VOQ}")
    new_clamps = run.clamped_reports(port)[before:]
    edge_clamped = any((slot, fields) == (edge, field) for slot, fields, _ in new_clamps)
    held = run.busiest_window(port, HELD_VOQ, live_slot + VIEW_SLOTS, clamp + VIEW_SLOTS - 1)
    env.log.info(
        f"{where}: edge report judged on the {'new' if judged_new else 'old'} limit, clamped {edge_clamped}; "
        f"at most {held} grants in {env.latency} tx slots between the live edge and the next report"
    )
    if edge_report and edge_report[0].occupancy <= LIMIT_LOW:
        run.problems.append(f"{where}: edge report occupancy {edge_report[0].occupancy}, not above {LIMIT_LOW}")
    if not judged_new and held <= LIMIT_LOW:
        run.problems.append(
            f"{where}: at most {held} grants in {env.latency} tx slots while Q of the old limit was held, "
            f"expected more than {LIMIT_LOW}"
        )
    await run.check_protocol_errors(where)
    await run.apply_limit(LIMIT_HIGH)
    await env.drain()


@cocotb.test()
async def limit_lowered_around_reports(dut):
    """VOQ (0, 1) of one of inputs 4 to 7, whose cards keep phases 0 to 3, holds 60 cells with grants in every
    slot, and VOQ_LIMIT falls from 4095 to 3 with the new value live from cycle 4s. The VOQ is reported only
    in report A or B of slot s - 2, s - 1, s or s + 1, then in report A of slot s + 12. Reports applied
    before cycle 4s (A of s - 2 and s - 1, B of s - 2) are judged on 4095, so Q stays above 3 and the VOQ keeps more than 3 grants in flight until slot s + 12; the
    others are clamped and counted. The VOQ's answer of slot s - 1 and its grant of tx slot s, both applied
    on a held estimate above 3, reach the weight unit in the first live slot, with the report events moved
    across the edge between them. The APPLY's first access cycle takes each of the four phases of slot
    s - 2, which must not move the live edge."""
    run = await start_limit_run(dut, SWEEP_WATCHDOG_SLOTS)
    for index, (offset, field) in enumerate(SWEEP_REPORTS):
        port = SWEEP_INPUTS[index // 2 % len(SWEEP_INPUTS)]
        await sweep_point(run, port, offset, field, index % CYCLES_PER_SLOT)
    await run.finish()


@cocotb.test()
async def limit_lowered_with_write_offs(dut):
    """Input 4's VOQ (0, 1) holds 60 cells with grants in every slot and is reported only in slots f and
    s + 12, where VOQ_LIMIT falls from 4095 to 3 live from cycle 4s. The card answers the grants of answer
    slots s - 2 to s + 2 idle, so each is written off and raises the held estimate, still above 3, by one
    around the live edge. Once the report of slot s + 12 has clamped Q to 3, the card answers the first two
    grants decided on it idle too, and their write-offs let commit grant again before the next report.
    Every write-off counts in EMPTY_SLOTS, the grants it frees keep within the clamped occupancy of the
    report, and every cell is delivered once."""
    run = await start_limit_run(dut, WATCHDOG_SLOTS)
    env = run.env
    card = env.cards[HELD_INPUT]
    first = env.slot + SWEEP_FIRST_REPORT_LEAD
    live_slot = first + APPLY_AFTER_SLOTS + APPLY_LIVE_SLOTS
    clamp = live_slot + HOLD_SLOTS
    release = steer_reports(card, HELD_VOQ, {first: (0,), clamp: (0,)})
    card.add_cells(*HELD_VOQ, HELD_CELLS, env.slot)
    card.idle_answer_slots = set(range(live_slot - WRITE_OFF_SPAN, live_slot + WRITE_OFF_SPAN + 1))
    await run.apply_limit(LIMIT_LOW, CYCLES_PER_SLOT * (live_slot - APPLY_LIVE_SLOTS))
    await env.wait_slot(clamp + 1)
    release()

    # Answer the first grants decided on the clamped Q idle
    clamped = []
    while len(clamped) < CLAMPED_WRITE_OFFS:
        if env.slot > clamp + CLAMPED_SLOTS:
            env.fail(f"slot {env.slot}: {len(clamped)} grants of VOQ {HELD_VOQ} decided on the report of slot {clamp}")
        await env.wait_slots(1)
        clamped = [slot for slot in run.grant_slots(HELD_INPUT, HELD_VOQ) if slot >= clamp + VIEW_SLOTS]
        clamped = clamped[:CLAMPED_WRITE_OFFS]
    card.idle_answer_slots.update(slot + env.latency for slot in clamped)
    await env.wait_slot(max(clamp + CLAMPED_SLOTS, max(card.idle_answer_slots) + 1))

    # Check that every planned slot wrote a grant off
    idle = sorted(answer.grant.answer_slot for answer in card.answers if answer.empty)
    env.log.info(f"slot {env.slot}: grants answered idle in slots {idle}")
    if idle != sorted(card.idle_answer_slots):
        run.problems.append(f"grants answered idle in slots {idle}, planned {sorted(card.idle_answer_slots)}")
    await run.apply_limit(LIMIT_HIGH)
    await run.finish({HELD_INPUT: len(idle)})


@cocotb.test()
async def limit_lowered_under_load(dut):
    """Uniform load 0.8 over both classes on every port, with backlogs in VOQs of inputs 1, 4, 6 and 7.
    VOQ_LIMIT falls from 4095 to 3 at once for every VOQ, holds for 150 slots and rises again. Every grant
    keeps within the clamped occupancy of the report it was decided on and within the estimate and credit
    rules, every port counts its clamped reports in PROTOCOL_ERRORS, and every cell is delivered once."""
    run = await start_limit_run(dut, WATCHDOG_SLOTS)
    env = run.env
    first = env.slot + 2
    last = first + LOAD_WARMUP_SLOTS + LOAD_LOWERED_SLOTS + LOAD_RAISED_SLOTS
    env.set_load(uniform_rates(env.nports, LOAD, LOW_FRACTION), first, last)
    await env.wait_slot(first + LOAD_WARMUP_SLOTS)
    for port, voq, cells in BACKLOGS:
        env.cards[port].add_cells(*voq, cells, env.slot)
    await env.wait_slots(APPLY_AFTER_SLOTS)
    live = await run.apply_limit(LIMIT_LOW)
    live_slot = live // CYCLES_PER_SLOT
    await env.wait_slot(live_slot + LOAD_LOWERED_SLOTS)
    clamping = {port: len(run.clamped_reports(port)) for port in range(env.nports)}
    env.log.info(f"slot {env.slot}: reports above the live limit per port {clamping}")
    starved = [port for port, _, _ in BACKLOGS if not clamping[port]]
    if starved:
        run.problems.append(f"backlogged inputs {starved} sent no report above VOQ_LIMIT {LIMIT_LOW}")
    await run.apply_limit(LIMIT_HIGH)
    await env.wait_slot(last)
    await run.finish()


@cocotb.test()
async def limit_raised_and_lowered(dut):
    """Input 2's VOQ (5, 0) holds 150 cells. VOQ_LIMIT falls to 3, rises to 4095 and falls to 3 again with
    grants in flight each time, and the VOQ is granted more than 3 times in L tx slots once the raise is
    live and the VOQ has been reported under it. Then two applies one slot apart make 3 live for exactly
    slot x + 2, with the VOQ reported only in report B of slot x + 1 and reports A and B of slot x + 2: the
    first two are clamped and counted, the third is not. Every grant keeps within the clamped occupancy of
    its report and every cell is delivered once."""
    run = await start_limit_run(dut, WATCHDOG_SLOTS)
    env = run.env
    card = env.cards[CYCLE_INPUT]
    card.add_cells(*CYCLE_VOQ, CYCLE_CELLS, env.slot)
    await env.wait_slots(APPLY_AFTER_SLOTS)

    # Lower, raise and lower again
    lowered = await run.apply_limit(LIMIT_LOW) // CYCLES_PER_SLOT
    await env.wait_slot(lowered + CYCLE_LOWERED_SLOTS)
    raised = await run.apply_limit(LIMIT_HIGH) // CYCLES_PER_SLOT
    await env.wait_slot(raised + REPORT_ROUND_SLOTS[env.nports] + CYCLE_RAISED_EXTRA_SLOTS)
    again = await run.apply_limit(LIMIT_LOW) // CYCLES_PER_SLOT
    await env.wait_slot(again + CYCLE_LOWERED_SLOTS)
    busiest = run.busiest_window(CYCLE_INPUT, CYCLE_VOQ, raised + VIEW_SLOTS, again - 1)
    env.log.info(f"slot {env.slot}: at most {busiest} grants in {env.latency} tx slots while 4095 was live")
    if busiest <= LIMIT_LOW:
        run.problems.append(f"at most {busiest} grants in {env.latency} tx slots after the raise, expected more than {LIMIT_LOW}")
    await run.apply_limit(LIMIT_HIGH)

    # Lower the limit for exactly one slot
    x = env.slot + ONE_SLOT_LEAD
    release = steer_reports(card, CYCLE_VOQ, {x + 1: (1,), x + 2: (0, 1)})
    await run.apply_limit(LIMIT_LOW, CYCLES_PER_SLOT * x)
    await run.apply_limit(LIMIT_HIGH, CYCLES_PER_SLOT * (x + 1) + 3)
    await env.wait_slot(x + 3)
    release()
    clamped = [(slot, FIELD_NAMES[field]) for slot, field, _ in run.clamped_reports(CYCLE_INPUT) if x <= slot <= x + 2]
    sent = [
        (slot, FIELD_NAMES[field], report.occupancy)
        for slot, field, report in run.reports[CYCLE_INPUT]
        if x <= slot <= x + 2 and (report.port, report.cls) == CYCLE_VOQ
    ]
    env.log.info(f"slot {env.slot}: reports {sent} around the one-slot limit, judged above it {clamped}")
    if clamped != [(x + 1, "B"), (x + 2, "A")]:
        run.problems.append(f"reports above the one-slot limit {clamped}, expected B of slot {x + 1} and A of slot {x + 2}")
    await env.wait_slots(ONE_SLOT_AFTER_SLOTS)
    await run.check_protocol_errors("one-slot limit")
    await run.finish()


TESTCASES = (
    "limit_lowered_with_grants_in_flight",
    "limit_lowered_around_reports",
    "limit_lowered_with_write_offs",
    "limit_lowered_under_load",
    "limit_raised_and_lowered",
)


@pytest.mark.parametrize(("nports", "testcase"), cases(TESTCASES, {(32, testcase) for testcase in TESTCASES}))
def test_top_voq_limit(nports, testcase):
    run_top(__file__, nports, testcase)
