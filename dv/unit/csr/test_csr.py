"""Unit tests of the register block against the cycle model in dv/model/csr_model.py.

Every cycle the APB response (PREADY, PSLVERR, PRDATA), the staged and live configuration, the apply strobe,
the latency apply pulse and irq are compared with the model. Directed tests also check their own expected
values: reset values from the register description, the cycle at which an APPLY reaches the live
configuration, refusals, saturation and clears."""

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model.csr_model import (CFG_FIELDS, COUNTER_MAX, CREDIT_LIMIT_RESET, GLOBAL_COUNTERS, IRQ_COUNTER_SATURATION,
                             IRQ_DEGRADED, IRQ_PROTOCOL_ERROR, IRQ_STATE_CHANGE, PORT_COUNTERS, PORT_REGISTERS,
                             READ_ONLY_REGS, RX_EVENT_COUNTERS, SHADOW_MASKS, SHADOW_REGS, SHADOW_RESET,
                             SLOT_EVENT_COUNTERS, TRACK_EVENT_COUNTERS, VERSION_WORD, Apb, CsrModel, Inputs,
                             global_addr, live_fields, port_addr)
from tb.apb import RegisterMap

CLOCK_NS = 2
CFG_W = 89
CREDIT_W = 16
NCLASSES = 2
WATCHDOG_MARGIN_CYCLES = 64
RX_EVENTS_W, SLOT_EVENTS_W, TRACK_EVENTS_W = 5, 6, 3
FENCE_DOWN, FENCE_RESYNC, FENCE_UP, FENCE_DEGRADED = range(4)


def cfg_fields(word):
    values = {}
    for name, bits, _, _ in reversed(CFG_FIELDS):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


class Transfer:
    def __init__(self, write, addr, data=0, strobe=0xF, gap=0):
        self.write = write
        self.addr = addr
        self.data = data
        self.strobe = strobe
        self.gap = gap
        self.done = False
        self.rdata = None
        self.error = None
        self.access_cycle = None


