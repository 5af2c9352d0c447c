"""Top-level environment: clock, reset, one per-cycle coroutine for every port, watchdog, bring-up,
counters and cell accounting.

Sampling and driving: the driver wakes at every falling edge of clk, reads the outputs of the current
cycle, then drives the inputs that the next rising edge samples. Cycle 0 is the first cycle after reset
in which pcs_tx_valid is high; the driver then requires pcs_tx_valid high in every cycle and
pcs_tx_sop high exactly in cycles 4t + 3 (interface specification, Transmit).

Usage::

    env = Env(dut, seed=3)
    await env.start()                       # clock, reset, driver
    await env.bring_up()                    # configure, admin enable, wait for UP
    env.set_load(rates, first_slot, last_slot)
    await env.wait_slot(env.slot + 2000)
    await env.drain()
    await env.check_accounting()

Every failure names the slot, the port and the values seen and expected.
"""

import math
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, Timer

from model.params import COMMIT_CYCLES
from tb import crc
from tb.apb import COUNTER_NAMES, ApbMaster, RegisterMap
from tb.funcov import FunctionalCoverage
from tb.linecard import LineCard
from tb.pcs import (FRAMING_CUT, FRAMING_GAP, FRAMING_SOP, HEADER_BIT, LINK_CUT, LINK_DOWN, LINK_SILENT, PCS_HEADER,
                    PcsPort)

CLOCK_PS = 2084
RESET_CYCLES = 8
UP_TIMEOUT_SLOTS = 200
PORT_FIELD_W = 5
# Cells that entered this recently, or still queued, make a reset one in mid-traffic
RESET_TRAFFIC_SLOTS = 8
FRAME_CYCLES = 16
MATCHING_CYCLES = 16
CONTEXT_START_STEP = 5
TRACE_AFTER_DELIVERY_CYCLES = COMMIT_CYCLES
# A matching latches epsilon in the cycle before its start, from the epsilon fields of the cycle before that
EPSILON_FIELD_LEAD = 2


@dataclass
class TraceRecord:
    """One matching from the trace ports: tx slot of its grants, context, converged, epsilon,
    pre-fill matching {input: output}, its weight, and the final grants {input: (output, class)}."""

    cycle: int
    slot: int
    context: int
    converged: int
    epsilon: int
    match: dict
    match_weight: int
    grants: dict


def matching_start(record):
    """Start cycle of a traced matching, or None if none fits. Its grants are strobed COMMIT_CYCLES after the
    matching is delivered, in the first phase-3 cycle at or after start + 16, and context k starts in frame
    cycle 5k mod 16."""
    delivered = record.cycle - TRACE_AFTER_DELIVERY_CYCLES
    for start in range(delivered - MATCHING_CYCLES - 3, delivered - MATCHING_CYCLES + 1):
        if start % FRAME_CYCLES == CONTEXT_START_STEP * record.context % FRAME_CYCLES:
            return start
    return None


def diagonal_rates(nports, load, low_fraction=0.0):
    """Rates of the diagonal non-uniform pattern: input i sends 2/3 of `load` to output i and 1/3 to
    output i+1 mod nports; `low_fraction` of each goes to class 1. Shape (nports, nports, 2)."""
    rates = np.zeros((nports, nports, 2))
    for port in range(nports):
        for dest, share in ((port, 2.0 / 3.0), ((port + 1) % nports, 1.0 / 3.0)):
            rates[port, dest, 0] += load * share * (1.0 - low_fraction)
            rates[port, dest, 1] += load * share * low_fraction
    return rates


def uniform_rates(nports, load, low_fraction=0.0):
    """Rates of uniform traffic: every input sends load/nports to every output."""
    rates = np.zeros((nports, nports, 2))
    rates[:, :, 0] = load * (1.0 - low_fraction) / nports
    rates[:, :, 1] = load * low_fraction / nports
    return rates


