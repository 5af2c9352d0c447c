"""Top-level framing error and cut cell tests."""

import os
from dataclasses import dataclass

import cocotb
import numpy as np
import pytest

from model import csr_model
from tb import crc
from tb.env import Env
from tb.pcs import (FRAMING_GAP, FRAMING_SOP, HEADER_BIT, LINK_CUT, LINK_DOWN, LINK_SILENT, PAYLOAD_BIT, PCS_HEADER,
                    PCS_PAYLOAD)
from tb.top_run import cases, run_top
from test_top_fence import check_readmission, report_round
from test_top_window import WINDOW_PLACES, state_at, wait_states, window_register

BACKLOG_CELLS = 40
FAULT_LEAD_SLOTS = 3
FAULT_SPACING_SLOTS = 12
FAULTS_PER_PORT = 3
QUIET_SLOTS = 80
WATCHDOG_SLOTS = 4000
FATE_COUNTERS = {
    "forwarded": "FORWARDED",
    "empty": "EMPTY_SLOTS",
    "mismatch": "MISMATCHES",
    "header": "HEADER_LOSSES",
    "unexpected": "UNEXPECTED",
    "fenced": "FENCED",
}
# The fate counters of a granted slot
GRANT_FATE_COUNTERS = ("FORWARDED", "EMPTY_SLOTS", "MISMATCHES", "HEADER_LOSSES", "FENCED")
SCHEDULED_STATES = (crc.FENCE_UP, crc.FENCE_DEGRADED)
COUNTERS_READ = (
    "FORWARDED",
    "EMPTY_SLOTS",
    "MISMATCHES",
    "UNEXPECTED",
    "FENCED",
    "HEADER_ERRORS",
    "PAYLOAD_ERRORS",
    "FRAMING_ERRORS",
    "PCS_ERRORS",
)
COUNTERS_CHECKED = COUNTERS_READ + ("HEADER_LOSSES",)
# A card at phase p puts word 0 in cycle 4s - 2 - p, so a word in cycle 4s or later comes after the slot
# has begun: words 2 and 3 at card phase 0 (cycle phase 2), word 3 at card phase 1 (cycle phase 1)
LATE_PHASES = (0, 1)
FRAGMENT_PHASE = 2
LAST_WORD = crc.CELL_WORDS - 1
FENCE_CUT_BEFORE_SLOTS = 3
FENCE_CUT_AFTER_SLOTS = 3
LOST_HEADER_RUN = 3
# A round whose last VOQ comes in report B counts from one boundary later (interface specification, VOQ tracking)
REPORT_B_SLOTS = 1
# (card phase, flagged word, cut word) of cells cut by link_up low, word 0 flagged by a PCS header error
LINK_PCS_PLANS = (
    (0, 1, 2), (0, 1, 3), (0, 2, 3), (0, 2, 2), (0, 3, 3),
    (1, 1, 3), (1, 2, 3), (1, 3, 3), (1, 0, 1),
    (2, 0, 1), (2, 1, 2), (2, 0, 2),
    (3, 0, 1), (3, 1, 2), (3, 2, 3), (3, 3, 3),
)
LINK_PCS_REPEATS = 2


@dataclass
class SlotCell:
    """What entered the crossbar on one input in one slot, as the receive link must see it."""

    present: bool
    header_ok: bool = True
    cell_type: int = crc.CELL_IDLE
    dest: int = 0
    cls: int = 0
    stamp: int = 0
    cut: int = None
    late: bool = False
    seq: int = None
    payload_hit: bool = False
    pcs_flag: bool = False

    @property
    def payload_error(self):
        """A data cell with a good header whose payload the fabric must mark."""
        return self.header_ok and self.cell_type == crc.CELL_DATA and (self.late or self.payload_hit)


def phase_name(env, port):
    """Card phase of `port` and the cycle phase of its word 0."""
    phase = env.pcs[port].phase
    return f"card phase {phase} (cycle phase {(2 - phase) % crc.CELL_WORDS})"


async def start_env(dut):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")))
    env.set_watchdog(4 * WATCHDOG_SLOTS)
    await env.start()
    for card in env.cards:
        card.downlink_log = {}
    await env.bring_up()
    return env


def give_backlog(env, ports, slot):
    """Queue a backlog from each port to the next, so that each is granted in nearly every slot."""
    for port in ports:
        env.cards[port].add_cells((port + 1) % env.nports, 0, BACKLOG_CELLS, slot)


def granted_slot(env, port, earliest):
    """First answer slot at or after `earliest` that the card already holds a grant for, or None."""
    slots = [slot for slot in env.cards[port].grants if slot >= earliest]
    return min(slots) if slots else None


def free_slot(env, port, earliest):
    """First slot at or after `earliest` whose grant would be known by now and that has none."""
    card = env.cards[port]
    for slot in range(earliest, env.slot + card.latency):
        if slot not in card.grants:
            return slot
    return None


async def place_on_granted(env, port, faults, count=FAULTS_PER_PORT, run=1):
    """Put `faults` ((kind, word) pairs) on `run` consecutive granted data cells of `port`, `count` times,
    and return the first slot of each run."""
    card = env.cards[port]
    placed = []
    while len(placed) < count:
        first = granted_slot(env, port, env.slot + FAULT_LEAD_SLOTS)
        slots = [] if first is None else list(range(first, first + run))
        if slots and all(slot in card.grants for slot in slots):
            for slot in slots:
                for kind, word in faults:
                    env.pcs[port].schedule(slot, kind, word)
            placed.append(first)
            await env.wait_slot(first + FAULT_SPACING_SLOTS)
        else:
            await env.wait_slots(1)
    return placed