class Bench:
    """Drives chx_csr cycle by cycle: one APB master, every event input and the slot phase."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.nports = int(os.environ.get("CHX_NPORTS", "8"))
        self.random = random.Random(seed)
        self.model = CsrModel(self.nports)
        self.cycle = 0
        self.queue = []
        self.current = None
        self.apb_state = "idle"
        self.gap = 0
        self.event_rate = 0.0
        self.fence_state = [FENCE_DOWN] * self.nports
        self.none_in_flight = True
        self.forced_events = {}
        self.forced_global = {}
        self.forced_on_access = False
        self.deposits = []
        self.seen = {}
        self.copy_cycles = []
        self.stage_cycles = []
        self.strobe_cycles = []
        self.apply_pulses = []
        self.live_change_cycles = []
        self.live_history = {}
        self.cycle_budget = 0

    async def start(self, cycle_budget, first_transfers=()):
        """Start the clock and the watchdog, then reset with `first_transfers` starting in cycle 0."""
        self.cycle_budget = cycle_budget
        # Hold reset from time zero: the flops start from random values
        self.dut.rst_n.value = 0
        self.drive_quiet()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.watchdog())
        await self.reset(first_transfers)

    async def watchdog(self):
        """Fail the test when it runs past its cycle budget."""
        cycles = 0
        while True:
            await RisingEdge(self.dut.clk)
            cycles += 1
            if cycles > self.cycle_budget + WATCHDOG_MARGIN_CYCLES:
                raise AssertionError(f"watchdog: test still running after {cycles} cycles")

    def drive_quiet(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_pprot.value = 0
        dut.slot_phase.value = 0
        dut.slot_none_in_flight.value = 1
        dut.fence_state.value = 0
        for name in ("rx_csr_events", "slot_csr_events", "track_csr_events", "credit_csr_freed_refused",
                     "commit_csr_dropped_edge", "commit_csr_matching", "commit_csr_converged",
                     "auction_csr_price_saturated", "fence_csr_state_change", "fence_csr_degraded"):
            getattr(dut, name).value = 0

    async def reset(self, first_transfers=()):
        """Assert rst_n mid-cycle, release it after a rising edge; that cycle is cycle 0."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.drive_quiet()
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.cycle = 0
        self.queue = list(first_transfers)
        self.current = None
        self.apb_state = "idle"
        self.gap = 0
        self.live_history = {}

    def submit(self, *transfers):
        self.queue.extend(transfers)
        return transfers

    def random_events(self):
        """Event inputs of one cycle as DUT words and model counts."""
        nports = self.nports
        rate = self.event_rate
        rx = slot = track = freed = dropped = change = degraded = 0
        port_events = [[0] * len(PORT_COUNTERS) for _ in range(nports)]
        protocol_any = False
        for port in range(nports):
            forced = self.forced_events.get(port, {}) if self.forcing_now() else {}
            rx_bits = [int(forced.get(name, self.random.random() < rate)) for name in RX_EVENT_COUNTERS]
            slot_bits = [int(self.random.random() < rate) for _ in SLOT_EVENT_COUNTERS]
            track_bits = [int(self.random.random() < rate) for _ in TRACK_EVENT_COUNTERS]
            if "PROTOCOL_ERRORS" in forced:
                track_bits[1] = track_bits[2] = int(forced["PROTOCOL_ERRORS"])
            freed_bit = int(forced.get("PROTOCOL_ERRORS", self.random.random() < rate))
            dropped_bit = int(self.random.random() < rate)
            change_bit = int(self.random.random() < rate / 4)
            degraded_bit = int(self.random.random() < rate / 8)
            rx |= sum(bit << (RX_EVENTS_W - 1 - i) for i, bit in enumerate(rx_bits)) << (RX_EVENTS_W * port)
            slot |= sum(bit << (SLOT_EVENTS_W - 1 - i) for i, bit in enumerate(slot_bits)) << (SLOT_EVENTS_W * port)
            track |= sum(bit << (TRACK_EVENTS_W - 1 - i) for i, bit in enumerate(track_bits)) << (TRACK_EVENTS_W * port)
            freed |= freed_bit << port
            dropped |= dropped_bit << port
            change |= change_bit << port
            degraded |= degraded_bit << port
            counts = port_events[port]
            for name, bit in zip(RX_EVENT_COUNTERS, rx_bits):
                counts[PORT_COUNTERS.index(name)] += bit
            for name, bit in zip(SLOT_EVENT_COUNTERS, slot_bits):
                counts[PORT_COUNTERS.index(name)] += bit
            for name, bit in zip(TRACK_EVENT_COUNTERS, track_bits):
                counts[PORT_COUNTERS.index(name)] += bit
            counts[PORT_COUNTERS.index("PROTOCOL_ERRORS")] += freed_bit
            counts[PORT_COUNTERS.index("DROPPED_EDGES")] += dropped_bit
            protocol_any |= track_bits[1] or track_bits[2] or freed_bit
        forced_global = self.forced_global if self.forcing_now() else {}
        global_events = [int(forced_global.get(name, self.random.random() < rate)) for name in GLOBAL_COUNTERS]
        words = dict(rx_csr_events=rx, slot_csr_events=slot, track_csr_events=track, credit_csr_freed_refused=freed,
                     commit_csr_dropped_edge=dropped, commit_csr_matching=global_events[0],
                     commit_csr_converged=global_events[1], auction_csr_price_saturated=global_events[2],
                     fence_csr_state_change=change, fence_csr_degraded=degraded)
        inputs = Inputs(phase=self.cycle % 4, none_in_flight=self.none_in_flight, fence_state=list(self.fence_state),
                        port_events=port_events, global_events=global_events, state_change=change,
                        degraded=degraded, protocol_any=protocol_any)
        return words, inputs

    def forcing_now(self):
        """Forced events apply in every cycle, or with forced_on_access only in a first access cycle."""
        if not self.forced_on_access:
            return True
        return self.apb_state == "access" and self.current is not None and self.current.access_cycle is None

    def apb_drive(self):
        """APB signals of this cycle; a transfer is a setup cycle then access cycles until PREADY."""
        if self.apb_state == "access" and self.current.done:
            self.apb_state = "idle"
            self.gap = self.current.gap
            self.current = None
        if self.apb_state == "idle" and self.queue and self.gap == 0:
            self.current = self.queue.pop(0)
            self.apb_state = "setup"
        elif self.apb_state == "setup":
            self.apb_state = "access"
        elif self.apb_state == "idle" and self.gap > 0:
            self.gap -= 1
        if self.current is None:
            return Apb()
        transfer = self.current
        return Apb(psel=1, penable=int(self.apb_state == "access"), pwrite=int(transfer.write), paddr=transfer.addr,
                   pwdata=transfer.data, pstrb=transfer.strobe)

    async def cycles(self, count):
        """Run `count` cycles, checking every output against the model."""
        for _ in range(count):
            await self.one_cycle()

    async def until_idle(self, extra=0):
        while self.queue or self.current is not None:
            await self.one_cycle()
        await self.cycles(extra)

    async def one_cycle(self):
        dut = self.dut
        apb = self.apb_drive()
        words, inputs = self.random_events()
        expected = self.model.expect()

        dut.apb_psel.value = apb.psel
        dut.apb_penable.value = apb.penable
        dut.apb_pwrite.value = apb.pwrite
        dut.apb_paddr.value = apb.paddr
        dut.apb_pwdata.value = apb.pwdata
        dut.apb_pstrb.value = apb.pstrb
        dut.apb_pprot.value = self.random.randrange(8)
        dut.slot_phase.value = inputs.phase
        dut.slot_none_in_flight.value = int(inputs.none_in_flight)
        dut.fence_state.value = sum(state << (2 * port) for port, state in enumerate(inputs.fence_state))
        for name, value in words.items():
            getattr(dut, name).value = value
        if self.deposits:
            self.deposit_counters(self.deposits)
            self.deposits = []

        await FallingEdge(dut.clk)
        self.check(expected)
        if self.current is not None and expected["pready"] and self.apb_state == "access" and \
                self.current.access_cycle is not None:
            self.current.done = True
            self.current.rdata = expected["prdata"]
            self.current.error = expected["pslverr"]
        if self.current is not None and self.apb_state == "access" and self.current.access_cycle is None:
            self.current.access_cycle = self.cycle
        result = self.model.step(apb, inputs)
        if result["copy"]:
            self.copy_cycles.append(self.cycle + 1)
        if result["stage"]:
            self.stage_cycles.append(self.cycle + 1)
        if expected["apply"]:
            self.strobe_cycles.append(self.cycle)
        if expected["latency_apply"]:
            self.apply_pulses.append(self.cycle)
        await RisingEdge(dut.clk)
        self.cycle += 1

    def deposit_counters(self, deposits):
        """Load counter flops of one port through the hierarchy, to reach saturation in a few cycles."""
        handle = self.dut.u_counters.port_counter_q
        word = int(handle.value)
        for port, index, value in deposits:
            offset = 32 * (port * len(PORT_COUNTERS) + index)
            word = (word & ~(COUNTER_MAX << offset)) | (value << offset)
            self.model.port_counters[port][index] = value
        handle.value = word

    def deposit_global_counter(self, index, value):
        """Load one global counter flop through the hierarchy."""
        handle = self.dut.u_counters.global_counter_q
        offset = 32 * index
        handle.value = (int(handle.value) & ~(COUNTER_MAX << offset)) | (value << offset)
        self.model.global_counters[index] = value

    def check(self, expected):
        dut = self.dut
        where = f"cycle {self.cycle} (phase {self.cycle % 4})"
        pready = int(dut.apb_pready.value)
        assert pready == int(expected["pready"]), f"{where}: PREADY {pready}, expected {int(expected['pready'])}"
        pslverr = int(dut.apb_pslverr.value)
        if pready:
            addr = f"address 0x{self.current.addr:04X}" if self.current else "no transfer"
            assert pslverr == int(expected["pslverr"]), f"{where}: PSLVERR {pslverr} at {addr}"
            prdata = int(dut.apb_prdata.value)
            assert prdata == expected["prdata"], (
                f"{where}: PRDATA 0x{prdata:08X} at {addr}, expected 0x{expected['prdata']:08X}")
        else:
            assert pslverr == 0, f"{where}: PSLVERR without PREADY"

        cfg = cfg_fields(int(dut.cfg.value))
        self.seen = dict(cfg=cfg, irq=int(dut.irq.value))
        want = live_fields(expected["live"])
        assert cfg == want, f"{where}: live cfg {cfg}, expected {want}"
        admin = int(dut.cfg_admin_enable.value)
        assert admin == expected["admin"], f"{where}: admin enable 0x{admin:X}, expected 0x{expected['admin']:X}"
        credit = int(dut.cfg_credit_limit.value)
        for port in range(self.nports):
            got = (credit >> (CREDIT_W * NCLASSES * port)) & 0xFFFFFFFF
            assert got == expected["credit"][port], (
                f"{where}: credit limit of port {port} 0x{got:08X}, expected 0x{expected['credit'][port]:08X}")
        staged = cfg_fields(int(dut.cfg_staged.value))
        want = live_fields(expected["staged"])
        assert staged == want, f"{where}: staged cfg {staged}, expected {want}"
        strobe = int(dut.cfg_apply.value)
        assert strobe == int(expected["apply"]), f"{where}: cfg_apply {strobe}, expected {int(expected['apply'])}"
        live = (tuple(sorted(cfg.items())), admin, credit)
        if self.cycle - 1 in self.live_history and self.live_history[self.cycle - 1] != live:
            self.live_change_cycles.append(self.cycle)
        self.live_history[self.cycle] = live
        pulse = int(dut.cfg_latency_apply.value)
        assert pulse == int(expected["latency_apply"]), f"{where}: cfg_latency_apply {pulse}"
        irq = int(dut.irq.value)
        assert irq == int(expected["irq"]), f"{where}: irq {irq}, expected {int(expected['irq'])}"

    async def read(self, addr):
        (transfer,) = self.submit(Transfer(False, addr))
        await self.until_idle()
        return transfer

    async def write(self, addr, data, strobe=0xF):
        (transfer,) = self.submit(Transfer(True, addr, data, strobe))
        await self.until_idle()
        return transfer