class Env:
    """Environment around chx_top_8p or chx_top_32p.

    Arguments: `dut`, `latency` (L in slots, written at bring-up), `phases` (card word phase per port;
    default port p has phase p mod 4, phase 3 needs L >= 3), `seed` (arrivals of port p use seed*1000+p,
    faults and report drops a separate stream), `progress_slots` (log progress that often).

    Attributes: ``cards[p]`` (LineCard), ``pcs[p]`` (PcsPort), ``apb`` (ApbMaster), ``regs``
    (RegisterMap), ``trace`` (list of TraceRecord), ``grants_by_slot`` ({tx slot: {input: (output,
    class)}} from good downlink headers), ``downlink_destroyed`` ({(source, seq): (output, tx slot)}
    of data cells made unreadable by an injected downlink fault), ``slot_hooks`` (callables called
    with the slot number at phase 0 of every slot), ``cycle`` and ``slot`` (None while in reset)."""

    def __init__(self, dut, latency=8, phases=None, seed=1, progress_slots=2000):
        self.dut = dut
        self.log = dut._log
        self.nports = len(dut.pcs_rx_valid)
        self.latency = latency
        self.seed = seed
        self.progress_slots = progress_slots
        self.regs = RegisterMap()
        self.apb = ApbMaster(dut, self.regs, lambda: self.cycle)
        self.phases = list(phases) if phases is not None else [port % 4 for port in range(self.nports)]
        self.error_rng = np.random.Generator(np.random.PCG64(seed * 7919 + 17))
        self.pcs = [PcsPort(port, self.phases[port], self.error_rng) for port in range(self.nports)]
        self.cards = [
            LineCard(port, self.nports, latency, seed * 1000 + port, self.error_rng, self.fail)
            for port in range(self.nports)
        ]
        self.cycle = None
        self.reset_count = 0
        self.deadline_cycle = None
        self.trace = []
        self.trace_by_slot = {}
        self.grants_by_slot = {}
        self.failures = []
        self.downlink_destroyed = {}
        self.readable_slots = set()
        self.slot_hooks = []
        self.first_valid_edge = None
        self.out_of_reset = Event()
        self.lost_in_reset = []
        self._edges_since_release = None
        self._rx_last = None
        self._rst_n = 0
        self._tx_words = [[None] * crc.CELL_WORDS for _ in range(self.nports)]
        self.coverage = FunctionalCoverage(self.nports)

    # Failures and time

    def fail(self, message):
        """Record and raise a failure; the driver's exception ends the test as failed."""
        self.failures.append(message)
        self.log.error(message)
        raise AssertionError(message)

    @property
    def slot(self):
        """Current slot, or None while the block is in reset."""
        return None if self.cycle is None else self.cycle // 4

    def set_watchdog(self, cycles):
        """Fail the test if it is still running `cycles` cycles after cycle 0 of the latest reset."""
        self.deadline_cycle = cycles

    async def wait_slot(self, slot):
        """Return at the falling edge of cycle 4*slot (phase 0 of `slot`)."""
        while self.cycle is None or self.cycle < 4 * slot:
            remaining = 1 if self.cycle is None else 4 * slot - self.cycle
            await ClockCycles(self.dut.clk, remaining, rising=False)

    async def wait_slots(self, count):
        """Wait `count` slots from now."""
        await self.wait_slot(self.slot + count)

    # Start and reset

    async def start(self, reset_cycles=RESET_CYCLES):
        """Start the clock and the driver, apply reset and return at cycle 0."""
        self.dut.rst_n.value = 0
        self._rst_n = 0
        self._drive_rx_silent()
        # Start the clock low after rst_n has settled, so no clock edge samples the random initial rst_n
        await Timer(CLOCK_PS, unit="ps")
        self._clock = Clock(self.dut.clk, CLOCK_PS, unit="ps")
        self._clock.start(start_high=False)
        self._driver = cocotb.start_soon(self._drive())
        self.coverage.reset("power-on")
        await self.reset(reset_cycles, assert_now=False)

    def stop(self):
        """Stop the driver and the clock, so another Env can take the same DUT."""
        self._driver.cancel()
        self._clock.stop()

    async def reset(self, cycles=RESET_CYCLES, assert_now=True, offset_ps=CLOCK_PS // 4, during_reset=None):
        """Hold rst_n low for `cycles` cycles and return at the falling edge of cycle 0, before the driver
        drives that cycle's inputs, so a caller can start an APB setup phase in cycle 0.

        rst_n falls `offset_ps` after a falling edge (asynchronous assertion) and rises a quarter cycle
        after a falling edge, so neither edge of rst_n meets a clock edge. `during_reset` is awaited while
        rst_n is low. Cells the cards sent that the fabric had no time to forward are listed in
        ``lost_in_reset``; every older one must have been delivered."""
        if assert_now:
            await FallingEdge(self.dut.clk)
            await Timer(offset_ps, unit="ps")
            self.coverage.reset("mid-traffic" if self._traffic_before_reset() else "alone")
            self._check_before_reset()
        self.out_of_reset.clear()
        self.dut.rst_n.value = 0
        self._rst_n = 0
        await FallingEdge(self.dut.clk)
        if during_reset is not None:
            await during_reset
        await ClockCycles(self.dut.clk, cycles, rising=False)
        await Timer(CLOCK_PS // 4, unit="ps")
        self.dut.rst_n.value = 1
        self._rst_n = 1
        self._edges_since_release = 0
        await self.out_of_reset.wait()

    def _traffic_before_reset(self):
        if self.cycle is None:
            return False
        recent = self.slot - RESET_TRAFFIC_SLOTS
        return not self.idle() or any(sent.slot >= recent for sent in self.sent_cells().values())

    def _check_before_reset(self):
        """Every data cell that entered the crossbar three or more slots ago was delivered (its last
        downlink word left two slots after it entered) or lost by an injected fault; younger ones may die
        in the reset."""
        if self.cycle is None:
            return
        received = self.received_cells()
        named, _ = self.corrupt_deliveries()
        injected_lost = self.lost_by_injection()
        for key, sent in self.sent_cells().items():
            if key in received or key in named or key in injected_lost or key in self.downlink_destroyed:
                continue
            if sent.slot < self.slot - 2:
                self.fail(f"slot {self.slot} port {key[0]}: cell seq {key[1]} entered at slot {sent.slot} and was never delivered")
            self.lost_in_reset.append(sent)

    def new_epoch(self):
        """Start accounting afresh after a reset: cells, injections and deliveries so far are set aside
        (duplicates are still detected against them)."""
        for card in self.cards:
            card.new_epoch()
        for pcs in self.pcs:
            pcs.injections = []
            pcs.framed = {}
            pcs.loaded = 0
            pcs.first_load_slot = None
        self.downlink_destroyed = {}
        self.grants_by_slot = {}
        self.readable_slots = set()
        self.trace = []
        self.trace_by_slot = {}

    def _enter_reset(self):
        if self.cycle is not None:
            self.reset_count += 1
            for card in self.cards:
                card.fabric_reset()
            for words in self._tx_words:
                words[:] = [None] * crc.CELL_WORDS
            for pcs in self.pcs:
                pcs.stop()
            self.coverage.fabric_reset()
            self.apb.reset_configuration()
        self.cycle = None

    # Per-cycle driver

    def _drive_rx_silent(self):
        dut = self.dut
        dut.pcs_rx_valid.value = 0
        dut.pcs_rx_sop.value = 0
        dut.pcs_rx_error.value = 0
        dut.pcs_rx_link_up.value = 0
        dut.pcs_rx_data.value = 0
        self._rx_last = None

    async def _drive(self):
        dut = self.dut
        all_ports = (1 << self.nports) - 1
        while True:
            await FallingEdge(dut.clk)
            tx_valid = int(dut.pcs_tx_valid.value)
            if not self._rst_n:
                if tx_valid:
                    self.fail(f"reset: pcs_tx_valid {tx_valid:#x} while rst_n is low, expected 0")
                self._check_tx_data_zero("while rst_n is low")
                self._enter_reset()
                self._drive_rx(None)
                continue
            if self.cycle is None:
                self._edges_since_release += 1
                if tx_valid == 0:
                    self._check_tx_data_zero(f"{self._edges_since_release} rising edges after rst_n rose")
                    self._drive_rx(None)
                    continue
                if tx_valid != all_ports:
                    self.fail(f"leaving reset: pcs_tx_valid {tx_valid:#x}, expected all ports at once")
                self.first_valid_edge = self._edges_since_release
                self.cycle = 0
                self.log.info(f"cycle 0: pcs_tx_valid rose {self.first_valid_edge} rising edges after rst_n rose")
                self.out_of_reset.set()
                await Timer(1, unit="ps")
                # A caller woken at cycle 0 has started its APB setup phase by now
                if int(dut.apb_psel.value):
                    self.coverage.reset("access in cycle 0")
            else:
                self.cycle += 1
            cycle = self.cycle
            if tx_valid != all_ports:
                self.fail(f"cycle {cycle} slot {cycle // 4}: pcs_tx_valid {tx_valid:#x}, expected {all_ports:#x}")
            if self.deadline_cycle is not None and cycle >= self.deadline_cycle:
                self.fail(f"watchdog: test still running at cycle {cycle} (slot {cycle // 4})")
            self._monitor_tx(cycle, all_ports)
            if int(dut.trace_valid.value):
                self._monitor_trace(cycle)
            if cycle % 4 == 0:
                slot = cycle // 4
                for hook in list(self.slot_hooks):
                    hook(slot)
                if self.progress_slots and slot % self.progress_slots == 0 and slot:
                    self._progress(slot)
            self._drive_rx(cycle)

    def _progress(self, slot):
        sent = sum(card.stats.sent_data for card in self.cards)
        received = sum(card.stats.received_data for card in self.cards)
        occupancy = sum(card.occupancy_total() for card in self.cards)
        self.log.info(f"slot {slot}: sent {sent} delivered {received} occupancy {occupancy}")

    def _check_tx_data_zero(self, where):
        """pcs_tx_data is zero in reset and in cycles 0 to 2, so no word of a cell that the reset cut is sent."""
        data = int(self.dut.pcs_tx_data.value)
        if data:
            ports = [port for port in range(self.nports) if (data >> (8 * crc.WORD_BYTES * port)) & ((1 << 8 * crc.WORD_BYTES) - 1)]
            self.fail(f"{where}: pcs_tx_data nonzero on ports {ports}, expected zero")

    def _monitor_tx(self, cycle, all_ports):
        dut = self.dut
        tx_sop = int(dut.pcs_tx_sop.value)
        word_index = (cycle - crc.CELL_WORDS + 1) % crc.CELL_WORDS
        sop_due = cycle >= crc.CELL_WORDS - 1 and word_index == 0
        expected_sop = all_ports if sop_due else 0
        if tx_sop != expected_sop:
            self.fail(f"cycle {cycle} slot {cycle // 4}: pcs_tx_sop {tx_sop:#x}, expected {expected_sop:#x}")
        if cycle < crc.CELL_WORDS - 1:
            self._check_tx_data_zero(f"cycle {cycle}")
            return
        tx_slot = (cycle - crc.CELL_WORDS + 1) // crc.CELL_WORDS
        bus = int(dut.pcs_tx_data.value).to_bytes(crc.WORD_BYTES * self.nports, "little")
        for port in range(self.nports):
            word = bus[crc.WORD_BYTES * port : crc.WORD_BYTES * (port + 1)]
            self._tx_words[port][word_index] = word
            if word_index == 0:
                header = self.pcs[port].downlink_header(tx_slot, word[: crc.HDR_BYTES])
                card = self.cards[port]
                fence_before = card.fence_state
                card.downlink_header(tx_slot, header)
                self.coverage.fence_change(tx_slot, fence_before, card.fence_state)
            elif word_index == crc.CELL_WORDS - 1:
                words = self._tx_words[port]
                if None in words:
                    continue
                cell = b"".join(words)
                if not self.cards[port].pending_header[2]:
                    self._note_unreadable(tx_slot, port, cell)
                self.cards[port].downlink_cell(tx_slot, cell)
        if word_index == 0:
            self._check_grants(tx_slot)

    def _note_unreadable(self, tx_slot, port, cell):
        fields, crc_ok = crc.header_fields(cell)
        if not crc_ok:
            self.fail(f"tx slot {tx_slot} port {port}: downlink header CRC-16 fails at the pins")
        down = crc.DownHeader.unpack(fields)
        if down.cell_type == crc.CELL_DATA:
            data = crc.parse_payload(cell[crc.HDR_BYTES :])
            self.downlink_destroyed[(data.source, data.seq)] = (port, tx_slot)

    def _check_grants(self, tx_slot):
        grants = {}
        outputs = {}
        answers = {}
        for card in self.cards:
            grant = card.grants.get(tx_slot + card.latency)
            if grant is None or grant.tx_slot != tx_slot:
                continue
            if grant.port in outputs:
                self.fail(
                    f"tx slot {tx_slot}: inputs {outputs[grant.port]} and {card.port} both granted output {grant.port}"
                )
            outputs[grant.port] = card.port
            grants[card.port] = (grant.port, grant.cls)
            answers[card.port] = (grant.port, grant.cls, grant.answer_slot)
        self.grants_by_slot[tx_slot] = grants
        readable = all(card.pending_header[2] for card in self.cards)
        if readable:
            self.readable_slots.add(tx_slot)

        # Sample credit from the headers just read
        headers = {
            card.port: crc.DownHeader.unpack(card.pending_header[1]) if card.pending_header[2] else None
            for card in self.cards
        }
        self.coverage.downlink_slot(tx_slot, answers, headers, self.apb.credit_limits(), readable)

    def check_trace(self, first_slot, last_slot):
        """Check that the trace names, for every tx slot in first .. last-1 whose downlink headers were all
        readable, exactly the grants those headers carried."""
        checked = 0
        for tx_slot in range(first_slot, last_slot):
            if tx_slot not in self.readable_slots:
                continue
            record = self.trace_by_slot.get(tx_slot & 0xFFFF)
            grants = self.grants_by_slot.get(tx_slot, {})
            if record is None:
                if grants:
                    self.fail(f"tx slot {tx_slot}: downlink grants {grants} but no trace record")
                continue
            if record.grants != grants:
                self.fail(f"tx slot {tx_slot}: trace grants {record.grants}, downlink grants {grants}")
            checked += 1
        return checked

    def _monitor_trace(self, cycle):
        dut = self.dut
        match_valid = int(dut.trace_match_valid.value)
        match_output = int(dut.trace_match_output.value)
        grant_valid = int(dut.trace_grant_valid.value)
        grant_output = int(dut.trace_grant_output.value)
        grant_class = int(dut.trace_grant_class.value)
        field_mask = (1 << PORT_FIELD_W) - 1
        match = {
            port: (match_output >> (PORT_FIELD_W * port)) & field_mask
            for port in range(self.nports)
            if match_valid >> port & 1
        }
        grants = {
            port: ((grant_output >> (PORT_FIELD_W * port)) & field_mask, grant_class >> port & 1)
            for port in range(self.nports)
            if grant_valid >> port & 1
        }
        record = TraceRecord(
            cycle=cycle,
            slot=int(dut.trace_slot.value),
            context=int(dut.trace_context.value),
            converged=int(dut.trace_converged.value),
            epsilon=int(dut.trace_epsilon.value),
            match=match,
            match_weight=int(dut.trace_match_weight.value),
            grants=grants,
        )
        self.trace.append(record)
        self.trace_by_slot[record.slot] = record
        start = matching_start(record)
        fields_cycle = cycle if start is None else start - EPSILON_FIELD_LEAD
        self.coverage.matching(record, self.apb.epsilon_constant_mode(fields_cycle))

    def _drive_rx(self, cycle):
        dut = self.dut
        if cycle is None:
            if self._rx_last is not None:
                self._drive_rx_silent()
            return
        valid = 0
        sop = 0
        error = 0
        link_up = 0
        words = []
        cell_now = False
        for port in range(self.nports):
            pcs = self.pcs[port]
            card = self.cards[port]
            offset = cycle + 2 + pcs.phase
            word_index = offset % crc.CELL_WORDS
            if word_index == 0:
                slot = offset // crc.CELL_WORDS
                if pcs.sending:
                    cell, cell_type = card.build_cell(slot)
                    for kind in card.faults.pop(slot, ()):
                        pcs.schedule(slot, kind)
                    pcs.load_cell(slot, cell, cell_type)
                else:
                    _, cell_type = card.build_cell(slot)
                    pcs.silence(slot, cell_type)
            word = pcs.uplink_word(word_index)
            if word_index == 0 and word.valid and word.sop:
                self.coverage.uplink_word0(port, slot, word.data, word.error)
                cell_now = True
            bit = 1 << port
            if word.valid:
                valid |= bit
            if word.sop:
                sop |= bit
            if word.error:
                error |= bit
            if pcs.link_up and not word.link_drop:
                link_up |= bit
            words.append(word.data)
        if cycle == 0 and cell_now:
            self.coverage.reset("cell in cycle 0")
        data = int.from_bytes(b"".join(words), "little")
        state = (valid, sop, error, link_up, data)
        last = self._rx_last
        if last is None or last[0] != valid:
            dut.pcs_rx_valid.value = valid
        if last is None or last[1] != sop:
            dut.pcs_rx_sop.value = sop
        if last is None or last[2] != error:
            dut.pcs_rx_error.value = error
        if last is None or last[3] != link_up:
            dut.pcs_rx_link_up.value = link_up
        if last is None or last[4] != data:
            dut.pcs_rx_data.value = data
        self._rx_last = state

    # Traffic

    def set_load(self, rates, first_slot, last_slot):
        """Give every card its row of `rates` (shape (nports, nports, 2)) for slots first .. last-1."""
        for card in self.cards:
            card.set_traffic(rates[card.port], first_slot, last_slot)

    def stop_load(self, slot):
        """Offer no more cells from `slot` on."""
        for card in self.cards:
            card.stop_traffic(slot)

    def set_error_rates(self, header=0.0, payload=0.0, pcs_header=0.0, pcs_payload=0.0, down_header=0.0, reports=0.0):
        """Set per-cell fault probabilities on every port and enable them (all zero disables them)."""
        enabled = any(rate > 0.0 for rate in (header, payload, pcs_header, pcs_payload, down_header, reports))
        for pcs in self.pcs:
            pcs.header_error_rate = header
            pcs.payload_error_rate = payload
            pcs.pcs_header_rate = pcs_header
            pcs.pcs_payload_rate = pcs_payload
            pcs.down_header_error_rate = down_header
            pcs.errors_enabled = enabled
        for card in self.cards:
            card.report_drop_rate = reports
            card.report_drop_enabled = enabled

    # Configuration and status

    async def configure(self, latency=None, admin_enable=None, registers=None, credit_limits=None, apply=True):
        """Write shadows (LOOP_LATENCY, ADMIN_ENABLE, named registers, per-port CREDIT_LIMIT) and APPLY.

        `registers` is {header name: value}; `credit_limits` is {port: (class 0, class 1)}. The new values
        drive the block from ``apply_live_cycle`` of the APPLY's first access cycle. The cards take a new L
        at once, since L changes only while every port is DOWN and no grant is in flight."""
        regs = self.regs
        if latency is not None:
            await self.apb.write_reg("LOOP_LATENCY", latency)
        for name, value in (registers or {}).items():
            await self.apb.write_reg(name, value)
        for port, (limit_hi, limit_lo) in (credit_limits or {}).items():
            await self.apb.write_reg("CREDIT_LIMIT", limit_hi | limit_lo << regs["CREDIT_LIMIT_CLASS1_SHIFT"], port=port)
        if admin_enable is not None:
            await self.apb.write_reg("ADMIN_ENABLE", admin_enable)
        if apply:
            await self.apb.write_reg("APPLY", regs["APPLY_GO_MASK"])
        if latency is not None:
            self.latency = latency
            for card in self.cards:
                card.latency = latency

    async def bring_up(self, ports=None, timeout_slots=UP_TIMEOUT_SLOTS, registers=None):
        """Configure L, admin-enable `ports` (default all) and wait until each shows UP in its downlink
        header and in PORT_STATE. Fails with the port and its state on timeout."""
        ports = list(range(self.nports)) if ports is None else list(ports)
        mask = sum(1 << port for port in ports)
        await self.configure(latency=self.latency, admin_enable=mask, registers=registers)
        start = self.slot
        while True:
            states = {port: self.cards[port].fence_state for port in ports}
            if all(state == crc.FENCE_UP for state in states.values()):
                break
            if self.slot - start > timeout_slots:
                names = {port: crc.FENCE_NAMES.get(state, state) for port, state in states.items()}
                self.fail(f"slot {self.slot}: ports not UP {timeout_slots} slots after admin enable: {names}")
            await self.wait_slots(1)
        states = await self.read_port_states()
        for port in ports:
            if states[port] != crc.FENCE_UP:
                self.fail(f"slot {self.slot} port {port}: PORT_STATE {states[port]}, downlink header says UP")
        self.log.info(f"slot {self.slot}: ports {ports} UP, {self.slot - start} slots after admin enable")
        return self.slot - start

    async def read_port_states(self):
        """Return [state of port p] from PORT_STATE_0/1."""
        states = []
        values = {}
        for port in range(self.nports):
            addr = self.regs.port_state_addr(port)
            if addr not in values:
                values[addr] = await self.apb.read(addr)
            states.append(values[addr] >> self.regs.port_state_shift(port) & 3)
        return states

    async def read_counters(self, ports=None, names=COUNTER_NAMES):
        """Return {port: {counter name: value}} read over APB."""
        ports = range(self.nports) if ports is None else ports
        result = {}
        for port in ports:
            result[port] = {name: await self.apb.read_reg(name, port=port) for name in names}
            self.coverage.counters(port, result[port])
        return result

    # Draining and accounting

    def idle(self):
        """True when no VOQ holds a cell and no card holds a grant to answer."""
        return all(
            card.occupancy_total() == 0 and not card.grants and not card.late_pending for card in self.cards
        )

    def backlog(self):
        """Largest number of cells queued at one input or for one output."""
        per_output = [0] * self.nports
        for card in self.cards:
            for voq, queue in enumerate(card.voq):
                per_output[voq // 2] += len(queue)
        return max(max(per_output), max(card.occupancy_total() for card in self.cards))

    async def drain(self, max_slots=None):
        """Wait until every VOQ is empty and every grant answered, plus L + 4 slots for the last cells to
        arrive. Fails if that takes longer than `max_slots` (default twice the backlog plus 8 L + 400,
        as a port moves at most one cell a slot)."""
        max_slots = 2 * self.backlog() + 8 * self.latency + 400 if max_slots is None else max_slots
        start = self.slot
        while not self.idle():
            if self.slot - start > max_slots:
                left = {card.port: card.occupancy_total() for card in self.cards if card.occupancy_total()}
                self.fail(f"slot {self.slot}: not drained after {max_slots} slots, cells left per port {left}")
            await self.wait_slots(1)
        await self.wait_slots(self.latency + 4)

    def sent_cells(self):
        """Every data cell the cards sent: {(source, seq): SentCell}."""
        return {(card.port, seq): sent for card in self.cards for seq, sent in card.sent.items()}

    def received_cells(self):
        """Every readable data cell delivered: {(source, seq): (output port, Received)}."""
        received = {}
        for card in self.cards:
            for key, cell in card.received.items():
                if key[0] == "corrupt":
                    continue
                received[key] = (card.port, cell)
        return received

    def lost_by_injection(self):
        """Data cells the environment destroyed on the uplink: {(source, seq): reason}.

        Uplink header bit errors and PCS errors on word 0 make a header error, framing faults a framing
        error, and a cell sent while link_up is low or the link is silent never reaches the fabric. A cell
        cut by link_up low is lost as one sent while link_up is low, unless it was cut late."""
        reasons = {
            HEADER_BIT: "header error",
            PCS_HEADER: "header error",
            FRAMING_GAP: "framing",
            FRAMING_SOP: "framing",
            FRAMING_CUT: "framing",
            LINK_DOWN: "link down",
            LINK_SILENT: "link silent",
            LINK_CUT: "link down",
        }
        by_slot = {}
        for card in self.cards:
            for seq, sent in card.sent.items():
                by_slot[(card.port, sent.slot)] = (card.port, seq)
        lost = {}
        for pcs in self.pcs:
            taken, _ = pcs.framing_outcome()
            for injection in pcs.injections:
                if injection.cell_type != crc.CELL_DATA or injection.kind not in reasons:
                    continue
                # Skip a cell cut after its slot has begun, as it still reaches the crossbar marked
                frame = taken.get(injection.slot)
                cuts = (FRAMING_GAP, FRAMING_SOP, FRAMING_CUT, LINK_CUT)
                if injection.kind in cuts and frame and frame.source == (injection.slot, 0):
                    continue
                key = by_slot.get((injection.port, injection.slot))
                if key is not None:
                    lost.setdefault(key, reasons[injection.kind])
        return lost

    def corrupt_deliveries(self):
        """Cells delivered with a bad CRC-32: ({(source, seq): output} named by word 0, {source: count unnamed})."""
        named = {}
        unnamed = {port: 0 for port in range(self.nports)}
        for card in self.cards:
            for key, cell in card.received.items():
                if key[0] != "corrupt":
                    continue
                if cell.seq is None:
                    unnamed[cell.source] += 1
                else:
                    named[(cell.source, cell.seq)] = card.port
        return named, unnamed

    def fabric_losses(self):
        """Per input, the data cells sent that were neither forwarded nor destroyed by an injected fault,
        and the count of forwarded cells too corrupt to name."""
        received = self.received_cells()
        injected_lost = self.lost_by_injection()
        named, unnamed = self.corrupt_deliveries()
        losses = {}
        for port in range(self.nports):
            gone = [
                key
                for key in self.sent_cells()
                if key[0] == port
                and key not in received
                and key not in named
                and key not in injected_lost
                and key not in self.downlink_destroyed
            ]
            losses[port] = (gone, unnamed[port])
        return losses

    async def check_accounting(self, counters=None, allow_fabric_drops=False):
        """Check every data cell a card sent: delivered exactly once to its own output (duplicates and
        misroutes fail as cells arrive), or lost with a reason the fabric counted.

        Per input p, counted from reset with no reset in between:
          FORWARDED[p] = cells from p read at egress, with a payload error included, plus cells from p
            the fabric sent but the card could not read after an injected downlink header error;
          HEADER_ERRORS[p] = injected uplink header bit and word-0 PCS faults on p, idle cells included;
          FRAMING_ERRORS[p] is at least the injected framing faults;
          data cells sent by p and neither forwarded nor destroyed by injection =
            FENCED[p] + MISMATCHES[p] + UNEXPECTED[p], and zero unless `allow_fabric_drops`; with
            `allow_fabric_drops` the sum is an upper bound, as FENCED also counts reclaimed grants that
            carried no data cell.
        Returns the counters read."""
        counters = counters or await self.read_counters()
        received = self.received_cells()
        named, unnamed = self.corrupt_deliveries()
        for key, reason in self.lost_by_injection().items():
            output = received[key][0] if key in received else named.get(key)
            if output is not None:
                sent = self.cards[key[0]].sent[key[1]]
                self.fail(
                    f"slot {sent.slot} port {key[0]}: data cell seq {key[1]} had a {reason} and must be dropped, "
                    f"but output {output} received it"
                )
        losses = self.fabric_losses()
        sent_total = 0
        for port in range(self.nports):
            where = f"slot {self.slot} port {port}"
            counts = counters[port]
            gone, corrupt = losses[port]
            readable = sum(1 for key in received if key[0] == port)
            corrupt_named = sum(1 for key in named if key[0] == port)
            destroyed = sum(1 for key in self.downlink_destroyed if key[0] == port)
            forwarded = readable + corrupt + corrupt_named + destroyed
            if counts["FORWARDED"] != forwarded:
                self.fail(
                    f"{where}: FORWARDED {counts['FORWARDED']}, expected {forwarded} "
                    f"({readable} read at egress, {corrupt + corrupt_named} with payload errors, {destroyed} unreadable after "
                    f"injected downlink errors)"
                )
            header_faults = len(self.pcs[port].injected(HEADER_BIT)) + len(self.pcs[port].injected(PCS_HEADER))
            if counts["HEADER_ERRORS"] != header_faults:
                self.fail(f"{where}: HEADER_ERRORS {counts['HEADER_ERRORS']}, expected {header_faults} injected")
            framing_faults = sum(len(self.pcs[port].injected(kind)) for kind in (FRAMING_GAP, FRAMING_SOP, FRAMING_CUT))
            if counts["FRAMING_ERRORS"] < framing_faults:
                self.fail(f"{where}: FRAMING_ERRORS {counts['FRAMING_ERRORS']}, at least {framing_faults} injected")
            missing = len(gone) - corrupt
            counted = counts["FENCED"] + counts["MISMATCHES"] + counts["UNEXPECTED"]
            cards = self.cards
            examples = [
                f"seq {seq} entered slot {cards[source].sent[seq].slot} for output {cards[source].sent[seq].dest} "
                f"granted in tx slot {cards[source].sent[seq].grant_tx_slot}"
                for source, seq in gone[:6]
            ]
            if missing and not allow_fabric_drops:
                self.fail(f"{where}: {missing} data cells neither delivered nor destroyed by injection: {examples}")
            # FENCED also counts grants reclaimed without a data cell, so with fencing it bounds the loss
            if missing > counted or (missing != counted and not allow_fabric_drops):
                fenced = {port: counters[port]["FENCED"] for port in counters}
                self.fail(
                    f"{where}: {missing} data cells lost in the fabric, counted FENCED {counts['FENCED']} "
                    f"MISMATCHES {counts['MISMATCHES']} UNEXPECTED {counts['UNEXPECTED']}; lost: {examples}; "
                    f"FENCED per port {fenced}"
                )
            sent_total += len(self.cards[port].sent)
        self.log.info(f"slot {self.slot}: accounting holds for {sent_total} data cells sent")
        return counters

    # Measurements

    def carried(self, first_slot, last_slot):
        """Cells delivered at egress in tx slots first .. last-1, all ports."""
        return sum(
            1
            for card in self.cards
            for cell in card.received.values()
            if first_slot <= cell.tx_slot < last_slot
        )

    def offered(self, first_slot, last_slot):
        """Cells that arrived at the cards in slots first .. last-1, all ports."""
        total = 0
        for card in self.cards:
            low = max(0, first_slot - card.arrival_first_slot)
            high = max(0, last_slot - card.arrival_first_slot)
            total += int(np.count_nonzero(card.arrival_voq[low:high] >= 0))
        return total

    def occupancy_series(self):
        """Total VOQ occupancy per slot over all cards, from the slot every card has sampled."""
        first = max(card.occupancy_first_slot for card in self.cards)
        length = min(len(card.occupancy) - (first - card.occupancy_first_slot) for card in self.cards)
        series = np.zeros(length, dtype=np.int64)
        for card in self.cards:
            offset = first - card.occupancy_first_slot
            series += np.asarray(card.occupancy[offset : offset + length])
        return first, series

    def max_report_gap(self):
        """Largest number of slots between two reports of one VOQ, over all cards and VOQs."""
        return max(max(card.max_report_gap) for card in self.cards)


def mean(values):
    """Arithmetic mean, NaN for no values."""
    values = list(values)
    return sum(values) / len(values) if values else math.nan