async def place_on_ungranted(env, port, faults, data_output=None):
    """Put `faults` on a cell of `port` in a slot without a grant: an idle cell, or with `data_output` a data
    cell sent unsolicited to that output. Returns the slot."""
    while True:
        slot = free_slot(env, port, env.slot + FAULT_LEAD_SLOTS)
        if slot is not None:
            break
        await env.wait_slots(1)
    if data_output is not None:
        env.cards[port].unsolicited[slot] = (data_output, 0)
    for kind, word in faults:
        env.pcs[port].schedule(slot, kind, word)
    return slot


def whole_cell(pcs, injected_header, sent_by_slot, slot):
    """The cell the card sent in `slot` with no framing fault."""
    sent = sent_by_slot.get(slot)
    if sent is None:
        return SlotCell(True, header_ok=slot not in injected_header)
    payload_hit = bool(pcs.injected(PAYLOAD_BIT, first_slot=slot, last_slot=slot))
    return SlotCell(
        True, slot not in injected_header, crc.CELL_DATA, sent.dest, sent.cls, sent.stamp, seq=sent.seq, payload_hit=payload_hit
    )


def check_pcs_flags(env, port):
    """PCS flags of `port` hit only cut cells, the only ones whose PCS_ERRORS and marks these checks model."""
    pcs = env.pcs[port]
    flagged = {injection.slot for injection in pcs.injections if injection.kind in (PCS_HEADER, PCS_PAYLOAD)}
    whole = sorted(flagged - set(pcs.framed))
    if whole:
        env.fail(f"port {port}: PCS flags on whole cells of slots {whole[:6]}, which the framing checks do not model")


def pcs_flagged_words(env, port, slot, frame):
    """Words of `frame` (taken in `slot`) that carried a PCS flag on the pins before its cut. Word 0 may be
    flagged only on a cell cut before its slot, and a fragment not at all."""
    pcs = env.pcs[port]
    source_slot, source_word = frame.source
    _, flags = pcs.framed[source_slot]
    words = [word for word in range(frame.cut or crc.CELL_WORDS) if flags[word][2]]
    if words and (source_word or 0 in words):
        env.fail(f"port {port} slot {slot}: PCS flags on words {words} of a frame from {frame.source} that takes "
                 f"its slot, which the framing checks do not model")
    return words


def slot_cells(env, port):
    """{slot: SlotCell} for every slot of `port` that carried a data cell, a grant or a framing fault, or
    whose cell the link lost while down or silent, and the number of framing errors the receive link must
    count."""
    card = env.cards[port]
    pcs = env.pcs[port]
    taken, cut = pcs.framing_outcome()
    check_pcs_flags(env, port)
    injected_header = {injection.slot for injection in pcs.injections if injection.kind in (HEADER_BIT, PCS_HEADER)}
    sent_by_slot = {sent.slot: sent for sent in card.sent.values()}
    lost = {injection.slot for injection in pcs.injections if injection.kind in (LINK_DOWN, LINK_SILENT)}
    slots = set(sent_by_slot) | {grant.answer_slot for grant in card.grant_log} | set(pcs.framed) | injected_header | lost
    cells = {}
    for slot in slots:
        if slot in lost:
            cells[slot] = SlotCell(False)
            continue
        if slot not in pcs.framed:
            cells[slot] = whole_cell(pcs, injected_header, sent_by_slot, slot)
            continue
        frame = taken.get(slot)
        if frame is None:
            cells[slot] = SlotCell(False)
            continue
        fields, header_ok = frame.header
        header = crc.UpHeader.unpack(fields)
        header_ok = header_ok and header.cell_type in (crc.CELL_IDLE, crc.CELL_DATA)
        sent = sent_by_slot.get(frame.source[0]) if frame.source[1] == 0 else None
        cells[slot] = SlotCell(
            True, header_ok, header.cell_type, header.dest, header.cls, header.stamp, frame.cut, frame.late,
            sent.seq if sent is not None else None, pcs_flag=bool(pcs_flagged_words(env, port, slot, frame)),
        )
    return cells, len(cut)


def link_low_cycles(env, port):
    """Cycles in which a link cut drove pcs_rx_link_up of `port` low."""
    pcs = env.pcs[port]
    return {pcs.word_cycle(injection.slot, injection.detail) for injection in pcs.injected(LINK_CUT)}


def sop_cycles(env, port, first_slot, last_slot):
    """Cycles from the cells of slots `first_slot` to `last_slot` in which a start-of-cell of `port` was on the
    pins with pcs_rx_link_up high."""
    pcs = env.pcs[port]
    lost = {injection.slot for injection in pcs.injections if injection.kind in (LINK_DOWN, LINK_SILENT)}
    link_cuts = {}
    for injection in pcs.injected(LINK_CUT):
        link_cuts[injection.slot] = min(injection.detail, link_cuts.get(injection.slot, injection.detail))
    cycles = set()
    for slot in range(first_slot, last_slot + 1):
        if slot in lost:
            continue
        _, flags = pcs.framed.get(slot, (None, None))
        for word in range(crc.CELL_WORDS):
            sop = word == 0 if flags is None else flags[word][0] and flags[word][1]
            if sop and link_cuts.get(slot) != word:
                cycles.add(pcs.word_cycle(slot, word))
    return cycles