def every_register(nports):
    names = ["ID", "VERSION", "APPLY"] + list(SHADOW_REGS) + ["ADMIN_ENABLE", "IRQ_STATUS", "IRQ_ENABLE"] + \
        list(GLOBAL_COUNTERS) + ["PORT_STATE_0", "PORT_STATE_1"]
    addrs = [(name, None, global_addr(name)) for name in names]
    for port in range(nports):
        addrs += [(name, port, port_addr(name, port)) for name in ("CREDIT_LIMIT",) + PORT_COUNTERS]
    return addrs


def reset_value(name, nports):
    """Reset values from the register description."""
    if name == "ID":
        return (0x434858 << 8) | nports
    if name == "VERSION":
        return VERSION_WORD
    if name in SHADOW_RESET:
        return SHADOW_RESET[name]
    if name == "CREDIT_LIMIT":
        return CREDIT_LIMIT_RESET
    return 0


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its documented reset value; the first transfer starts in cycle 0 after reset."""
    bench = Bench(dut, seed=21)
    registers = every_register(bench.nports)
    await bench.start(8 * len(registers) + 32, first_transfers=[Transfer(False, global_addr("ID"))])
    first = bench.queue[0]
    await bench.until_idle()
    assert first.access_cycle == 1 and first.rdata == reset_value("ID", bench.nports) and not first.error, (
        f"first read: access cycle {first.access_cycle}, data 0x{first.rdata:08X}, error {first.error}")
    for name, port, addr in registers:
        transfer = await bench.read(addr)
        want = reset_value(name, bench.nports)
        assert not transfer.error, f"{name} port {port}: PSLVERR on read"
        assert transfer.rdata == want, f"{name} port {port}: 0x{transfer.rdata:08X}, expected 0x{want:08X}"
    assert live_fields(bench.model.live) == live_fields(SHADOW_RESET)


@cocotb.test()
async def test_version(dut):
    """VERSION reads release 1.0 through the header's field masks, and a write to it is refused."""
    bench = Bench(dut, seed=28)
    await bench.start(200)
    header = RegisterMap().values
    transfer = await bench.read(global_addr("VERSION"))
    assert not transfer.error, "read of VERSION ended with PSLVERR"
    major = (transfer.rdata & header["VERSION_MAJOR_MASK"]) >> header["VERSION_MAJOR_SHIFT"]
    minor = (transfer.rdata & header["VERSION_MINOR_MASK"]) >> header["VERSION_MINOR_SHIFT"]
    assert (major, minor) == (1, 0), f"VERSION 0x{transfer.rdata:08X} reads {major}.{minor}, expected 1.0"
    assert (header["VERSION_MAJOR"], header["VERSION_MINOR"]) == (1, 0), "header names a release other than 1.0"
    assert transfer.rdata == VERSION_WORD, f"VERSION 0x{transfer.rdata:08X}, expected 0x{VERSION_WORD:08X}"
    refused = await bench.write(global_addr("VERSION"), 0xFFFFFFFF)
    assert refused.error, "write to VERSION without PSLVERR"
    again = await bench.read(global_addr("VERSION"))
    assert again.rdata == VERSION_WORD, f"VERSION 0x{again.rdata:08X} after a refused write"
    dut._log.info(f"test_version: VERSION reads {major}.{minor}")


