"""Unit tests of chx_fence against a Python model of the fence state machine in the interface specification."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NPORTS = 8
SLOT_CYCLES = 4
WATCHDOG_CYCLES = 200_000
GOOD_HDR_TO_RESYNC = 2
HDR_LOSS_SLOTS = 3

DOWN, RESYNC, UP, DEGRADED = range(4)
STATE_NAMES = ["DOWN", "RESYNC", "UP", "DEGRADED"]

# rx_link_t bit positions: {link_up, good_header, framing_lost, header_lost, degraded, window_bad, window_good}
LINK_UP, GOOD_HEADER, FRAMING_LOST, HEADER_LOST, LINK_DEGRADED, WINDOW_BAD, WINDOW_GOOD = 6, 5, 4, 3, 2, 1, 0
LINK_W = 7


class PortInputs:
    """What one port shows the fence in one slot."""

    def __init__(self):
        self.admin = 0
        self.link_up = 0
        self.header = "none"  # good, bad or none
        self.framing_lost = 0
        self.degraded = 0
        self.window_bad = 0
        self.window_good = 0
        self.round_done = 0
        self.idle_in = 1
        self.idle_out = 1
        self.bad_run = 0

    def link_word(self):
        good = self.header == "good"
        header_lost = self.bad_run >= HDR_LOSS_SLOTS
        return ((self.link_up << LINK_UP) | (good << GOOD_HEADER) | (self.framing_lost << FRAMING_LOST)
                | (header_lost << HEADER_LOST) | (self.degraded << LINK_DEGRADED)
                | (self.window_bad << WINDOW_BAD) | (self.window_good << WINDOW_GOOD))

    def count_header(self):
        """The receive link flags header loss after three cells in a row with header errors."""
        self.bad_run = self.bad_run + 1 if self.header == "bad" else 0


class FenceModel:
    """Per port: state, good headers in consecutive slots, freed counts seen since RESYNC."""

    def __init__(self):
        self.state = [DOWN] * NPORTS
        self.good_run = [0] * NPORTS
        self.freed_seen = [False] * NPORTS

    def slot(self, inputs, fence_on_degrade):
        """Apply one slot; return per port (state changed, resync started, degraded entered)."""
        events = []
        for port, pin in enumerate(inputs):
            good = pin.header == "good"
            self.good_run[port] = self.good_run[port] + 1 if good else 0
            lost = (not pin.admin or not pin.link_up or pin.framing_lost or pin.bad_run >= HDR_LOSS_SLOTS)
            state = self.state[port]
            freed = self.freed_seen[port] or good
            if state == DOWN:
                new = RESYNC if not lost and self.good_run[port] >= GOOD_HDR_TO_RESYNC else DOWN
            elif state == RESYNC:
                if lost:
                    new = DOWN
                elif pin.round_done and freed and pin.idle_in and pin.idle_out:
                    new = UP
                else:
                    new = RESYNC
            elif state == UP:
                new = DOWN if lost else DEGRADED if pin.window_bad else UP
            else:
                new = DOWN if lost or (fence_on_degrade and pin.window_bad) else UP if pin.window_good else DEGRADED
            self.freed_seen[port] = state == RESYNC and freed
            self.state[port] = new
            events.append((new != state, new == RESYNC and state != RESYNC, new == DEGRADED and state != DEGRADED))
        return events


class FenceBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = FenceModel()
        self.inputs = [PortInputs() for _ in range(NPORTS)]
        self.fence_on_degrade = 0
        self.slot = 0
        self.cycle = 0
        self.transitions = set()

    async def start(self, clock=True):
        """Reset the unit; the first bench of a test starts the clock, later ones reset it mid-slot."""
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        else:
            await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.slot_phase.value = 0
        dut.cfg.value = 0
        dut.cfg_admin_enable.value = 0
        dut.rx_fence_link.value = 0
        dut.track_fence_round_done.value = 0
        dut.slot_fence_idle_in.value = 0
        dut.slot_fence_idle_out.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run_slot(self):
        """Drive one slot with the current inputs and check states and pulses against the model."""
        dut = self.dut
        for pin in self.inputs:
            pin.count_header()
        expected_events = self.model.slot(self.inputs, self.fence_on_degrade)
        link = 0
        admin = round_done = idle_in = idle_out = 0
        for port, pin in enumerate(self.inputs):
            link |= pin.link_word() << (port * LINK_W)
            admin |= pin.admin << port
            round_done |= pin.round_done << port
            idle_in |= pin.idle_in << port
            idle_out |= pin.idle_out << port
        pulses = [[0, 0, 0] for _ in range(NPORTS)]
        for phase in range(SLOT_CYCLES):
            dut.slot_phase.value = phase
            if phase == 0:
                dut.rx_fence_link.value = link
                dut.cfg_admin_enable.value = admin
                dut.track_fence_round_done.value = round_done
                dut.slot_fence_idle_in.value = idle_in
                dut.slot_fence_idle_out.value = idle_out
                dut.cfg.value = self.fence_on_degrade
            await RisingEdge(dut.clk)
            await ReadOnly()
            changes = int(dut.fence_csr_state_change.value.to_unsigned())
            starts = int(dut.fence_resync_start.value.to_unsigned())
            degraded = int(dut.fence_csr_degraded.value.to_unsigned())
            for port in range(NPORTS):
                pulses[port][0] += (changes >> port) & 1
                pulses[port][1] += (starts >> port) & 1
                pulses[port][2] += (degraded >> port) & 1
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError(f"watchdog: test still running after {WATCHDOG_CYCLES} cycles")
        states = int(dut.fence_state.value.to_unsigned())
        scheduled = int(dut.fence_scheduled.value.to_unsigned())
        for port in range(NPORTS):
            got = (states >> (2 * port)) & 3
            want = self.model.state[port]
            assert got == want, (
                f"slot {self.slot} port {port}: state {STATE_NAMES[got]}, model {STATE_NAMES[want]}")
            want_scheduled = int(want in (UP, DEGRADED))
            assert (scheduled >> port) & 1 == want_scheduled, (
                f"slot {self.slot} port {port}: scheduled {(scheduled >> port) & 1}, model {want_scheduled}")
            want_pulses = [int(flag) for flag in expected_events[port]]
            assert pulses[port] == want_pulses, (
                f"slot {self.slot} port {port}: pulses (change, resync, degraded) {pulses[port]}, "
                f"model {want_pulses}")
        self.slot += 1

    def state(self, port):
        return self.model.state[port]

    async def run_until(self, port, state, limit=100):
        """Run slots until the model puts `port` in `state`; fail after `limit` slots."""
        for _ in range(limit):
            if self.state(port) == state:
                return
            before = self.state(port)
            await self.run_slot()
            self.transitions.add((before, self.state(port)))
        assert self.state(port) == state, (
            f"slot {self.slot} port {port}: model still {STATE_NAMES[self.state(port)]} after {limit} slots, "
            f"expected {STATE_NAMES[state]}")

    async def run_slots(self, count):
        for _ in range(count):
            before = [self.state(port) for port in range(NPORTS)]
            await self.run_slot()
            for port in range(NPORTS):
                self.transitions.add((before[port], self.state(port)))


def healthy(pin):
    pin.admin = 1
    pin.link_up = 1
    pin.header = "good"
    pin.framing_lost = 0
    pin.degraded = 0
    pin.window_bad = 0
    pin.window_good = 0


async def bring_up(bench, port):
    """Admit `port`: two good headers, a report round, no grant in flight."""
    pin = bench.inputs[port]
    healthy(pin)
    pin.round_done = 0
    await bench.run_until(port, RESYNC, limit=4)
    pin.round_done = 1
    await bench.run_until(port, UP, limit=4)


@cocotb.test()
async def every_transition(dut):
    """Walks port 0 through every transition of the fence table, each cause of DOWN on its own, with the
    other ports held in DOWN, and checks states and pulses every slot."""
    bench = FenceBench(dut)
    await bench.start()
    pin = bench.inputs[0]
    await bench.run_slots(3)

    # DOWN -> RESYNC needs admin, link up and two good headers in consecutive slots
    pin.admin, pin.link_up, pin.header = 1, 1, "good"
    await bench.run_slots(1)
    assert bench.state(0) == DOWN, "port 0 left DOWN after one good header"
    pin.header = "bad"
    await bench.run_slots(1)
    pin.header = "good"
    await bench.run_slots(1)
    assert bench.state(0) == DOWN, "port 0 left DOWN on good headers that were not consecutive"
    await bench.run_until(0, RESYNC, limit=2)

    # RESYNC -> UP waits for the round, freed counts, and zero grants in flight
    pin.round_done = 1
    pin.idle_in = 0
    await bench.run_slots(5)
    assert bench.state(0) == RESYNC, "port 0 left RESYNC with a grant in flight as input"
    pin.idle_in, pin.idle_out = 1, 0
    await bench.run_slots(5)
    assert bench.state(0) == RESYNC, "port 0 left RESYNC with a grant in flight as output"
    pin.idle_out = 1
    await bench.run_until(0, UP, limit=2)

    # UP <-> DEGRADED on window ends; the degraded level alone moves nothing
    pin.degraded = 1
    await bench.run_slots(3)
    assert bench.state(0) == UP, "port 0 left UP on the degraded level without a window end"
    pin.window_bad = 1
    await bench.run_until(0, DEGRADED, limit=2)
    pin.window_bad = 0
    pin.degraded = 0
    await bench.run_slots(3)
    assert bench.state(0) == DEGRADED, "port 0 left DEGRADED without a good window end"
    pin.window_good = 1
    await bench.run_until(0, UP, limit=2)
    pin.window_good = 0

    # DEGRADED -> DOWN with fence-on-degrade, only at a further bad window
    pin.degraded = 1
    pin.window_bad = 1
    await bench.run_until(0, DEGRADED, limit=2)
    pin.window_bad = 0
    bench.fence_on_degrade = 1
    await bench.run_slots(3)
    assert bench.state(0) == DEGRADED, "port 0 left DEGRADED when fence-on-degrade was set, before a window end"
    pin.window_bad = 1
    await bench.run_until(0, DOWN, limit=2)
    bench.fence_on_degrade = 0
    pin.window_bad = 0
    pin.degraded = 0

    # Every cause of DOWN from RESYNC, UP and DEGRADED
    causes = ["admin", "link_up", "framing", "headers"]
    for from_state in (RESYNC, UP, DEGRADED):
        for cause in causes:
            healthy(pin)
            pin.round_done = 0
            await bench.run_until(0, RESYNC, limit=4)
            if from_state != RESYNC:
                pin.round_done = 1
                await bench.run_until(0, UP, limit=2)
            if from_state == DEGRADED:
                pin.window_bad = 1
                await bench.run_until(0, DEGRADED, limit=2)
                pin.window_bad = 0
            if cause == "admin":
                pin.admin = 0
            elif cause == "link_up":
                pin.link_up = 0
            elif cause == "framing":
                pin.framing_lost = 1
            else:
                pin.header = "bad"
                await bench.run_slots(HDR_LOSS_SLOTS - 1)
                assert bench.state(0) == from_state, (
                    f"port 0 left {STATE_NAMES[from_state]} after {HDR_LOSS_SLOTS - 1} bad headers")
            await bench.run_until(0, DOWN, limit=2)
            dut._log.info("every_transition: %s -> DOWN on %s", STATE_NAMES[from_state], cause)

    wanted = {(DOWN, RESYNC), (RESYNC, UP), (RESYNC, DOWN), (UP, DEGRADED), (DEGRADED, UP), (UP, DOWN),
              (DEGRADED, DOWN)}
    missing = wanted - bench.transitions
    assert not missing, f"transitions never taken: {missing}"


@cocotb.test()
async def readmission_waits_for_in_flight(dut):
    """DR-7: a port whose report round completes while grants are still in flight as input or output stays
    in RESYNC until both in-flight counts are zero, on every port at once."""
    bench = FenceBench(dut)
    await bench.start()
    for port in range(NPORTS):
        await bring_up(bench, port)
    for port in range(NPORTS):
        bench.inputs[port].link_up = 0
    await bench.run_slots(2)
    assert all(bench.state(port) == DOWN for port in range(NPORTS)), "ports not DOWN after link loss"
    for port in range(NPORTS):
        healthy(bench.inputs[port])
        bench.inputs[port].round_done = 1
        bench.inputs[port].idle_in = 0
        bench.inputs[port].idle_out = int(port % 2 == 0)
    await bench.run_slots(40)
    assert all(bench.state(port) == RESYNC for port in range(NPORTS)), (
        f"a port left RESYNC with grants in flight: {[STATE_NAMES[bench.state(p)] for p in range(NPORTS)]}")
    for port in range(NPORTS):
        bench.inputs[port].idle_in = 1
    await bench.run_slots(2)
    for port in range(NPORTS):
        want = UP if port % 2 == 0 else RESYNC
        assert bench.state(port) == want, f"port {port}: {STATE_NAMES[bench.state(port)]}, expected {STATE_NAMES[want]}"
    for port in range(NPORTS):
        bench.inputs[port].idle_out = 1
    await bench.run_slots(2)
    assert all(bench.state(port) == UP for port in range(NPORTS)), "ports not readmitted at zero in flight"


@cocotb.test()
async def readmission_while_degraded(dut):
    """A port readmitted through RESYNC while its link is still flagged degraded stays UP with fence-on-degrade
    set until a window ends: a good window end keeps it UP, a bad one makes it DEGRADED, and only the next
    bad one sends it DOWN."""
    bench = FenceBench(dut)
    await bench.start()
    pin = bench.inputs[0]
    healthy(pin)
    pin.degraded = 1
    bench.fence_on_degrade = 1
    pin.round_done = 0
    await bench.run_until(0, RESYNC, limit=4)
    pin.round_done = 1
    await bench.run_until(0, UP, limit=4)
    await bench.run_slots(20)
    assert bench.state(0) == UP, f"port 0 {STATE_NAMES[bench.state(0)]} on the degraded level alone, expected UP"
    pin.window_good = 1
    await bench.run_slots(1)
    pin.window_good = 0
    assert bench.state(0) == UP, f"port 0 {STATE_NAMES[bench.state(0)]} after a good window end, expected UP"
    pin.window_bad = 1
    await bench.run_slots(1)
    pin.window_bad = 0
    assert bench.state(0) == DEGRADED, f"port 0 {STATE_NAMES[bench.state(0)]} after a bad window, expected DEGRADED"
    await bench.run_slots(10)
    assert bench.state(0) == DEGRADED, f"port 0 {STATE_NAMES[bench.state(0)]} between windows, expected DEGRADED"
    pin.window_bad = 1
    await bench.run_slots(1)
    pin.window_bad = 0
    assert bench.state(0) == DOWN, f"port 0 {STATE_NAMES[bench.state(0)]} after a further bad window, expected DOWN"
    dut._log.info("readmission_while_degraded: UP, DEGRADED and DOWN only at window ends")


@cocotb.test()
async def random_links(dut):
    """Checks every port's state and pulses every slot against the model under random link, admin, round
    and in-flight inputs for 3,000 slots."""
    bench = FenceBench(dut)
    await bench.start()
    rng = random.Random(5)
    for slot in range(3000):
        for pin in bench.inputs:
            if rng.random() < 0.02:
                pin.admin ^= 1
            if rng.random() < 0.02:
                pin.link_up ^= 1
            pin.header = rng.choices(["good", "bad", "none"], weights=[90, 6, 4])[0]
            pin.framing_lost = int(rng.random() < 0.01)
            if rng.random() < 0.03:
                pin.degraded ^= 1
            window = rng.random()
            pin.window_bad = int(window < 0.02)
            pin.window_good = int(0.02 <= window < 0.04)
            pin.round_done = int(rng.random() < 0.3)
            pin.idle_in = int(rng.random() < 0.7)
            pin.idle_out = int(rng.random() < 0.7)
        if rng.random() < 0.01:
            bench.fence_on_degrade ^= 1
        before = [bench.state(port) for port in range(NPORTS)]
        await bench.run_slot()
        for port in range(NPORTS):
            bench.transitions.add((before[port], bench.state(port)))
        if slot % 1000 == 999:
            dut._log.info("random_links: slot %d, transitions seen %s", slot + 1,
                          sorted((STATE_NAMES[a], STATE_NAMES[b]) for a, b in bench.transitions if a != b))
    wanted = {(DOWN, RESYNC), (RESYNC, UP), (RESYNC, DOWN), (UP, DEGRADED), (DEGRADED, UP), (UP, DOWN),
              (DEGRADED, DOWN)}
    missing = wanted - bench.transitions
    assert not missing, f"random run never took transitions {missing}"


@cocotb.test()
async def conditions_at_one_boundary(dut):
    """Where several rows apply at one slot boundary, a DOWN condition wins, an UP port goes no further than
    DEGRADED, a DEGRADED port stays on a bad window without fence-on-degrade, and good headers seen before the
    admin enable count toward RESYNC."""
    bench = FenceBench(dut)
    await bench.start()
    for port in range(5):
        await bring_up(bench, port)

    # Put ports 1, 2 and 4 in DEGRADED
    for port in (1, 2, 4):
        bench.inputs[port].window_bad = 1
    await bench.run_slots(1)
    for port in (1, 2, 4):
        bench.inputs[port].window_bad = 0
        assert bench.state(port) == DEGRADED, f"port {port}: {STATE_NAMES[bench.state(port)]}, expected DEGRADED"

    # Meet a DOWN condition with a window end on ports 0 and 1, and a fence-on-degrade window on port 3
    bench.fence_on_degrade = 1
    bench.inputs[0].link_up = 0
    bench.inputs[0].window_bad = 1
    bench.inputs[1].admin = 0
    bench.inputs[1].window_good = 1
    bench.inputs[3].window_bad = 1
    await bench.run_slots(1)
    assert bench.state(0) == DOWN, f"port 0: link down with a bad window gave {STATE_NAMES[bench.state(0)]}"
    assert bench.state(1) == DOWN, f"port 1: admin off with a good window gave {STATE_NAMES[bench.state(1)]}"
    assert bench.state(3) == DEGRADED, f"port 3: UP with fence-on-degrade gave {STATE_NAMES[bench.state(3)]}"
    dut._log.info("conditions_at_one_boundary: DOWN wins over window ends, UP stops at DEGRADED")

    # Hold a DEGRADED port on a bad window with fence-on-degrade clear
    bench.fence_on_degrade = 0
    bench.inputs[3].window_bad = 0
    bench.inputs[4].window_bad = 1
    await bench.run_slots(1)
    bench.inputs[4].window_bad = 0
    assert bench.state(4) == DEGRADED, f"port 4: bad window in DEGRADED gave {STATE_NAMES[bench.state(4)]}"

    # Meet a ready RESYNC port with a framing loss
    pin = bench.inputs[2]
    pin.framing_lost = 1
    await bench.run_until(2, DOWN, limit=1)
    pin.framing_lost = 0
    pin.round_done = 0
    await bench.run_until(2, RESYNC, limit=4)
    pin.round_done = 1
    pin.framing_lost = 1
    await bench.run_slots(1)
    assert bench.state(2) == DOWN, f"port 2: ready RESYNC with framing loss gave {STATE_NAMES[bench.state(2)]}"

    # Count good headers before the admin enable
    pin = bench.inputs[5]
    healthy(pin)
    pin.admin = 0
    await bench.run_slots(3)
    assert bench.state(5) == DOWN, f"port 5 left DOWN without admin enable: {STATE_NAMES[bench.state(5)]}"
    pin.admin = 1
    await bench.run_slots(1)
    assert bench.state(5) == RESYNC, f"port 5: {STATE_NAMES[bench.state(5)]} one slot after the admin enable"
    dut._log.info("conditions_at_one_boundary: headers before the admin enable count toward RESYNC")


@cocotb.test()
async def reset_mid_slot(dut):
    """Asserts reset mid-traffic with every port UP or DEGRADED: every port is DOWN after reset, and a port
    readmitted from the first slot after reset follows the model."""
    bench = FenceBench(dut)
    await bench.start()
    for port in range(NPORTS):
        await bring_up(bench, port)
    bench.inputs[3].degraded = 1
    bench.inputs[3].window_bad = 1
    await bench.run_slots(1)
    bench.inputs[3].window_bad = 0
    await bench.run_slots(1)
    assert bench.state(3) == DEGRADED, "port 3 not DEGRADED before reset"
    inputs = bench.inputs
    bench = FenceBench(dut)
    bench.inputs = inputs
    for pin in bench.inputs:
        pin.degraded = 0
        pin.window_bad = 0
        pin.window_good = 0
        pin.round_done = 0
    await bench.start(clock=False)
    await bench.run_slots(1)
    states = int(dut.fence_state.value.to_unsigned())
    assert states == 0, f"fence states {states:#x} after reset, expected every port DOWN"
    await bring_up(bench, 0)
    await bench.run_slots(10)


def test_fence():
    from tb import runner

    runner.run(name="fence", toplevel="chx_fence",
               filelists=["rtl/common/common.f", "rtl/fence/fence.f", "rtl/fence/fence_checkers.f"],
               test_module="test_fence", module_dir=Path(__file__).resolve().parent,
               parameters={"NPORTS": NPORTS})