def expected_fence(env, port, first_slot, last_slot):
    """The DOWN and RESYNC entries of `port` from slot `first_slot` to `last_slot` as (tx slot, state), by the
    fence rules of the interface specification, for a port that is UP at `first_slot` with its admin enable
    set. A port is DOWN at the start of slot s when pcs_rx_link_up is low in cycle 4s - 1, when no
    start-of-cell is on the pins in cycles 4s - 9 to 4s - 2, or when its run of lost headers reaches three,
    and goes from DOWN to RESYNC when the cells of slots s - 1 and s have good headers. The run follows the
    slots in order: a cell that enters adds one if its header is bad and clears it otherwise, a slot in which
    no cell entered adds one, and link_up low in cycle 4s - 1 clears it."""
    cells, _ = slot_cells(env, port)
    low = link_low_cycles(env, port)
    sops = sop_cycles(env, port, first_slot - 3, last_slot)
    whole = SlotCell(True)
    entries = []
    state = crc.FENCE_UP
    run = 0
    for slot in range(first_slot, last_slot + 1):
        cell = cells.get(slot, whole)
        boundary = 4 * slot - 1
        if boundary in low:
            run = 0
        elif cell.present and cell.header_ok:
            run = 0
        else:
            run += 1
        no_sop = not any(cycle in sops for cycle in range(4 * slot - 9, 4 * slot - 1))
        down = boundary in low or no_sop or run >= LOST_HEADER_RUN
        previous = cells.get(slot - 1, whole)
        good = previous.present and previous.header_ok and cell.present and cell.header_ok
        if down and state != crc.FENCE_DOWN:
            state = crc.FENCE_DOWN
            entries.append((slot, state))
        elif not down and state == crc.FENCE_DOWN and good:
            state = crc.FENCE_RESYNC
            entries.append((slot, state))
    return entries


def check_fence(env, ports, first_slot, wrong):
    """Every DOWN and RESYNC entry of `ports` since `first_slot` is the one the fence rules give, and each RESYNC
    is followed by UP within a report round with no grant answered empty after it."""
    last_slot = env.slot - 2
    for port in ports:
        history = [(slot, state) for slot, state in env.cards[port].fence_history if first_slot <= slot <= last_slot]
        seen = [(slot, crc.FENCE_NAMES[state]) for slot, state in history if state != crc.FENCE_UP]
        expected = [(slot, crc.FENCE_NAMES[state]) for slot, state in expected_fence(env, port, first_slot, last_slot)]
        if seen != expected:
            wrong.append(f"port {port} {phase_name(env, port)}: fence entries {seen}, expected {expected}")
            continue
        for slot, state in history:
            if state != crc.FENCE_RESYNC:
                continue
            up = next((later for later, entered in history if later > slot and entered == crc.FENCE_UP), None)
            if up is None or up > slot + report_round(env.nports) + REPORT_B_SLOTS:
                wrong.append(f"port {port}: RESYNC at tx slot {slot}, UP at {up}, expected within a report round")
            try:
                check_readmission(env, port, slot - 1)
            except AssertionError as error:
                wrong.append(str(error))
        if expected:
            env.log.info(f"port {port} {phase_name(env, port)}: fence entries {seen} as the rules give")


def scheduled(env, port, slot):
    """True when `port` is scheduled in cycle 4 * slot, the state its downlink header of the tx slot before
    carried."""
    return state_at(env.cards[port], slot - 1) in SCHEDULED_STATES


def fate(env, port, slot, cell, grant):
    """Fate of one slot, or None for an ungranted slot that counts no fate."""
    if grant is None:
        if cell.present and cell.header_ok and cell.cell_type == crc.CELL_DATA:
            return "unexpected" if scheduled(env, port, slot) else "fenced"
        return None
    if not scheduled(env, port, slot) or not scheduled(env, grant.port, slot):
        return "fenced"
    if not cell.present:
        return "empty"
    if not cell.header_ok:
        return "header"
    if cell.cell_type == crc.CELL_IDLE:
        return "empty"
    if (cell.dest, cell.cls, cell.stamp) == (grant.port, grant.cls, grant.stamp):
        return "forwarded"
    return "mismatch"


def expected_port(env, port, last_slot):
    """Expected counters of `port` and the fate of each of its slots up to `last_slot`."""
    cells, framing_errors = slot_cells(env, port)
    grants = {grant.answer_slot: grant for grant in env.cards[port].grant_log}
    fates = {}
    counts = dict.fromkeys(COUNTERS_CHECKED, 0)
    counts["FRAMING_ERRORS"] = framing_errors
    for slot, cell in cells.items():
        if slot > last_slot:
            continue
        if cell.present and not cell.header_ok and cell.cut is None:
            counts["HEADER_ERRORS"] += 1
        if cell.present and cell.payload_error:
            counts["PAYLOAD_ERRORS"] += 1
        if cell.present and cell.pcs_flag:
            counts["PCS_ERRORS"] += 1
        slot_fate = fate(env, port, slot, cell, grants.get(slot))
        if slot_fate is None:
            continue
        fates[slot] = (slot_fate, cell, grants.get(slot))
        if slot_fate in FATE_COUNTERS:
            counts[FATE_COUNTERS[slot_fate]] += 1
    return counts, fates


def check_slots(env, port, fates, wrong):
    """Each granted slot of `port` leaves its output the cell its fate calls for in the next tx slot."""
    for slot, (slot_fate, cell, grant) in sorted(fates.items()):
        if grant is None:
            continue
        record = env.cards[grant.port].downlink_log.get(slot + 1)
        where = f"port {port} slot {slot} ({slot_fate}, output {grant.port})"
        if record is None:
            wrong.append(f"{where}: no readable downlink cell in tx slot {slot + 1}")
            continue
        if slot_fate != "forwarded":
            if record.cell_type != crc.CELL_IDLE:
                wrong.append(f"{where}: output sent a data cell from {record.source}, expected an idle cell")
            continue
        degraded = int(state_at(env.cards[port], slot) == crc.FENCE_DEGRADED)
        marks = (degraded, int(cell.late), int(cell.payload_error))
        seen = (record.cell_type, record.source, record.marks)
        if seen != (crc.CELL_DATA, port, marks):
            wrong.append(f"{where}: output sent (type, source, marks) {seen}, expected {(crc.CELL_DATA, port, marks)}")
        if cell.late and not all(record.zero_words[cell.cut :]):
            wrong.append(f"{where}: words {cell.cut} to {LAST_WORD} zero {record.zero_words[cell.cut:]}, expected all zero")