@cocotb.test()
async def test_id(dut):
    """ID reads "CHX" and the build's port count through the header's field masks, and a write to it is refused."""
    bench = Bench(dut, seed=29)
    await bench.start(400)
    header = RegisterMap().values
    transfer = await bench.read(global_addr("ID"))
    assert not transfer.error, "read of ID ended with PSLVERR"
    magic = (transfer.rdata & header["ID_MAGIC_MASK"]) >> header["ID_MAGIC_SHIFT"]
    nports = (transfer.rdata & header["ID_NPORTS_MASK"]) >> header["ID_NPORTS_SHIFT"]
    assert magic == header["ID_MAGIC"] == 0x434858, f"ID 0x{transfer.rdata:08X} carries magic 0x{magic:06X}"
    assert bytes.fromhex(f"{magic:06X}") == b"CHX", f"magic 0x{magic:06X} is not CHX in ASCII"
    assert nports == bench.nports, f"ID 0x{transfer.rdata:08X} names {nports} ports, build has {bench.nports}"
    refused = await bench.write(global_addr("ID"), 0, strobe=0xF)
    assert refused.error, "write to ID without PSLVERR"
    again = await bench.read(global_addr("ID"))
    assert again.rdata == transfer.rdata and not again.error, f"ID 0x{again.rdata:08X} after a refused write"
    dut._log.info(f"test_id: ID reads magic {bytes.fromhex(f'{magic:06X}').decode()}, {nports} ports")


@cocotb.test()
async def test_write_strobes(dut):
    """Random writes with random strobes to every writable register read back as merged byte lanes."""
    bench = Bench(dut, seed=22)
    await bench.start(4000)
    writable = [(name, None, global_addr(name), SHADOW_MASKS[name]) for name in SHADOW_REGS]
    writable += [("ADMIN_ENABLE", None, global_addr("ADMIN_ENABLE"), (1 << bench.nports) - 1),
                 ("IRQ_ENABLE", None, global_addr("IRQ_ENABLE"), 0xF)]
    writable += [("CREDIT_LIMIT", port, port_addr("CREDIT_LIMIT", port), 0xFFFFFFFF) for port in range(bench.nports)]
    shadow = {addr: reset_value(name, bench.nports) for name, _, addr, _ in writable}
    shadow[global_addr("ADMIN_ENABLE")] = 0
    shadow[global_addr("IRQ_ENABLE")] = 0
    for _ in range(300):
        name, port, addr, mask = bench.random.choice(writable)
        data = bench.random.getrandbits(32)
        strobe = bench.random.randrange(16)
        lanes = sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)
        shadow[addr] = ((shadow[addr] & ~lanes) | (data & lanes)) & mask
        transfer = await bench.write(addr | bench.random.randrange(4), data, strobe)
        assert not transfer.error, f"{name} port {port}: PSLVERR on write"
        transfer = await bench.read(addr)
        assert transfer.rdata == shadow[addr], (
            f"{name} port {port}: wrote 0x{data:08X} strobe {strobe:04b}, read 0x{transfer.rdata:08X}, "
            f"expected 0x{shadow[addr]:08X}")


@cocotb.test()
async def test_apply_at_second_boundary(dut):
    """An APPLY whose first access cycle is in slot s, in any phase, stages the shadows at the end of cycle
    4s + 3 and strobes cfg_apply in cycle 4s + 7. The live configuration holds the old values in cycle 4s + 7
    and the new ones from cycle 4s + 8."""
    bench = Bench(dut, seed=23)
    await bench.start(1600)
    for access_phase in range(4):
        for _ in range(4):
            await bench.write(global_addr("EPSILON"), bench.random.getrandbits(32))
            await bench.write(port_addr("CREDIT_LIMIT", bench.nports - 1), bench.random.getrandbits(32))
            await bench.write(global_addr("ADMIN_ENABLE"), bench.random.getrandbits(32) | 1)
            # Align the APPLY access cycle to the phase under test
            while (bench.cycle + 1) % 4 != access_phase:
                await bench.cycles(1)
            marks = (len(bench.stage_cycles), len(bench.strobe_cycles), len(bench.live_change_cycles))
            before = bench.live_history[bench.cycle - 1]
            transfer = await bench.write(global_addr("APPLY"), 1)
            await bench.cycles(8)
            assert not transfer.error, f"APPLY in phase {access_phase}: PSLVERR"
            assert transfer.access_cycle % 4 == access_phase
            slot = transfer.access_cycle // 4
            where = f"APPLY accessed in cycle {transfer.access_cycle} (slot {slot})"
            assert bench.stage_cycles[marks[0]:] == [4 * slot + 4], (
                f"{where}: staged set changed in cycles {bench.stage_cycles[marks[0]:]}, expected {4 * slot + 4}")
            assert bench.strobe_cycles[marks[1]:] == [4 * slot + 7], (
                f"{where}: cfg_apply in cycles {bench.strobe_cycles[marks[1]:]}, expected {4 * slot + 7}")
            assert bench.live_change_cycles[marks[2]:] == [4 * slot + 8], (
                f"{where}: live configuration changed in cycles {bench.live_change_cycles[marks[2]:]}, "
                f"expected {4 * slot + 8}")
            assert bench.live_history[4 * slot + 7] == before, f"{where}: cycle {4 * slot + 7} lost the old values"
            dut._log.info("apply: access cycle %d phase %d, live from cycle %d", transfer.access_cycle,
                          access_phase, 4 * slot + 8)
    # A write without bit 0, or without byte lane 0, copies nothing
    copies = len(bench.copy_cycles)
    await bench.write(global_addr("APPLY"), 0xFFFFFFFE)
    await bench.write(global_addr("APPLY"), 1, strobe=0xE)
    await bench.cycles(12)
    assert bench.copy_cycles[copies:] == [], f"APPLY without go bit copied in cycles {bench.copy_cycles[copies:]}"


@cocotb.test()
async def test_apply_in_consecutive_slots(dut):
    """Two APPLYs in consecutive slots s and s + 1: the second stages while the first waits, the first set
    is live in cycles 4s + 8 to 4s + 11 and the second from 4s + 12. A latency change in each pulses
    cfg_latency_apply in 4s + 8 and 4s + 12, and a later APPLY is checked against the staged latency."""
    bench = Bench(dut, seed=30)
    await bench.start(2000)
    apply = global_addr("APPLY")
    epsilon = global_addr("EPSILON")
    latency = global_addr("LOOP_LATENCY")
    # (phase of the first access, epsilon words, latencies); one shadow write fits between the two APPLYs
    cases = []
    for first_phase in (0, 1):
        cases.append((first_phase, [bench.random.getrandbits(32) & SHADOW_MASKS["EPSILON"] for _ in range(2)], (8, 8)))
    cases += [(0, [0x10080] * 2, (5, 40)), (1, [0x10080] * 2, (64, 2))]
    await bench.cycles(1)
    for first_phase, words, latencies in cases:
        live_latency = bench.seen["cfg"]["loop_latency"]
        await bench.write(epsilon, words[0])
        await bench.write(latency, latencies[0])
        while (bench.cycle + 1) % 4 != first_phase:
            await bench.cycles(1)
        marks = (len(bench.live_change_cycles), len(bench.apply_pulses))
        between = Transfer(True, epsilon, words[1]) if words[0] != words[1] else Transfer(True, latency, latencies[1])
        first, _, second = bench.submit(Transfer(True, apply, 1), between, Transfer(True, apply, 1))
        await bench.until_idle(16)
        slot = first.access_cycle // 4
        where = f"APPLYs accessed in cycles {first.access_cycle} and {second.access_cycle}"
        assert not first.error and not second.error, f"{where}: refused"
        assert second.access_cycle // 4 == slot + 1, f"{where}: not in consecutive slots"
        assert bench.live_change_cycles[marks[0]:] == [4 * slot + 8, 4 * slot + 12], (
            f"{where}: live configuration changed in cycles {bench.live_change_cycles[marks[0]:]}, "
            f"expected {4 * slot + 8} and {4 * slot + 12}")
        for cycle, index in ((4 * slot + 7, None), (4 * slot + 8, 0), (4 * slot + 11, 0), (4 * slot + 12, 1)):
            fields = dict(bench.live_history[cycle][0])
            got = {name: fields[name] for name in ("eps_constant_mode", "eps_shift", "eps_const", "loop_latency")}
            if index is None:
                assert got["loop_latency"] == live_latency, f"{where}: cycle {cycle} live {got} before the first apply"
                continue
            want = live_fields({**SHADOW_RESET, "EPSILON": words[index], "LOOP_LATENCY": latencies[index]})
            assert got == {name: want[name] for name in got}, f"{where}: cycle {cycle} live {got}, expected {want}"
        want_pulses = [4 * slot + 8] if latencies[0] != live_latency else []
        want_pulses += [4 * slot + 12] if latencies[1] != latencies[0] else []
        assert bench.apply_pulses[marks[1]:] == want_pulses, (
            f"{where}: latency apply in cycles {bench.apply_pulses[marks[1]:]}, expected {want_pulses}")
        dut._log.info("consecutive applies: slots %d and %d, live from cycles %d and %d, latency pulses %s",
                      slot, slot + 1, 4 * slot + 8, 4 * slot + 12, want_pulses)

    # A latency change is checked against the last accepted APPLY, staged or not. The second APPLY below
    # falls in phase 3 of the first one's slot, before the staging boundary.
    await bench.write(latency, 9)
    while (bench.cycle + 1) % 4 != 0:
        await bench.cycles(1)
    staged_change, same_as_accepted = bench.submit(Transfer(True, apply, 1), Transfer(True, apply, 1))
    while staged_change.access_cycle is None or bench.cycle <= staged_change.access_cycle:
        await bench.cycles(1)
    bench.fence_state[0] = FENCE_UP
    await bench.until_idle()
    after_staging = await bench.write(apply, 1)
    await bench.write(latency, 2)
    back_to_live = await bench.write(apply, 1)
    await bench.cycles(12)
    assert staged_change.access_cycle % 4 == 0 and same_as_accepted.access_cycle == staged_change.access_cycle + 3
    assert not staged_change.error, "latency change refused with every port down"
    assert not same_as_accepted.error, "APPLY of the pending latency refused with a port up"
    assert not after_staging.error, "APPLY of the staged latency refused with a port up"
    assert back_to_live.error, "APPLY that changes the accepted latency accepted with a port up"
    assert bench.seen["cfg"]["loop_latency"] == 9
    bench.fence_state[0] = FENCE_DOWN


@cocotb.test()
async def test_refused_apply(dut):
    """A latency outside 2..64, or a latency change with a port up or a grant in flight, is refused."""
    bench = Bench(dut, seed=24)
    await bench.start(1500)
    apply = global_addr("APPLY")
    latency = global_addr("LOOP_LATENCY")

    for bad in (0, 1, 65, 127):
        await bench.write(latency, bad)
        copies = len(bench.copy_cycles)
        transfer = await bench.write(apply, 1)
        await bench.cycles(8)
        assert transfer.error, f"L={bad}: apply accepted"
        assert bench.copy_cycles[copies:] == [], f"L={bad}: refused apply still copied"
        assert bench.seen["cfg"]["loop_latency"] == 8

    await bench.write(latency, 64)
    for state in (FENCE_RESYNC, FENCE_UP, FENCE_DEGRADED):
        bench.fence_state[bench.nports - 1] = state
        transfer = await bench.write(apply, 1)
        assert transfer.error, f"latency change accepted with port {bench.nports - 1} in state {state}"
    bench.fence_state = [FENCE_DOWN] * bench.nports
    bench.none_in_flight = False
    transfer = await bench.write(apply, 1)
    assert transfer.error, "latency change accepted with a grant in flight"

    # Other fields apply with ports up, the latency unchanged
    bench.none_in_flight = True
    bench.fence_state = [FENCE_UP] * bench.nports
    await bench.write(latency, 8)
    await bench.write(global_addr("VOQ_LIMIT"), 100)
    transfer = await bench.write(apply, 1)
    await bench.cycles(8)
    assert not transfer.error and bench.seen["cfg"]["voq_limit"] == 100
    assert bench.apply_pulses == [], f"latency apply pulsed in cycles {bench.apply_pulses} without a latency change"

    # A latency change with every port down and nothing in flight pulses cfg_latency_apply once
    bench.fence_state = [FENCE_DOWN] * bench.nports
    for new_latency in (64, 2, 33):
        await bench.write(latency, new_latency)
        transfer = await bench.write(apply, 1)
        await bench.cycles(8)
        assert not transfer.error, f"L={new_latency}: apply refused with every port down"
        assert bench.seen["cfg"]["loop_latency"] == new_latency
        assert bench.apply_pulses and bench.apply_pulses[-1] == bench.copy_cycles[-1], (
            f"L={new_latency}: latency apply pulses {bench.apply_pulses}, copies {bench.copy_cycles}")
    assert len(bench.apply_pulses) == 3, f"latency apply pulsed {len(bench.apply_pulses)} times, expected 3"