def check_outputs(env, fates_by_port, wrong):
    """Every data cell an output sent answers a granted slot whose fate is forwarded."""
    for card in env.cards:
        for tx_slot, record in sorted(card.downlink_log.items()):
            if record.cell_type != crc.CELL_DATA:
                continue
            entry = fates_by_port.get(record.source, {}).get(tx_slot - 1)
            if entry is None or entry[0] != "forwarded" or entry[2].port != card.port:
                wrong.append(f"output {card.port} tx slot {tx_slot}: data cell from {record.source} for slot {tx_slot - 1} of fate {entry and entry[0]}")


def check_cells(env, fates_by_port, wrong):
    """Every data cell sent is delivered once when its slot was forwarded with it, and never otherwise. A
    payload bit error can hit the card data in word 0, so such a cell may arrive unnamed; a cell cut late
    keeps word 0 and must be named."""
    received = env.received_cells()
    named, unnamed = env.corrupt_deliveries()
    for port, card in enumerate(env.cards):
        unnamed_allowed = 0
        for seq, sent in card.sent.items():
            key = (port, seq)
            entry = fates_by_port[port].get(sent.slot)
            forwarded = entry is not None and entry[0] == "forwarded" and entry[1].seq == seq
            where = f"port {port} slot {sent.slot} seq {seq}"
            if forwarded and entry[1].payload_hit and key not in named:
                unnamed_allowed += 1
            elif forwarded and entry[1].payload_error:
                if named.get(key) != sent.dest:
                    wrong.append(f"{where}: expected at output {sent.dest} with a bad CRC-32 and named, seen at {named.get(key)}")
            elif forwarded:
                if key not in received:
                    wrong.append(f"{where}: expected delivered to output {sent.dest}, never seen")
            elif key in received or key in named:
                wrong.append(f"{where}: fate {entry and entry[0]}, but delivered to output {received.get(key, (named.get(key),))[0]}")
        if unnamed[port] != unnamed_allowed:
            wrong.append(
                f"port {port}: {unnamed[port]} delivered cells with a bad CRC-32 and unreadable card data, "
                f"expected {unnamed_allowed} with a payload bit error in their card data"
            )


async def quiet(env):
    """Drain, then wait until no grant has been answered for QUIET_SLOTS slots."""
    await env.drain()
    while True:
        last = max((grant.answer_slot for card in env.cards for grant in card.grant_log), default=0)
        if env.slot - last >= QUIET_SLOTS:
            return
        await env.wait_slots(QUIET_SLOTS)


async def read_cells_rx(env):
    """CELLS_RX of every port, each read from the first cycle of its own slot so reads compare exactly."""
    values = {}
    for port in range(env.nports):
        await env.wait_slots(1)
        values[port] = (env.slot, await env.apb.read_reg("CELLS_RX", port=port, aligned=True))
    return values


async def read_header_losses(env, counters, wrong):
    """Add HEADER_LOSSES of every port to `counters`, read at the csr model's address; a PSLVERR leaves it None."""
    for port in range(env.nports):
        addr = csr_model.port_addr("HEADER_LOSSES", port)
        value, error = await env.apb.transfer(addr, False)
        counters[port]["HEADER_LOSSES"] = None if error else value
        if error:
            wrong.append(f"port {port}: read of HEADER_LOSSES at 0x{addr:04X} ends with PSLVERR")


async def finish(env, first_rx, faulted_ports, fence=True):
    """Check every counter, every granted slot's fate, the forwarded words and marks and every cell, and with
    `fence` every port's fence entries since the first read of CELLS_RX.

    Every grant that a card read in its downlink headers must count in exactly one of FORWARDED, EMPTY_SLOTS,
    MISMATCHES, HEADER_LOSSES and FENCED. FENCED also counts a data cell sent without a grant while its input
    is out of the scheduled set, so that sum holds only where no such cell is sent. No case here sends one:
    the cards send data only on grants, the unsolicited and late cells come from ports that stay UP, and the
    ports that late_cut_at_fence_change fences send only the answers to grants issued before. A port on which
    the receive model finds such a cell fails, as the sum could not be checked there."""
    await quiet(env)
    last_rx = await read_cells_rx(env)
    counters = await env.read_counters(names=COUNTERS_READ)
    wrong = []
    await read_header_losses(env, counters, wrong)
    fates_by_port = {}
    for port in range(env.nports):
        expected, fates = expected_port(env, port, env.slot)
        fates_by_port[port] = fates
        seen = {name: counters[port][name] for name in COUNTERS_CHECKED}
        if seen != expected:
            diff = {name: (seen[name], expected[name]) for name in COUNTERS_CHECKED if seen[name] != expected[name]}
            wrong.append(f"port {port} {phase_name(env, port)}: counters (seen, expected) {diff}")
        # Count every grant that the card read in exactly one fate counter
        ungranted_fenced = sorted(slot for slot, (slot_fate, _, grant) in fates.items()
                                  if grant is None and slot_fate == "fenced")
        granted = len(env.cards[port].grant_log)
        counted = sum(seen[name] or 0 for name in GRANT_FATE_COUNTERS)
        if ungranted_fenced:
            wrong.append(f"port {port}: data cells without a grant fenced in slots {ungranted_fenced[:6]}, which FENCED "
                         f"counts beside the grants, so the fate counters cannot be matched with the grants")
        elif counted != granted:
            shown = {name: seen[name] for name in GRANT_FATE_COUNTERS}
            wrong.append(f"port {port}: {granted} grants read in downlink headers, {counted} in the fate counters {shown}")
        check_slots(env, port, fates, wrong)

        # Compare the cells delineated between the two reads of CELLS_RX
        (first_slot, first_count), (last_slot, last_count) = first_rx[port], last_rx[port]
        cells, _ = slot_cells(env, port)
        lost = sum(1 for slot, cell in cells.items() if first_slot <= slot < last_slot and not cell.present)
        expected_rx = last_slot - first_slot - lost
        if last_count - first_count != expected_rx:
            wrong.append(f"port {port}: CELLS_RX rose by {last_count - first_count} from slot {first_slot} to {last_slot}, expected {expected_rx}")
    check_outputs(env, fates_by_port, wrong)
    check_cells(env, fates_by_port, wrong)
    if fence:
        check_fence(env, range(env.nports), min(slot for slot, _ in first_rx.values()), wrong)
    for port in faulted_ports:
        hits = [(injection.slot, injection.kind, injection.detail) for injection in env.pcs[port].injections]
        counts = {name: value for name, value in counters[port].items() if value and name != "FORWARDED"}
        env.log.info(f"port {port} {phase_name(env, port)}: faults (slot, kind, word) {hits}, counters {counts}")
    if wrong:
        env.fail(f"slot {env.slot}: {len(wrong)} checks failed: " + "; ".join(wrong[:12]))
    env.log.info(f"slot {env.slot}: counters, {sum(len(fates) for fates in fates_by_port.values())} slot fates and every cell hold")
    return fates_by_port