@cocotb.test()
async def test_latency_change_after_ports_down(dut):
    """A latency change is refused until every port has read DOWN in its first access cycle and the three
    cycles before it. The ports leave UP at phase 1, as the fence shows it, and the APPLY's first access
    comes 0 to 5 cycles later. Then, with every port DOWN for long, one port in RESYNC for a single cycle
    0 to 4 cycles before the access restarts the wait."""
    bench = Bench(dut, seed=30)
    await bench.start(2500)
    apply = global_addr("APPLY")
    latency = global_addr("LOOP_LATENCY")
    settle = 3
    live_latency = 8
    accepted = 0

    async def align(phase):
        while bench.cycle % 4 != phase:
            await bench.cycles(1)

    async def apply_after_down(lead):
        """APPLY whose first access cycle is `lead` cycles after the first cycle with every port DOWN."""
        if lead == 0:
            await align(0)
            (transfer,) = bench.submit(Transfer(True, apply, 1))
            await bench.cycles(1)
            bench.fence_state = [FENCE_DOWN] * bench.nports
        else:
            await align(1)
            bench.fence_state = [FENCE_DOWN] * bench.nports
            await bench.cycles(lead - 1)
            (transfer,) = bench.submit(Transfer(True, apply, 1))
        await bench.until_idle()
        return transfer

    async def apply_after_blip(distance, port):
        """APPLY whose first access cycle is `distance` cycles after the one cycle `port` shows RESYNC."""
        if distance == 0:
            (transfer,) = bench.submit(Transfer(True, apply, 1))
            await bench.cycles(1)
        elif distance == 1:
            (transfer,) = bench.submit(Transfer(True, apply, 1))
        bench.fence_state[port] = FENCE_RESYNC
        await bench.cycles(1)
        bench.fence_state[port] = FENCE_DOWN
        if distance >= 2:
            await bench.cycles(distance - 2)
            (transfer,) = bench.submit(Transfer(True, apply, 1))
        await bench.until_idle()
        return transfer

    async def check(transfer, refused, what):
        nonlocal live_latency, accepted
        await bench.cycles(12)
        assert transfer.error == refused, (
            f"latency change {live_latency} -> {new_latency} {what}: "
            f"{'refused' if transfer.error else 'accepted'}, expected {'refused' if refused else 'accepted'}")
        if not refused:
            live_latency = new_latency
            accepted += 1
        assert bench.seen["cfg"]["loop_latency"] == live_latency
        dut._log.info("latency change %s: %s", what, "refused" if transfer.error else "accepted")

    for lead in range(settle + 3):
        bench.fence_state = [FENCE_UP] * bench.nports
        new_latency = 12 if live_latency == 8 else 8
        await bench.write(latency, new_latency)
        transfer = await apply_after_down(lead)
        await check(transfer, lead < settle, f"{lead} cycles after every port read DOWN")

    blip_port = bench.nports - 1
    for distance in range(settle + 2):
        bench.fence_state = [FENCE_DOWN] * bench.nports
        new_latency = 12 if live_latency == 8 else 8
        await bench.write(latency, new_latency)
        await bench.cycles(8)
        transfer = await apply_after_blip(distance, blip_port)
        await check(transfer, distance <= settle, f"{distance} cycles after port {blip_port} was in RESYNC")

    assert accepted == 4 and bench.apply_pulses[-accepted:] == bench.copy_cycles[-accepted:], (
        f"{accepted} latency changes accepted, pulses {bench.apply_pulses}, copies {bench.copy_cycles}")


@cocotb.test()
async def test_counters(dut):
    """Counters count every event, saturate at 2^32-1 with IRQ_STATUS bit 3, and any write clears them."""
    bench = Bench(dut, seed=25)
    await bench.start(6000)
    bench.event_rate = 0.3
    await bench.cycles(200)
    for port in range(bench.nports):
        for name in PORT_COUNTERS:
            want = bench.model.port_counters[port][PORT_COUNTERS.index(name)]
            transfer = await bench.read(port_addr(name, port))
            assert not transfer.error and transfer.rdata >= want > 0, (
                f"{name} port {port}: read {transfer.rdata}, at least {want} expected")
    # Clear with any data and strobes while events keep arriving
    for port in range(bench.nports):
        for name in PORT_COUNTERS:
            transfer = await bench.write(port_addr(name, port), bench.random.getrandbits(32), bench.random.randrange(16))
            assert not transfer.error
    for name in GLOBAL_COUNTERS:
        await bench.write(global_addr(name), 0, 0)

    # Saturation: load counters two events short of the maximum
    bench.event_rate = 0.0
    await bench.write(global_addr("IRQ_STATUS"), 0xF)
    target = min(bench.nports - 1, 5)
    for index in range(len(PORT_COUNTERS)):
        bench.deposits.append((target, index, COUNTER_MAX - 2))
    await bench.cycles(2)
    assert bench.model.irq_status & IRQ_COUNTER_SATURATION == 0
    bench.forced_events = {target: {"CELLS_RX": 1, "PROTOCOL_ERRORS": 1}}
    await bench.cycles(1)
    bench.forced_events = {}
    await bench.cycles(1)
    protocol = await bench.read(port_addr("PROTOCOL_ERRORS", target))
    assert protocol.rdata == COUNTER_MAX, f"PROTOCOL_ERRORS port {target} 0x{protocol.rdata:08X} after 3 events"
    status = await bench.read(global_addr("IRQ_STATUS"))
    assert status.rdata & IRQ_COUNTER_SATURATION, f"IRQ_STATUS 0x{status.rdata:X} without counter saturation"
    bench.forced_events = {target: {"CELLS_RX": 1}}
    await bench.cycles(3)
    bench.forced_events = {}
    cells = await bench.read(port_addr("CELLS_RX", target))
    assert cells.rdata == COUNTER_MAX, f"CELLS_RX port {target} 0x{cells.rdata:08X}, expected saturated"
    await bench.write(port_addr("CELLS_RX", target), 0)
    cells = await bench.read(port_addr("CELLS_RX", target))
    assert cells.rdata == 0, f"CELLS_RX port {target} 0x{cells.rdata:08X} after clear"

    # A clear in the same cycle as an event keeps that event
    bench.forced_events = {target: {"CELLS_RX": 1}}
    bench.forced_on_access = True
    await bench.write(port_addr("CELLS_RX", target), 0)
    bench.forced_events = {}
    bench.forced_on_access = False
    cells = await bench.read(port_addr("CELLS_RX", target))
    assert cells.rdata == 1, f"CELLS_RX port {target} {cells.rdata} after a clear with a same-cycle event"