async def granted_run(dut, faults, run=1, count=FAULTS_PER_PORT, phases=None):
    """Backlog on every port and `faults` on granted data cells of the ports at card `phases` (default all)."""
    env = await start_env(dut)
    ports = [port for port in range(env.nports) if phases is None or env.pcs[port].phase in phases]
    first_rx = await read_cells_rx(env)
    give_backlog(env, range(env.nports), env.slot)
    tasks = [cocotb.start_soon(place_on_granted(env, port, faults, count, run)) for port in ports]
    for task in tasks:
        placed = await task
        env.log.info(f"slot {env.slot}: faults {faults} placed on port {ports[tasks.index(task)]} in slots {placed}")
    for port in ports:
        hit = {injection.cell_type for injection in env.pcs[port].injections}
        if hit != {crc.CELL_DATA}:
            env.fail(f"port {port}: faults hit cell types {hit}, expected data cells only")
    return env, await finish(env, first_rx, ports)


@cocotb.test()
async def sop_word1(dut):
    """A start-of-cell on word 1 of granted data cells at every card phase. The cell is cut early and its
    slot is empty, except at card phases 1 and 2 (cycle phases 1 and 0), where the fragment enters the slot
    and is cut late on its word 3, so the slot's fate is a header error that only HEADER_LOSSES counts."""
    await granted_run(dut, ((FRAMING_SOP, 1),))


@cocotb.test()
async def sop_word2(dut):
    """A start-of-cell on word 2 of granted data cells at every card phase. At card phase 0 (cycle phase 2)
    the cut is late and the cell is forwarded marked with words 2 and 3 zero. At card phases 1 and 3
    (cycle phases 1 and 3) it is discarded and the slot is empty, and at card phase 2 (cycle phase 0) the
    fragment takes the slot as in fragment_cut_late."""
    await granted_run(dut, ((FRAMING_SOP, 2),))


@cocotb.test()
async def sop_word3(dut):
    """A start-of-cell on word 3 of granted data cells at every card phase: late and forwarded marked at
    card phases 0 and 1 (cycle phases 2 and 1), discarded with the slot empty at card phases 2 and 3
    (cycle phases 0 and 3)."""
    await granted_run(dut, ((FRAMING_SOP, 3),))


@cocotb.test()
async def fragment_cut_late(dut):
    """A start-of-cell on word 2 of granted data cells at card phase 2 (cycle phase 0). Word 2 is in cycle
    4s - 2, so the cell is cut early and discarded. The fragment that the stray start-of-cell opens has its
    word 0 in cycle 4s - 2, enters slot s and is cut late by the next start-of-cell in cycle 4s. Its header
    is payload bytes and fails CRC-16, so the slot's fate is a header error: two framing errors and one header
    loss a fault, no header, payload or empty-slot count, nothing forwarded from the slot, and the served
    cell is lost."""
    env, fates_by_port = await granted_run(dut, ((FRAMING_SOP, 2),), phases=(FRAGMENT_PHASE,))
    ports = [port for port in range(env.nports) if env.pcs[port].phase == FRAGMENT_PHASE]
    counters = await env.read_counters()
    wrong = []
    await read_header_losses(env, counters, wrong)
    for port in ports:
        faults = [injection.slot for injection in env.pcs[port].injected(FRAMING_SOP)]
        idle_answers = sum(1 for answer in env.cards[port].answers if answer.empty)
        expected = {
            "FRAMING_ERRORS": 2 * len(faults),
            "HEADER_LOSSES": len(faults),
            "HEADER_ERRORS": 0,
            "PAYLOAD_ERRORS": 0,
            "EMPTY_SLOTS": idle_answers,
            "MISMATCHES": 0,
        }
        seen = {name: counters[port][name] for name in expected}
        if seen != expected:
            wrong.append(f"port {port} {phase_name(env, port)}: {seen}, expected {expected}")
        fates = [fates_by_port[port][slot][0] for slot in faults]
        if fates != ["header"] * len(faults):
            wrong.append(f"port {port}: slots {faults} have fates {fates} in the receive model, expected header errors")
    if not ports or wrong:
        env.fail(f"slot {env.slot}: ports {ports}: {'; '.join(wrong)}")


@cocotb.test()
async def gap_word1(dut):
    """Valid low on word 1 of granted data cells at every card phase: always early, the cell is discarded
    and its slot is empty."""
    await granted_run(dut, ((FRAMING_GAP, 1),))


@cocotb.test()
async def gap_word2(dut):
    """Valid low on word 2 of granted data cells at every card phase: late and forwarded marked at card
    phase 0 (cycle phase 2), discarded with the slot empty at the others."""
    await granted_run(dut, ((FRAMING_GAP, 2),))