@cocotb.test()
async def test_saturation_cycle(dut):
    """IRQ_STATUS bit 3 sets one cycle after the cycle a counter reaches 2^32-1, for one to three events, from
    below, from the maximum and with a same-cycle clear; irq is enabled so every cycle compares it with the model."""
    bench = Bench(dut, seed=29)
    await bench.start(1500)
    target = min(bench.nports - 1, 3)
    protocol_index = PORT_COUNTERS.index("PROTOCOL_ERRORS")
    await bench.write(global_addr("IRQ_ENABLE"), IRQ_COUNTER_SATURATION)
    # (counter, events in one cycle, start value); PROTOCOL_ERRORS takes three events in one cycle
    cases = [("PROTOCOL_ERRORS", 3, start) for start in
             (COUNTER_MAX - 4, COUNTER_MAX - 3, COUNTER_MAX - 2, COUNTER_MAX - 1, COUNTER_MAX, 0x7FFFFFFE)]
    cases += [("CELLS_RX", 1, start) for start in (COUNTER_MAX - 2, COUNTER_MAX - 1, COUNTER_MAX, 0xFFFFFFFA)]
    cases += [(name, 1, start) for name in GLOBAL_COUNTERS for start in (COUNTER_MAX - 2, COUNTER_MAX - 1, COUNTER_MAX)]
    for name, events, start in cases:
        await bench.write(global_addr("IRQ_STATUS"), 0xF)
        if name in GLOBAL_COUNTERS:
            bench.deposit_global_counter(GLOBAL_COUNTERS.index(name), start)
        else:
            bench.deposits.append((target, PORT_COUNTERS.index(name), start))
        await bench.cycles(1)
        saturated_before = bench.model.irq_status & IRQ_COUNTER_SATURATION
        assert saturated_before == 0, f"{name} port {target} start 0x{start:08X}: saturation before any event"
        if name in GLOBAL_COUNTERS:
            bench.forced_global = {name: 1}
        else:
            bench.forced_events = {target: {name: 1}}
        await bench.cycles(1)
        bench.forced_events = {}
        bench.forced_global = {}
        assert bench.model.irq_status & IRQ_COUNTER_SATURATION == 0, (
            f"{name} port {target} start 0x{start:08X} + {events}: saturation in the counting cycle, one cycle early")
        await bench.cycles(1)
        want_count = min(COUNTER_MAX, start + events)
        want_status = IRQ_COUNTER_SATURATION if start != COUNTER_MAX and want_count == COUNTER_MAX else 0
        got_status = bench.model.irq_status & IRQ_COUNTER_SATURATION
        assert got_status == want_status, (
            f"{name} port {target} start 0x{start:08X} + {events}: saturation {got_status}, expected {want_status}")
        addr = global_addr(name) if name in GLOBAL_COUNTERS else port_addr(name, target)
        count = await bench.read(addr)
        assert count.rdata == want_count, (
            f"{name} port {target} start 0x{start:08X} + {events}: read 0x{count.rdata:08X}, "
            f"expected 0x{want_count:08X}")
        status = await bench.read(global_addr("IRQ_STATUS"))
        assert status.rdata & IRQ_COUNTER_SATURATION == want_status, (
            f"{name} port {target} start 0x{start:08X} + {events}: IRQ_STATUS 0x{status.rdata:X}")
        dut._log.info("saturation: %s start 0x%08X + %d events -> 0x%08X, status %d", name, start, events,
                      want_count, want_status)

    # A clear with three same-cycle events restarts the count at three, below saturation
    for start in (COUNTER_MAX - 3, COUNTER_MAX):
        await bench.write(global_addr("IRQ_STATUS"), 0xF)
        bench.deposits.append((target, protocol_index, start))
        await bench.cycles(1)
        bench.forced_events = {target: {"PROTOCOL_ERRORS": 1}}
        bench.forced_on_access = True
        await bench.write(port_addr("PROTOCOL_ERRORS", target), 0)
        bench.forced_events = {}
        bench.forced_on_access = False
        count = await bench.read(port_addr("PROTOCOL_ERRORS", target))
        assert count.rdata == 3, f"PROTOCOL_ERRORS port {target} 0x{count.rdata:08X} after a clear with three events"
        status = await bench.read(global_addr("IRQ_STATUS"))
        assert status.rdata & IRQ_COUNTER_SATURATION == 0, (
            f"PROTOCOL_ERRORS port {target} start 0x{start:08X}: saturation set by a clearing write")