@cocotb.test()
async def gap_word3(dut):
    """Valid low on word 3 of granted data cells at every card phase: late and forwarded marked at card
    phases 0 and 1 (cycle phases 2 and 1), discarded with the slot empty at card phases 2 and 3."""
    await granted_run(dut, ((FRAMING_GAP, 3),))


@cocotb.test()
async def two_cuts_one_cell(dut):
    """Two cuts in one cell: a start-of-cell on words 1 and 3, or a gap on word 2 with a start-of-cell on
    word 3, on alternate groups of four ports, so each form meets every card phase. The first form sends
    the fragment from word 1 into the slot, cut late, at card phase 1 (cycle phase 1); the second is late
    at card phase 0 (cycle phase 2)."""
    env = await start_env(dut)
    first_rx = await read_cells_rx(env)
    give_backlog(env, range(env.nports), env.slot)
    plans = (((FRAMING_SOP, 1), (FRAMING_SOP, 3)), ((FRAMING_GAP, 2), (FRAMING_SOP, 3)))
    tasks = [cocotb.start_soon(place_on_granted(env, port, plans[port // 4 % 2])) for port in range(env.nports)]
    for task in tasks:
        await task
    await finish(env, first_rx, range(env.nports))


@cocotb.test()
async def four_cuts_one_slot(dut):
    """A start-of-cell on words 1, 2 and 3 of one cell at every card phase: the cell and three fragments are
    cut early, the four framing errors the receive link can count in one slot, and the slot is empty."""
    await granted_run(dut, ((FRAMING_SOP, 1), (FRAMING_SOP, 2), (FRAMING_SOP, 3)))


@cocotb.test()
async def cuts_consecutive_slots(dut):
    """A start-of-cell on word 3 of three consecutive cells of every port: late at card phases 0 and 1 (cycle
    phases 2 and 1), early at card phases 2 and 3."""
    await granted_run(dut, ((FRAMING_SOP, 3),), run=3)


@cocotb.test()
async def gaps_consecutive_slots(dut):
    """Valid low on word 2 of three consecutive cells of every port: late at card phase 0 (cycle phase 2),
    early at the others."""
    await granted_run(dut, ((FRAMING_GAP, 2),), run=3)


@cocotb.test()
async def late_cut_idle_cell(dut):
    """Late cuts of idle cells at card phases 0 and 1 (cycle phases 2 and 1): in a slot without a grant, and in a granted slot
    that the card answers idle. Neither is a payload error, and the granted slot is empty."""
    env = await start_env(dut)
    first_rx = await read_cells_rx(env)
    ports = [port for port in range(env.nports) if env.pcs[port].phase in LATE_PHASES]
    for port in ports:
        await place_on_ungranted(env, port, ((FRAMING_GAP, LAST_WORD),))
    give_backlog(env, ports, env.slot)
    for port in ports:
        slot = granted_slot(env, port, env.slot + FAULT_LEAD_SLOTS)
        while slot is None:
            await env.wait_slots(1)
            slot = granted_slot(env, port, env.slot + FAULT_LEAD_SLOTS)
        env.cards[port].idle_answer_slots.add(slot)
        env.pcs[port].schedule(slot, FRAMING_SOP, LAST_WORD)
    await env.wait_slots(FAULT_SPACING_SLOTS)
    for port in ports:
        types = [injection.cell_type for injection in env.pcs[port].injections]
        if types != [crc.CELL_IDLE, crc.CELL_IDLE]:
            env.fail(f"port {port}: faults hit cell types {types}, expected two idle cells")
    await finish(env, first_rx, ports)


@cocotb.test()
async def late_cut_ungranted_data(dut):
    """A data cell sent without a grant and cut late at card phases 0 and 1: it is unexpected, a payload
    error and a framing error, and reaches no output."""
    env = await start_env(dut)
    first_rx = await read_cells_rx(env)
    ports = [port for port in range(env.nports) if env.pcs[port].phase in LATE_PHASES]
    for port in ports:
        await place_on_ungranted(env, port, ((FRAMING_SOP, LAST_WORD),), data_output=(port + 2) % env.nports)
    await env.wait_slots(FAULT_SPACING_SLOTS)
    for port in ports:
        types = [injection.cell_type for injection in env.pcs[port].injections]
        if types != [crc.CELL_DATA]:
            env.fail(f"port {port}: fault hit cell types {types}, expected one data cell")
    await finish(env, first_rx, ports)


@cocotb.test()
async def late_cut_written_off(dut):
    """Late cuts of cells whose grant is written off, at card phases 0 and 1: a granted data cell with a
    header bit error (a header error fate, counted as a framing error and never as a header error), and a
    data cell answered one slot late, which mismatches the grant of the slot it lands in."""
    env = await start_env(dut)
    first_rx = await read_cells_rx(env)
    ports = [port for port in range(env.nports) if env.pcs[port].phase in LATE_PHASES]
    give_backlog(env, ports, env.slot)
    tasks = [cocotb.start_soon(place_on_granted(env, port, ((HEADER_BIT, None), (FRAMING_GAP, LAST_WORD)), count=1))
             for port in ports]
    for task in tasks:
        await task

    # Cut the late answer in the slot it lands in
    def cut_late_answers(slot):
        for port in ports:
            for late_slot in env.cards[port].late_pending:
                if late_slot > slot and not env.pcs[port].injected(first_slot=late_slot, last_slot=late_slot):
                    env.pcs[port].schedule(late_slot, FRAMING_SOP, LAST_WORD)

    env.slot_hooks.append(cut_late_answers)
    for port in ports:
        env.cards[port].late_next.append((1, None))
    await env.wait_slots(FAULT_SPACING_SLOTS)
    env.slot_hooks.remove(cut_late_answers)
    for port in ports:
        late = [answer for answer in env.cards[port].answers if answer.late_by]
        if len(late) != 1 or len(env.pcs[port].injected(FRAMING_SOP)) != 1:
            env.fail(f"port {port}: {len(late)} late answers and {env.pcs[port].injected(FRAMING_SOP)} cuts, expected one of each")
    await finish(env, first_rx, ports)


@cocotb.test()
async def late_cut_at_fence_change(dut):
    """With degrade threshold 1 and fence-on-degrade set, a payload error makes the ports at card phases 0 and 1
    DEGRADED at a window end B. Late cuts (valid low on word 3) then hit the cells of slots B + 1,024 - 3 to
    B + 1,024 + 2, so the window that ends at B + 1,024 sends each of those ports to DOWN. The cells up to
    that boundary are forwarded with the degraded, PCS and CRC marks; the later ones are fenced and still
    count as payload and framing errors."""
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")))
    env.set_watchdog(4 * (3 * WINDOW_PLACES + WATCHDOG_SLOTS))
    await env.start()
    for card in env.cards:
        card.downlink_log = {}
    await env.bring_up(registers={"WINDOW": window_register(1, 0), "FENCE_CTRL": 1})
    up_slot = env.slot
    first_rx = await read_cells_rx(env)
    ports = [port for port in range(env.nports) if env.pcs[port].phase in LATE_PHASES]

    # Keep the ports busy across two windows
    rates = np.zeros((env.nports, env.nports, 2))
    for port in ports:
        rates[port, (port + 1) % env.nports, 0] = 1.0
    give_backlog(env, ports, env.slot)
    env.set_load(rates, env.slot + 1, env.slot + 2 * WINDOW_PLACES + FENCE_CUT_AFTER_SLOTS)
    for port in ports:
        await place_on_granted(env, port, ((PAYLOAD_BIT, None),), count=1)
    degraded = await wait_states(env, {port: up_slot for port in ports}, crc.FENCE_DEGRADED)
    env.log.info(f"slot {env.slot}: DEGRADED from tx slots {degraded}")

    # Cut cells on both sides of the next window end
    for port in ports:
        boundary = degraded[port] + WINDOW_PLACES
        for slot in range(boundary - FENCE_CUT_BEFORE_SLOTS, boundary + FENCE_CUT_AFTER_SLOTS):
            env.pcs[port].schedule(slot, FRAMING_GAP, LAST_WORD)
    down = await wait_states(env, degraded, crc.FENCE_DOWN)
    env.log.info(f"slot {env.slot}: DOWN from tx slots {down}")
    late = {port: down[port] - degraded[port] for port in ports if down[port] != degraded[port] + WINDOW_PLACES}
    if late:
        env.fail(f"slot {env.slot}: DOWN a window length after DEGRADED expected, seen {late} slots later")
    await wait_states(env, down, crc.FENCE_UP)
    env.stop_load(env.slot)
    fates_by_port = await finish(env, first_rx, ports, fence=False)

    # Check that cut cells fell on both sides of the change
    for port in ports:
        cut = [fates_by_port[port].get(slot) for slot in range(down[port] - FENCE_CUT_BEFORE_SLOTS, down[port] + FENCE_CUT_AFTER_SLOTS)]
        sides = {entry[0] for entry in cut if entry is not None and entry[1].late}
        if not {"forwarded", "fenced"} <= sides:
            env.fail(f"port {port}: late cut cells around slot {down[port]} had fates {sides}, expected forwarded and fenced")


def check_link_cuts(env, ports):
    """Each link cut of `ports` was cut before or after its slot began as its word's cycle says: a cut in cycle
    4s or later is late and takes slot s, an earlier one discards the cell."""
    for port in ports:
        pcs = env.pcs[port]
        taken, _ = pcs.framing_outcome()
        for injection in pcs.injected(LINK_CUT):
            late = pcs.word_cycle(injection.slot, injection.detail) >= crc.CELL_WORDS * injection.slot
            frame = taken.get(injection.slot)
            modelled = frame is not None and frame.by_link and frame.late
            if modelled != late:
                env.fail(f"port {port} slot {injection.slot}: link cut on word {injection.detail} is "
                         f"{'late' if late else 'early'} by its cycle, the PCS model takes {frame}")


async def link_cut_run(dut, word, run=1):
    """Backlog on every port and pcs_rx_link_up low in the cycle of `word` of granted data cells, `run`
    consecutive cells at a time."""
    env, fates_by_port = await granted_run(dut, ((LINK_CUT, word),), run=run)
    check_link_cuts(env, range(env.nports))
    return env, fates_by_port


@cocotb.test()
async def link_cut_word1(dut):
    """pcs_rx_link_up low in the cycle of word 1 of granted data cells at every card phase. The cell is
    discarded with no framing error, its slot is empty and CELLS_RX does not count it. At card phase 0 word 1
    is in cycle 4s - 1, so the port is also DOWN from tx slot s and RESYNC from s + 2."""
    await link_cut_run(dut, 1)


@cocotb.test()
async def link_cut_word2(dut):
    """pcs_rx_link_up low in the cycle of word 2 of granted data cells at every card phase. At card phase 0
    (cycle 4s) the cut is late: the cell takes its slot and is forwarded with words 2 and 3 zero and the CRC
    and PCS marks, and counts in CELLS_RX and PAYLOAD_ERRORS but not in FRAMING_ERRORS. At card phase 1 word 2
    is in cycle 4s - 1, which also takes the port DOWN, and at card phases 2 and 3 the cell is discarded."""
    await link_cut_run(dut, 2)


@cocotb.test()
async def link_cut_word3(dut):
    """pcs_rx_link_up low in the cycle of word 3 of granted data cells at every card phase: late and
    forwarded marked at card phases 0 and 1, in cycle 4s - 1 at card phase 2 (discarded and DOWN), and
    discarded at card phase 3."""
    await link_cut_run(dut, 3)


@cocotb.test()
async def link_cuts_consecutive_word1(dut):
    """pcs_rx_link_up low on word 1 of three consecutive granted cells at every card phase. At card phases 1
    to 3 each cell is discarded before its slot, so the run of lost headers reaches three and the port is
    DOWN from the slot of the third cell, then RESYNC two slots later on the next two whole cells. At card
    phase 0 the drop is in cycle 4s - 1, so the port is DOWN from the slot of the first cell and RESYNC from
    the fourth slot after it. No cut counts in FRAMING_ERRORS."""
    await link_cut_run(dut, 1, run=3)


@cocotb.test()
async def link_cuts_consecutive_word3(dut):
    """pcs_rx_link_up low on word 3 of three consecutive granted cells at every card phase: forwarded marked
    and UP throughout at card phases 0 and 1, DOWN from the first cell's slot at card phase 2 (cycle
    4s - 1) and from the third cell's slot at card phase 3 (a run of three discarded cells)."""
    await link_cut_run(dut, 3, run=3)


@cocotb.test()
async def link_cuts_late_header_errors(dut):
    """A header bit error and pcs_rx_link_up low on word 3 of three consecutive granted data cells at card
    phases 0 and 1, where word 3 comes after the slot has begun. Each cell takes its slot as a header error
    that only HEADER_LOSSES counts (not HEADER_ERRORS, FRAMING_ERRORS or PAYLOAD_ERRORS), and the three make a
    run of lost headers, so the port is DOWN from the slot of the third and RESYNC two slots later."""
    env, _ = await granted_run(dut, ((HEADER_BIT, None), (LINK_CUT, LAST_WORD)), run=3, phases=LATE_PHASES)
    check_link_cuts(env, range(env.nports))


@cocotb.test()
async def link_cut_fragment(dut):
    """A start-of-cell on word 1 and pcs_rx_link_up low on word 3 of granted data cells at every card phase,
    so the link cuts the fragment that the stray start-of-cell opens. The cell counts one framing error and
    the fragment none. At card phase 1 the drop is in cycle 4s, so the fragment takes the slot with payload
    bytes for a header: a header error fate that counts in HEADER_LOSSES and in no error counter. At card
    phases 0 and 3 the fragment is discarded, and at card phase 2 the drop is in cycle 4s - 1 and takes the
    port DOWN as well."""
    await granted_run(dut, ((FRAMING_SOP, 1), (LINK_CUT, LAST_WORD)))


@cocotb.test()
async def link_cut_pcs_flags(dut):
    """PCS flags on cells cut by pcs_rx_link_up low, on every port. A cell cut late at card phase 0 or 1
    counts in PCS_ERRORS when a word before the cut is flagged, and not when only the word under the drop is.
    A cell cut before its slot at card phases 1 to 3, with a flag on word 0 (a PCS header error) or on a
    later word, counts in no error counter. FRAMING_ERRORS stays zero."""
    env = await start_env(dut)
    first_rx = await read_cells_rx(env)

    # Place each plan of its card phase on every port in turn
    async def place_all(port):
        placed = []
        for phase, flag, cut in LINK_PCS_PLANS:
            if phase != env.pcs[port].phase:
                continue
            give_backlog(env, [port], env.slot)
            flag_fault = (PCS_HEADER, None) if flag == 0 else (PCS_PAYLOAD, flag)
            slots = await place_on_granted(env, port, (flag_fault, (LINK_CUT, cut)), count=LINK_PCS_REPEATS)
            placed += [(slot, flag, cut) for slot in slots]
        return placed

    tasks = {port: cocotb.start_soon(place_all(port)) for port in range(env.nports)}
    placed = {port: await task for port, task in tasks.items()}
    await finish(env, first_rx, range(env.nports))
    check_link_cuts(env, range(env.nports))

    # Compare the error counters with the rule for a cut at each word's cycle
    counters = await env.read_counters(names=("PCS_ERRORS", "PAYLOAD_ERRORS", "FRAMING_ERRORS", "HEADER_ERRORS"))
    wrong = []
    for port, plans in placed.items():
        pcs = env.pcs[port]
        late = [(flag, cut) for slot, flag, cut in plans if pcs.word_cycle(slot, cut) >= crc.CELL_WORDS * slot]
        expected = {
            "PCS_ERRORS": sum(1 for flag, cut in late if flag < cut),
            "PAYLOAD_ERRORS": len(late),
            "FRAMING_ERRORS": 0,
            "HEADER_ERRORS": 0,
        }
        if counters[port] != expected:
            wrong.append(f"port {port} {phase_name(env, port)}: plans (slot, flag, cut) {plans}, counters "
                         f"{counters[port]}, expected {expected}")
        env.log.info(f"port {port} {phase_name(env, port)}: {len(plans)} cut cells, {len(late)} late, counters {counters[port]}")
    if wrong:
        env.fail("; ".join(wrong))


LINK_CUT_CASES = [
    "link_cut_word1",
    "link_cut_word2",
    "link_cut_word3",
    "link_cuts_consecutive_word1",
    "link_cuts_consecutive_word3",
    "link_cuts_late_header_errors",
    "link_cut_fragment",
    "link_cut_pcs_flags",
]


@pytest.mark.parametrize(
    ("nports", "testcase"),
    cases(
        [
            "sop_word1",
            "sop_word2",
            "sop_word3",
            "fragment_cut_late",
            "gap_word1",
            "gap_word2",
            "gap_word3",
            "two_cuts_one_cell",
            "four_cuts_one_slot",
            "cuts_consecutive_slots",
            "gaps_consecutive_slots",
            "late_cut_idle_cell",
            "late_cut_ungranted_data",
            "late_cut_written_off",
            "late_cut_at_fence_change",
        ]
        + LINK_CUT_CASES,
        tuple((32, testcase) for testcase in LINK_CUT_CASES),
    ),
)
def test_top_framing(nports, testcase):
    run_top(__file__, nports, testcase)