@cocotb.test()
async def test_interrupts(dut):
    """Causes set IRQ_STATUS, write-one-to-clear honours strobes, irq follows status and enable."""
    bench = Bench(dut, seed=26)
    await bench.start(3000)
    bench.event_rate = 0.05
    await bench.cycles(300)
    status = await bench.read(global_addr("IRQ_STATUS"))
    want = IRQ_STATE_CHANGE | IRQ_DEGRADED | IRQ_PROTOCOL_ERROR
    assert status.rdata & want == want, f"IRQ_STATUS 0x{status.rdata:X}, causes 0x{want:X} expected"
    assert bench.seen["irq"] == 0, "irq with every enable clear"
    bench.event_rate = 0.0
    await bench.write(global_addr("IRQ_ENABLE"), IRQ_DEGRADED)
    assert bench.seen["irq"] == 1, "irq low with degraded pending and enabled"
    await bench.write(global_addr("IRQ_STATUS"), 0xF, strobe=0xE)
    status = await bench.read(global_addr("IRQ_STATUS"))
    assert status.rdata & want == want, "W1C without byte lane 0 cleared status"
    await bench.write(global_addr("IRQ_STATUS"), IRQ_DEGRADED)
    status = await bench.read(global_addr("IRQ_STATUS"))
    assert status.rdata == IRQ_STATE_CHANGE | IRQ_PROTOCOL_ERROR, f"IRQ_STATUS 0x{status.rdata:X} after clearing bit 1"
    assert bench.seen["irq"] == 0, "irq high after its cause cleared"
    await bench.write(global_addr("IRQ_ENABLE"), 0xF)
    assert bench.seen["irq"] == 1
    await bench.write(global_addr("IRQ_STATUS"), 0xF)
    assert bench.seen["irq"] == 0
    bench.event_rate = 0.05
    await bench.cycles(200)
    for _ in range(40):
        await bench.write(global_addr("IRQ_STATUS"), bench.random.randrange(16), bench.random.randrange(16))


@cocotb.test()
async def test_pslverr(dut):
    """Unmapped addresses and writes to read-only registers end with PSLVERR and change nothing."""
    bench = Bench(dut, seed=27)
    await bench.start(2000)
    unmapped = [0x003C, 0x0048, 0x0080, 0x0FFC, 0x1004, 0x103C, 0x1078, 0x10FC,
                0x1000 + 0x100 * bench.nports, 0x1040 + 0x100 * bench.nports, 0xFFFC, 0x8000]
    for addr in unmapped:
        for write in (False, True):
            transfer = Transfer(write, addr, 0xFFFFFFFF)
            bench.submit(transfer)
            await bench.until_idle()
            assert transfer.error, f"{'write' if write else 'read'} of unmapped 0x{addr:04X} without PSLVERR"
            assert transfer.rdata == 0, f"read data 0x{transfer.rdata:08X} at unmapped 0x{addr:04X}"
    bench.fence_state = [bench.random.randrange(4) for _ in range(bench.nports)]
    for name in READ_ONLY_REGS:
        before = await bench.read(global_addr(name))
        transfer = await bench.write(global_addr(name), 0x12345678)
        assert transfer.error, f"write to read-only {name} without PSLVERR"
        after = await bench.read(global_addr(name))
        assert after.rdata == before.rdata and not after.error, f"{name} changed by a refused write"
    states = await bench.read(global_addr("PORT_STATE_0"))
    want = sum(state << (2 * port) for port, state in enumerate(bench.fence_state[:16]))
    assert states.rdata == want, f"PORT_STATE_0 0x{states.rdata:08X}, expected 0x{want:08X}"


@cocotb.test()
async def test_unmapped_port_offsets(dut):
    """A read of every unmapped offset of every port's page ends with PSLVERR and zero data while every counter
    counts; the checker asserts that the read path's counter index stays within the counter array."""
    bench = Bench(dut, seed=30)
    mapped = set(PORT_REGISTERS.values())
    offsets = [offset for offset in range(0, 0x100, 4) if offset not in mapped]
    await bench.start(6 * len(offsets) * bench.nports + 400)
    bench.event_rate = 0.3
    for port in range(bench.nports):
        for offset in offsets:
            addr = 0x1000 + 0x100 * port + offset
            transfer = await bench.read(addr)
            assert transfer.error, f"read of unmapped port {port} offset 0x{offset:02X} without PSLVERR"
            assert transfer.rdata == 0, f"read data 0x{transfer.rdata:08X} at unmapped 0x{addr:04X}"
    dut._log.info(f"unmapped offsets: {len(offsets)} a port read on {bench.nports} ports")


@cocotb.test()
async def test_random_traffic_and_reset(dut):
    """Random transfers against random events, a reset in mid-traffic and a transfer in cycle 0 after it."""
    bench = Bench(dut, seed=28)
    await bench.start(1400)
    registers = every_register(bench.nports)
    bench.event_rate = 0.1
    for round_index in range(2):
        for _ in range(150):
            name, port, addr = bench.random.choice(registers)
            write = bench.random.random() < 0.4
            if bench.random.random() < 0.1:
                name, port, addr = ("APPLY", None, global_addr("APPLY"))
            bench.submit(Transfer(write, addr, bench.random.getrandbits(32), bench.random.randrange(16),
                                  gap=bench.random.randrange(3)))
        bench.fence_state = [bench.random.choice((FENCE_DOWN, FENCE_UP)) for _ in range(bench.nports)]
        await bench.cycles(bench.random.randrange(400, 600))
        await bench.reset(first_transfers=[Transfer(True, global_addr("IRQ_ENABLE"), 0xF),
                                           Transfer(False, global_addr("IRQ_ENABLE"))])
        await bench.until_idle()
    dut._log.info("random traffic: %d copies, %d latency applies", len(bench.copy_cycles), len(bench.apply_pulses))


def test_csr():
    from tb import runner
    here = Path(__file__).resolve().parent
    for nports in (8, 32):
        runner.run(
            name=f"d3_csr_{nports}p",
            toplevel="chx_csr",
            filelists=["rtl/common/common.f", "rtl/csr/csr.f", "rtl/csr/csr_checkers.f"],
            test_module="test_csr",
            module_dir=here,
            parameters={"NPORTS": nports},
            extra_env={"CHX_NPORTS": str(nports)},
        )
