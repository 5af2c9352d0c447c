"""Unit tests of chx_link_rx: every output in every cycle against the reference model.

Each test builds a pin stream, runs it from reset and compares rx_xbar_word, the slot-held outputs, the
payload verdict and the event pulses with the reference model in dv/model/link_rx_model.py, then checks
the point of the test directly (counts, slots, flags) from the stream it built.
"""

import itertools
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model.cell_format import (
    CELL_DATA,
    CELL_IDLE,
    CELL_WORDS,
    PAYLOAD_DATA_BYTES,
    UP_FIELDS,
    build_cell,
    cell_words,
    data_payload,
    flip_bit,
    pack_fields,
)
from model.link_rx_model import (
    EV_CELL,
    EV_FRAMING,
    EV_HEADER,
    EV_PAYLOAD,
    EV_PCS,
    LINK_DEGRADED,
    LINK_FRAMING_LOST,
    LINK_HEADER_LOST,
    LINK_UP,
    LINK_WINDOW_BAD,
    LINK_WINDOW_GOOD,
    PAYLOAD_CRC_ERROR,
    PAYLOAD_PCS_ERROR,
    RX_CELL_HEADER_OK,
    RX_CELL_PRESENT,
    WINDOW_CELLS,
    LinkRxModel,
    PinStream,
)
from tb.packing import pack_cfg

# Cases on which the RTL disagrees with the specification today: name -> reason. The cocotb test of each
# is skipped unless KNOWN_ISSUE_ENV names it, and test_link_rx_known_issue runs it on its own without
# failing CI.
KNOWN_ISSUES = {}
KNOWN_ISSUE_ENV = "CHX_LINK_RX_KNOWN_ISSUE"
CLOCK_PERIOD_NS = 2
RESET_CYCLES = 3
WATCHDOG_MARGIN = 64
MAX_REPORTED = 8
LOST_HEADER_RUN = 3
PORT = 0
OUTPUTS = [
    "rx_xbar_word",
    "rx_slot_cell",
    "rx_track_report_a",
    "rx_track_report_b",
    "rx_credit_freed_valid",
    "rx_credit_freed",
    "rx_fence_link",
    "rx_xbar_payload",
    "rx_csr_events",
]



def random_header(rng, cell_type=None):
    """Random uplink header value with a legal type unless one is given."""
    return pack_fields(UP_FIELDS, {
        "type": rng.randrange(2) if cell_type is None else cell_type,
        "dest": rng.randrange(32),
        "cls": rng.randrange(2),
        "stamp": rng.randrange(256),
        "report_a": rng.getrandbits(31),
        "report_b": rng.getrandbits(31),
        "freed_1": rng.getrandbits(16),
        "freed_0": rng.getrandbits(16),
    })


def random_data_cell(rng, fields=None):
    """Data cell with random header fields and payload and correct CRCs."""
    if fields is None:
        fields = random_header(rng, CELL_DATA)
    return build_cell(fields, data_payload(rng.randbytes(PAYLOAD_DATA_BYTES)))


def slot_of(start):
    """Crossbar slot of a cell whose word 0 is on the pins in cycle `start`: ceil((start + 2) / 4)."""
    return (start + 5) // 4


def bit(value, position):
    return (value >> position) & 1


async def watchdog(dut, cycles, name):
    """Fail the test when it is still running after `cycles` clock cycles."""
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    raise AssertionError(f"{name}: watchdog expired after {cycles} cycles")


def start_clock(dut, name, cycles):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
    return cocotb.start_soon(watchdog(dut, cycles + WATCHDOG_MARGIN, name))


def drive_idle(dut):
    dut.slot_phase.value = 0
    dut.pcs_rx_valid.value = 0
    dut.pcs_rx_sop.value = 0
    dut.pcs_rx_error.value = 0
    dut.pcs_rx_link_up.value = 0
    dut.pcs_rx_data.value = 0


async def hold_reset(dut, cycles=RESET_CYCLES, check_outputs=True):
    """Assert rst_n now for `cycles` cycles with idle pins; every output must read zero meanwhile.

    Called before the first clock edge, so no edge samples the random initial state out of reset."""
    dut.rst_n.value = 0
    drive_idle(dut)
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        if check_outputs:
            for name in OUTPUTS:
                value = int(getattr(dut, name).value)
                assert value == 0, f"reset cycle {cycle} port {PORT}: {name} = {value:#x}, expected 0 in reset"


def describe(name, value):
    if name == "rx_slot_cell":
        return (
            f"{value:#x} (present {bit(value, RX_CELL_PRESENT)} header_ok {bit(value, RX_CELL_HEADER_OK)} "
            f"type {(value >> 14) & 3} dest {(value >> 9) & 31} class {(value >> 8) & 1} stamp {value & 255})"
        )
    if name == "rx_fence_link":
        return f"{value:#09b} (link_up good_header framing_lost header_lost degraded window_bad window_good)"
    if name == "rx_csr_events":
        return f"{value:#07b} (cell header framing payload pcs)"
    if name == "rx_xbar_payload":
        return f"{value:#04b} (crc pcs)"
    return f"{value:#x}"


async def run_stream(dut, stream, name, degrade_threshold=64, clear_threshold=8):
    """Drive `stream` from cycle 0 (the first cycle out of reset) and compare every output every cycle.

    Returns the model and the observed outputs per cycle."""
    model = LinkRxModel(stream, degrade_threshold, clear_threshold)
    dut.cfg.value = pack_cfg({"degrade_threshold": degrade_threshold, "clear_threshold": clear_threshold})
    handles = [getattr(dut, output) for output in OUTPUTS]
    observed = []
    mismatches = []
    for cycle in range(stream.cycles):
        await FallingEdge(dut.clk)
        if cycle == 0:
            dut.rst_n.value = 1
        dut.slot_phase.value = cycle % 4
        dut.pcs_rx_valid.value = stream.valid[cycle]
        dut.pcs_rx_sop.value = stream.sop[cycle]
        dut.pcs_rx_error.value = stream.error[cycle]
        dut.pcs_rx_link_up.value = stream.link_up[cycle]
        dut.pcs_rx_data.value = stream.data[cycle]
        values = [int(handle.value) for handle in handles]
        observed.append(dict(zip(OUTPUTS, values)))
        expected = model.expected_at(cycle)
        for output, value in zip(OUTPUTS, values):
            if value != expected[output] and len(mismatches) < MAX_REPORTED:
                mismatches.append(
                    f"cycle {cycle} slot {cycle // 4} phase {cycle % 4} port {PORT} {output}: "
                    f"expected {describe(output, expected[output])}, got {describe(output, value)}"
                )
        if cycle % 4096 == 4095:
            dut._log.info(f"{name}: {cycle + 1} of {stream.cycles} cycles, {len(mismatches)} mismatches")
    if mismatches:
        raise AssertionError(f"{name}: outputs differ from the model\n  " + "\n  ".join(mismatches))
    dut._log.info(f"{name}: {stream.cycles} cycles match the model")
    return model, observed


def events_in(observed, position):
    """Slots (of the cell, one before the pulse) whose event pulse has bit `position` set."""
    return [cycle // 4 - 1 for cycle, values in enumerate(observed) if bit(values["rx_csr_events"], position)]


def slot_values(observed, slot, output):
    return observed[4 * slot][output]


def back_to_back(stream, rng, first, count):
    """Put `count` random data cells back to back from cycle `first`; returns their (start, cell) list."""
    placed = []
    for index in range(count):
        start = first + 4 * index
        cell = random_data_cell(rng)
        stream.put_cell(start, cell)
        placed.append((start, cell))
    return placed


@cocotb.test()
async def crc_random_cells(dut):
    """CRC-16 and CRC-32 verdicts on random cells at all four phases agree with crc_hqx and zlib.crc32."""
    rng = random.Random(11)
    cells_per_phase = 48
    cycles = 4 * (4 * (cells_per_phase + 4)) + 64
    watch = start_clock(dut, "crc_random_cells", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    expected_header_errors = 0
    expected_crc_errors = 0
    first = 8
    for phase in range(4):
        start = first + phase
        for index in range(cells_per_phase):
            kind = rng.randrange(6)
            cell = random_data_cell(rng) if kind else build_cell(random_header(rng, CELL_IDLE))
            corrupt = rng.randrange(3)
            if corrupt == 1:
                cell = flip_bit(cell, rng.randrange(16 * 8))
                expected_header_errors += 1
            elif corrupt == 2:
                cell = flip_bit(cell, rng.randrange(16 * 8, 256 * 8))
                expected_crc_errors += int(kind != 0)
            stream.put_cell(start, cell)
            start += 4
        first = start + 16 - ((start + 16) % 4)
    assert first <= cycles - 16
    model, observed = await run_stream(dut, stream, "crc_random_cells")
    header_errors = len(events_in(observed, EV_HEADER))
    crc_errors = sum(bit(values["rx_xbar_payload"], PAYLOAD_CRC_ERROR) for values in observed[::4])
    assert header_errors == expected_header_errors, (
        f"port {PORT}: {header_errors} header errors, expected {expected_header_errors}")
    assert crc_errors == expected_crc_errors, f"port {PORT}: {crc_errors} CRC-32 errors, expected {expected_crc_errors}"
    assert len(events_in(observed, EV_CELL)) == 4 * cells_per_phase
    watch.cancel()


@cocotb.test()
async def alignment_all_phases(dut):
    """Word k of a cell starting in cycle c is on rx_xbar_word in cycle 4 ceil((c + 2) / 4) + k, at every
    phase, back to back, and across phase changes after gaps."""
    rng = random.Random(12)
    cycles = 640
    watch = start_clock(dut, "alignment_all_phases", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    placed = []
    start = 6
    for phase_step in (0, 1, 1, 1, 1, 3, 2, 2, 3, 1):
        start += phase_step
        placed += back_to_back(stream, rng, start, 8)
        start = placed[-1][0] + 4 + 4
    assert start < cycles - 16
    model, observed = await run_stream(dut, stream, "alignment_all_phases")
    phases_seen = set()
    for start, cell in placed:
        slot = slot_of(start)
        phases_seen.add(start % 4)
        for index, word in enumerate(cell_words(cell)):
            got = observed[4 * slot + index]["rx_xbar_word"]
            assert got == word, (
                f"slot {slot} port {PORT}: word {index} of the cell starting in cycle {start} "
                f"is {got:#x}, expected {word:#x}")
    assert phases_seen == {0, 1, 2, 3}, f"phases covered {sorted(phases_seen)}"
    watch.cancel()


@cocotb.test()
async def framing_errors(dut):
    """Start-of-cell inside a cell and valid gaps at every word position and phase discard the cell
    (or zero its late words), pulse framing_error once, and a missing start-of-cell raises framing_lost
    after two slots."""
    rng = random.Random(13)
    cycles = 1400
    watch = start_clock(dut, "framing_errors", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    injected = []
    start = 8
    for phase in range(4):
        for position in (1, 2, 3):
            for kind in ("sop_inside", "valid_gap"):
                base = start - (start % 4) + phase + 8
                placed = back_to_back(stream, rng, base, 2)
                cut_start = placed[-1][0] + 4
                cut_cell = random_data_cell(rng)
                stream.put_cell(cut_start, cut_cell, words=position)
                injected.append((cut_start + position, kind, cut_start, cut_cell))
                if kind == "sop_inside":
                    restart = cut_start + position
                else:
                    restart = cut_start + position + 1 + rng.randrange(3)
                placed = back_to_back(stream, rng, restart, 2)
                start = placed[-1][0] + 4
    # Stop sending: framing_lost two slots after the last cell
    last_start = start - (start % 4) + 8
    back_to_back(stream, rng, last_start, 4)
    last_cell_slot = slot_of(last_start + 12)
    assert last_cell_slot * 4 + 40 < cycles
    model, observed = await run_stream(dut, stream, "framing_errors")
    framing_slots = events_in(observed, EV_FRAMING)
    expected_slots = [cycle // 4 for cycle, _, _, _ in injected]
    assert framing_slots == expected_slots, (
        f"port {PORT}: framing_error pulses for slots {framing_slots}, expected {expected_slots}")
    late_cuts = 0
    for cut_cycle, kind, cut_start, cut_cell in injected:
        slot = slot_of(cut_start)
        words = cell_words(cut_cell)
        got = [observed[4 * slot + k]["rx_xbar_word"] for k in range(4)]
        if cut_cycle >= 4 * slot:
            # Cut after the slot began: words before the cut pass, later words are zero, both marks set
            late_cuts += 1
            position = cut_cycle - cut_start
            expected = [words[k] if k < position else 0 for k in range(4)]
            assert got == expected, f"slot {slot} port {PORT}: {kind} at word {position}, words differ from the cut"
            verdict = slot_values(observed, slot + 1, "rx_xbar_payload")
            assert verdict == 0b11, f"slot {slot} port {PORT}: {kind} at word {position}, verdict {verdict:#04b}"
        else:
            assert got[0] != words[0], f"slot {slot} port {PORT}: {kind} cell discarded before its slot was forwarded"
    # Late cuts: word 3 at phase 1, words 2 and 3 at phase 2, for both kinds
    assert late_cuts == 6, f"{late_cuts} cuts after the slot began, expected 6"
    # The gaps between the cases above also last two slots; check the final stop
    last_slot = len(observed) // 4
    lost_slots = [
        s for s in range(last_cell_slot - 3, last_slot)
        if bit(slot_values(observed, s, "rx_fence_link"), LINK_FRAMING_LOST)
    ]
    first_lost = last_cell_slot + 2
    assert lost_slots == list(range(first_lost, last_slot)), (
        f"port {PORT}: framing_lost in slots {lost_slots} after the last cell in slot {last_cell_slot}, "
        f"expected from slot {first_lost}")
    watch.cancel()


@cocotb.test()
async def stray_start_of_cell(dut):
    """A stray start-of-cell on word 2 cuts its cell and opens a two-word fragment that the next cell's
    start-of-cell cuts: two framing errors at every phase and no header error. Only a fragment at phase 2
    has entered its slot before the cut, and it leaves with its late words zeroed. A run of one-word
    fragments ends four in one slot, and each gets its own framing pulse."""
    rng = random.Random(21)
    cycles = 700
    watch = start_clock(dut, "stray_start_of_cell", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    expected_errors = 0
    fragments = []
    start = 8
    # Stray start-of-cell on word 2 at each phase
    for phase in range(4):
        base = start - (start % 4) + phase + 8
        placed = back_to_back(stream, rng, base, 2)
        cut_start = placed[-1][0] + 4
        stream.put_cell(cut_start, random_data_cell(rng))
        stream.sop[cut_start + 2] = 1
        fragments.append(cut_start + 2)
        expected_errors += 2
        placed = back_to_back(stream, rng, cut_start + 4, 3)
        start = placed[-1][0] + 4
    # Five one-word fragments in a row, cut at phases 0 to 3 and the next phase 0, then clean cells
    base = start - (start % 4) + 7
    for offset in range(5):
        stream.put_cell(base + offset, random_data_cell(rng), words=1)
    expected_errors += 5
    placed = back_to_back(stream, rng, base + 5, 4)
    assert placed[-1][0] + 40 < cycles
    model, observed = await run_stream(dut, stream, "stray_start_of_cell")
    assert len(model.framing_cycles) == expected_errors, (
        f"model finds {len(model.framing_cycles)} framing errors, the stream holds {expected_errors}")
    pulses = [cycle for cycle, values in enumerate(observed) if bit(values["rx_csr_events"], EV_FRAMING)]
    assert len(pulses) == expected_errors, (
        f"port {PORT}: {len(pulses)} framing pulses, expected {expected_errors}")
    per_slot = {}
    for cycle in pulses:
        per_slot[cycle // 4] = per_slot.get(cycle // 4, 0) + 1
    assert max(per_slot.values()) == 4, f"port {PORT}: framing pulses per slot {per_slot}, expected a slot with four"
    header_events = events_in(observed, EV_HEADER)
    assert header_events == [], f"port {PORT}: header errors in slots {header_events} from fragments"
    entered = sorted(cell.start for cell in model.presented.values() if cell.start in fragments)
    late = [fragment_start for fragment_start in fragments if fragment_start % 4 == 2]
    assert entered == late, f"port {PORT}: fragments from cycles {entered} entered a slot, expected {late}"
    watch.cancel()


@cocotb.test()
async def late_cut_forms(dut):
    """A stray start-of-cell or a valid gap on word 2 or 3, at every start phase, on a data cell, an idle
    cell and a cell with a bad header. Only words 2 and 3 of a cell started at phase 2 and word 3 of one
    started at phase 1 are cut after the slot began: that cell is still presented with its own header, so
    the slot gets one fate, its words from the cut on are zero, a good data cell carries both marks and a
    payload error, and no cut counts a header error. Every earlier cut discards the cell. A stray
    start-of-cell on word 2 of a cell started at phase 0 opens a fragment at phase 2 that enters the same
    slot and is cut late in turn, so that slot is presented with the fragment's header. A start phase is
    the phase of the cycle that carries word 0, so start phase 2 is a card at phase 0."""
    rng = random.Random(23)
    cycles = 1800
    watch = start_clock(dut, "late_cut_forms", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    cases = []
    start = 8

    # Place each form between clean cells at the same phase
    for phase in range(4):
        for cut_word in (2, 3):
            for kind in ("stray_sop", "valid_gap"):
                for content in ("data", "idle", "bad_header"):
                    base = start - (start % 4) + phase + 8
                    placed = back_to_back(stream, rng, base, 2)
                    cut_start = placed[-1][0] + 4
                    if content == "data":
                        cell = random_data_cell(rng)
                    elif content == "idle":
                        cell = build_cell(random_header(rng, CELL_IDLE))
                    else:
                        cell = flip_bit(random_data_cell(rng), rng.randrange(8 * 14))
                    if kind == "stray_sop":
                        stream.put_cell(cut_start, cell)
                        stream.sop[cut_start + cut_word] = 1
                    else:
                        stream.put_cell(cut_start, cell, words=cut_word)
                    cases.append((cut_start, cut_word, kind, content, cell))
                    placed = back_to_back(stream, rng, cut_start + 4, 2)
                    start = placed[-1][0] + 4
    assert start + 40 < cycles
    model, observed = await run_stream(dut, stream, "late_cut_forms")

    # Check each form at its slot
    late = []
    fragment_entries = []
    for cut_start, cut_word, kind, content, cell in cases:
        slot = slot_of(cut_start)
        where = (f"slot {slot} port {PORT}: {kind} on word {cut_word} of a {content} cell "
                 f"started at phase {cut_start % 4}")
        words = cell_words(cell)
        got = [observed[4 * slot + k]["rx_xbar_word"] for k in range(4)]
        slot_cell = slot_values(observed, slot, "rx_slot_cell")
        events = observed[4 * (slot + 1)]["rx_csr_events"]
        verdict = slot_values(observed, slot + 1, "rx_xbar_payload")
        assert not bit(events, EV_HEADER), f"{where}: header error counted"
        if cut_start + cut_word >= 4 * slot:
            late.append((cut_start % 4, cut_word))
            good_data = content == "data"
            assert bit(slot_cell, RX_CELL_PRESENT), f"{where}: cell not presented, the slot has no fate"
            assert bit(slot_cell, RX_CELL_HEADER_OK) == int(content != "bad_header"), (
                f"{where}: {describe('rx_slot_cell', slot_cell)}")
            expected = [words[k] if k < cut_word else 0 for k in range(4)]
            assert got == expected, f"{where}: words differ from the cut"
            assert verdict == (0b11 if good_data else 0), f"{where}: verdict {verdict:#04b}"
            assert bit(events, EV_PAYLOAD) == int(good_data), f"{where}: events {describe('rx_csr_events', events)}"
            assert bit(events, EV_FRAMING), f"{where}: no framing error"
        elif kind == "stray_sop" and slot_of(cut_start + cut_word) == slot and cut_start + 4 >= 4 * slot:
            # The next cell cuts the fragment after the slot began, so the fragment stands in the slot
            fragment_entries.append(cut_start % 4)
            assert got[0] == words[cut_word], f"{where}: slot does not carry the fragment"
            assert bit(slot_cell, RX_CELL_PRESENT), f"{where}: fragment not presented"
            assert not bit(events, EV_PAYLOAD) or bit(slot_cell, RX_CELL_HEADER_OK), (
                f"{where}: payload error on a bad header")
        else:
            assert not bit(slot_cell, RX_CELL_PRESENT), (
                f"{where}: discarded cell presented as {describe('rx_slot_cell', slot_cell)}")
            assert got == [0, 0, 0, 0], f"{where}: words of a discarded cell reached the crossbar"
    expected_late = sorted((phase, word) for phase, word in ((2, 2), (2, 3), (1, 3)) for _ in range(6))
    assert sorted(late) == expected_late, (
        f"port {PORT}: late cuts {sorted(set(late))}, expected word 3 at phase 1 and words 2 and 3 at phase 2")
    assert fragment_entries == [0] * 3, (
        f"port {PORT}: fragments entered after cuts of cells started at phases {fragment_entries}")
    dut._log.info(f"late_cut_forms: {len(cases)} forms, {len(late)} cut after the slot began")
    watch.cancel()


@cocotb.test()
async def pcs_flag_on_cut_cell(dut):
    """A PCS flag on a word before a cut, at every start phase, for a valid gap or a stray start-of-cell on
    word 2 or 3 of a data cell. A cell cut after its slot began still takes the slot, and a PCS flag on one of
    the words it delivered is a flag at the receive pins, so the cell counts one PCS error (PCS_ERRORS:
    cells with at least one word flagged by the PCS); a flag on word 0 also makes its header bad, which a
    late cut never counts as a header error. A cell cut earlier is discarded and counts nothing, and the
    fragment that a stray start-of-cell on word 2 at start phase 0 sends into the slot carries no flag. The
    marks the fabric puts on a late cell are not PCS flags, so the same cuts without a flag count none."""
    rng = random.Random(24)
    cycles = 2400
    watch = start_clock(dut, "pcs_flag_on_cut_cell", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    cases = []
    start = 8
    for phase in range(4):
        for cut_word in (2, 3):
            for kind in ("valid_gap", "stray_sop"):
                for flagged in (None, *range(cut_word)):
                    base = start - (start % 4) + phase + 8
                    placed = back_to_back(stream, rng, base, 2)
                    cut_start = placed[-1][0] + 4
                    pcs = tuple(int(word == flagged) for word in range(4))
                    cell = random_data_cell(rng)
                    if kind == "stray_sop":
                        stream.put_cell(cut_start, cell, pcs=pcs)
                        stream.sop[cut_start + cut_word] = 1
                    else:
                        stream.put_cell(cut_start, cell, pcs=pcs, words=cut_word)
                    cases.append((cut_start, cut_word, kind, flagged))
                    placed = back_to_back(stream, rng, cut_start + 4, 2)
                    start = placed[-1][0] + 4
    assert start + 40 < cycles
    model, observed = await run_stream(dut, stream, "pcs_flag_on_cut_cell")
    late_flagged = 0
    for cut_start, cut_word, kind, flagged in cases:
        slot = slot_of(cut_start)
        where = (f"slot {slot} port {PORT}: {kind} on word {cut_word} of a data cell started at phase "
                 f"{cut_start % 4}, PCS flag on word {flagged}")
        events = observed[4 * (slot + 1)]["rx_csr_events"]
        late = cut_start + cut_word >= 4 * slot
        # A stray start-of-cell on word 2 at start phase 0 opens a fragment that takes the same slot, cut late
        fragment = kind == "stray_sop" and slot_of(cut_start + cut_word) == slot and cut_start + 4 >= 4 * slot
        late_flagged += int(late and flagged is not None)
        assert bit(events, EV_CELL) == int(late or fragment), f"{where}: events {describe('rx_csr_events', events)}"
        assert not bit(events, EV_HEADER), f"{where}: header error counted for a cut cell"
        want_pcs = int(late and flagged is not None)
        assert bit(events, EV_PCS) == want_pcs, (
            f"{where}: pcs_error {bit(events, EV_PCS)}, expected {want_pcs} "
            f"({'a flagged word reached the slot' if want_pcs else 'no flagged word reached a slot'})")
    # Late cuts: word 2 at start phase 2 (two words to flag), word 3 at start phases 1 and 2 (three)
    assert late_flagged == 2 * 2 + 2 * 2 * 3, f"{late_flagged} late cuts with a flag"
    watch.cancel()


@cocotb.test()
async def pcs_flag_late_cut_neighbours(dut):
    """A cell cut late at card phase 0 or 1, with a PCS flag on word 0, 1 or 2 or none, between a cell
    flagged on word 3 and a cell flagged on words 1 to 3. The cut cell counts a PCS error only for its own
    flag: the flag of the cell before never carries over, and at card phase 1 the next cell's words arrive
    before the slot ends and do not count for it."""
    rng = random.Random(26)
    cycles = 1600
    watch = start_clock(dut, "pcs_flag_late_cut_neighbours", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    cases = []
    slot = 3
    for phase, cut_word in ((0, 2), (0, 3), (1, 3)):
        for kind in ("valid_gap", "stray_sop"):
            for flagged in (None, *range(cut_word)):
                start = 4 * slot - 2 - phase
                stream.put_cell(start - 4, random_data_cell(rng), pcs=(0, 0, 0, 1))
                pcs = tuple(int(word == flagged) for word in range(4))
                if kind == "stray_sop":
                    stream.put_cell(start, random_data_cell(rng), pcs=pcs)
                    stream.sop[start + cut_word] = 1
                else:
                    stream.put_cell(start, random_data_cell(rng), pcs=pcs, words=cut_word)
                stream.put_cell(start + 4, random_data_cell(rng), pcs=(0, 1, 1, 1))
                cases.append((slot, phase, cut_word, kind, flagged))
                slot += 5
    assert 4 * slot + 16 <= cycles
    model, observed = await run_stream(dut, stream, "pcs_flag_late_cut_neighbours")
    for slot, phase, cut_word, kind, flagged in cases:
        where = f"slot {slot} port {PORT}: {kind} on word {cut_word} at card phase {phase}, PCS flag on word {flagged}"
        cell = slot_values(observed, slot, "rx_slot_cell")
        assert bit(cell, RX_CELL_PRESENT), f"{where}: cut cell not presented"
        for offset, want in ((-1, 1), (0, int(flagged is not None)), (1, 1)):
            events = observed[4 * (slot + offset + 1)]["rx_csr_events"]
            assert bit(events, EV_PCS) == want, (
                f"{where}: slot {slot + offset} pcs_error {bit(events, EV_PCS)}, expected {want}")
    dut._log.info(f"pcs_flag_late_cut_neighbours: {len(cases)} cut cells")
    watch.cancel()


@cocotb.test()
async def header_errors(dut):
    """Bit flips in bytes 0 to 15, a PCS flag on word 0 and reserved types 2 and 3 are header errors:
    present with header_ok low, reports and freed counts not valid."""
    rng = random.Random(14)
    cycles = 900
    watch = start_clock(dut, "header_errors", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    bad_slots = []
    start = 9
    cases = [("flip", byte) for byte in range(16)] + [("pcs", 0), ("type", 2), ("type", 3)]
    for kind, value in cases:
        good = random_data_cell(rng)
        stream.put_cell(start, good)
        start += 4
        pcs = (0, 0, 0, 0)
        if kind == "flip":
            cell = flip_bit(random_data_cell(rng), 8 * value + rng.randrange(8))
        elif kind == "pcs":
            cell = random_data_cell(rng)
            pcs = (1, 0, 0, 0)
        else:
            fields = random_header(rng) & ~(3 << 108) | (value << 108)
            cell = build_cell(fields, data_payload(rng.randbytes(PAYLOAD_DATA_BYTES)))
        stream.put_cell(start, cell, pcs=pcs)
        bad_slots.append(slot_of(start))
        start += 4 + 4 * rng.randrange(3)
    assert start < cycles - 16
    model, observed = await run_stream(dut, stream, "header_errors")
    assert events_in(observed, EV_HEADER) == bad_slots, f"port {PORT}: header_error slots differ"
    for slot in bad_slots:
        cell = slot_values(observed, slot, "rx_slot_cell")
        assert bit(cell, RX_CELL_PRESENT) and not bit(cell, RX_CELL_HEADER_OK), f"slot {slot}: {describe('rx_slot_cell', cell)}"
        for output in ("rx_track_report_a", "rx_track_report_b"):
            assert not bit(slot_values(observed, slot, output), 30), f"slot {slot} port {PORT}: {output} valid"
        assert slot_values(observed, slot, "rx_credit_freed_valid") == 0, f"slot {slot} port {PORT}: freed valid"
    watch.cancel()


@cocotb.test()
async def header_lost(dut):
    """Three consecutive cells with header errors of any kind (CRC-16, PCS flag on word 0, reserved type)
    raise header_lost in the slot of the third, and a good header clears it. A slot without a cell adds one
    to the run as a header error does, so two header errors and an empty slot also raise it."""
    rng = random.Random(15)
    cycles = 400
    watch = start_clock(dut, "header_lost", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    # B: CRC-16 error, P: PCS flag on word 0, R: reserved type with a good CRC-16, x: no cell
    pattern = "GBBGBPxRBGPRRPGRRRG"
    entered = {}
    start = 10
    for symbol in pattern:
        if symbol != "x":
            pcs = (0, 0, 0, 0)
            if symbol == "R":
                fields = random_header(rng) | (2 + rng.randrange(2)) << 108
                cell = build_cell(fields, data_payload(rng.randbytes(PAYLOAD_DATA_BYTES)))
            else:
                cell = random_data_cell(rng)
            if symbol == "B":
                cell = flip_bit(cell, rng.randrange(16 * 8))
            elif symbol == "P":
                pcs = (1, 0, 0, 0)
            stream.put_cell(start, cell, pcs=pcs)
            entered[slot_of(start)] = symbol == "G"
        start += 4
    model, observed = await run_stream(dut, stream, "header_lost")
    slots = len(observed) // 4
    expected = lost_header_slots(slots, entered, set())
    lost = [s for s in range(slots) if bit(slot_values(observed, s, "rx_fence_link"), LINK_HEADER_LOST)]
    assert lost == expected, f"port {PORT}: header_lost in slots {lost}, expected {expected}"
    # BPx, xR and RB end runs, then RRP twice, then RRR; the empty slots after the pattern end runs too
    first = slot_of(10)
    in_pattern = [slot - first for slot in lost if slot < first + len(pattern)]
    assert in_pattern == [6, 7, 8, 12, 13, 17], f"port {PORT}: header_lost at pattern places {in_pattern}"
    watch.cancel()


@cocotb.test()
async def header_lost_discarded(dut):
    """A slot whose cell was discarded before it began counts in the run of lost headers like a header
    error, at every card phase and cut position: three discards in a row, or discards around a bad header,
    raise header_lost in the slot of the third. A good header clears the run, also on a cell cut late, a
    slot with neither a cell nor a discarded cell adds one as well, and pcs_rx_link_up low at the boundary
    clears it."""
    rng = random.Random(25)
    # G good, B CRC-16 error, D cut before its slot, L good header cut late, x nothing, K link down
    patterns = {
        0: "GDDDGDBDGDDLDDxDGDDKDDDGLxDDG",
        1: "GDDDGBDBGDDLDDxxDGDDKDDDG",
        2: "GDDDGDBDGDDGDDxDGDDKDDDG",
        3: "GDDDGDBDGDDGDDxDGDDKxDDDG",
    }
    cycles = 4 * (sum(len(pattern) + 4 for pattern in patterns.values()) + 8)
    watch = start_clock(dut, "header_lost_discarded", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    kinds = {}
    entered = {}
    framing_cycles = []
    slot = 3
    for phase, pattern in patterns.items():
        for symbol in pattern:
            start = 4 * slot - 2 - phase
            cell = random_data_cell(rng)
            if symbol == "G":
                stream.put_cell(start, cell)
                entered[slot] = True
            elif symbol == "B":
                stream.put_cell(start, flip_bit(cell, rng.randrange(16 * 8)))
                entered[slot] = False
            elif symbol == "D":
                # Cut on a word due at or before the boundary cycle 4s - 1
                words = rng.randrange(1, min(3, phase + 1) + 1)
                stream.put_cell(start, cell, words=words)
                framing_cycles.append(start + words)
            elif symbol == "L":
                assert phase in (0, 1), "a cut after the slot began needs card phase 0 or 1"
                words = 3 if phase == 1 else 2 + rng.randrange(2)
                stream.put_cell(start, cell, words=words)
                framing_cycles.append(start + words)
                entered[slot] = True
            elif symbol == "K":
                stream.set_link(4 * slot - 1, 4 * slot, 0)
            kinds[slot] = symbol
            slot += 1
        slot += 4
    assert 4 * slot + 16 <= cycles
    model, observed = await run_stream(dut, stream, "header_lost_discarded")
    assert sorted(model.framing_cycles) == framing_cycles, "model and stimulus disagree on the framing errors"

    # Apply the run rule slot by slot
    slots = len(observed) // 4
    link_low = {cycle for cycle in range(cycles) if not stream.link_up[cycle]}
    expected = lost_header_slots(slots, entered, link_low)
    lost = [s for s in range(slots) if bit(slot_values(observed, s, "rx_fence_link"), LINK_HEADER_LOST)]
    assert lost == expected, f"port {PORT}: header_lost in slots {lost}, expected {expected}"
    for slot, symbol in kinds.items():
        present = bit(slot_values(observed, slot, "rx_slot_cell"), RX_CELL_PRESENT)
        assert present == int(symbol in "GBL"), f"slot {slot} port {PORT}: {symbol} slot has present {present}"
    discarded_runs = sum(1 for slot in expected if kinds.get(slot) == "D")
    assert discarded_runs >= 10, f"port {PORT}: {discarded_runs} header_lost slots ended by a discarded cell"
    dut._log.info(f"header_lost_discarded: header_lost in {len(expected)} slots")
    watch.cancel()


def put_link_cut(stream, start, cell, word, rest=False):
    """Put `cell` from cycle `start` with pcs_rx_link_up low in the cycle of word `word`. The words after it
    stay on the pins, without a start-of-cell, only with `rest`."""
    stream.put_cell(start, cell, words=CELL_WORDS if rest else word + 1)
    stream.set_link(start + word, start + word + 1, 0)


def lost_header_slots(slots, entered, link_low):
    """Slots whose link status shows header_lost by the rule of the run of lost headers.

    `entered` maps each slot whose cell entered to its header verdict and `link_low` holds every cycle with
    pcs_rx_link_up low. Every other slot has no cell, discarded or never started, and adds one like a header
    error. Slot 0 has no boundary after reset, so the run starts in slot 1."""
    lost = []
    run = 0
    for slot in range(1, slots):
        if 4 * slot - 1 in link_low or entered.get(slot, False):
            run = 0
        else:
            run = min(LOST_HEADER_RUN, run + 1)
        if run == LOST_HEADER_RUN:
            lost.append(slot)
    return lost


def place_patterns(stream, rng, patterns, slot):
    """Put one symbol a slot on the pins from `slot`, each card phase's pattern in turn with four empty slots
    after it. Returns the symbol and card phase of each slot, the header verdict of each slot whose cell
    enters, the cycles of the framing cuts and of the link cuts, and the card phase and word of each C cut.

    G good, B CRC-16 error, D framing cut before the slot, C link cut before the slot, W link cut on word 1
    with no word after it, Z link low on word 0 with no word after it, F stray start-of-cell on word 1 with
    the fragment cut by the link, K link low at the boundary, L and M good and bad header cut by the link
    after the slot began, n link low between cells, x nothing."""
    kinds = {}
    phases = {}
    entered = {}
    framing_cycles = []
    link_cycles = []
    cut_words = {phase: itertools.cycle(range(1, phase + 1)) for phase in range(1, 4)}
    words_cut = set()
    for phase, pattern in patterns.items():
        for index, symbol in enumerate(pattern):
            start = 4 * slot - 2 - phase
            cell = random_data_cell(rng)
            bad_cell = flip_bit(cell, rng.randrange(16 * 8))
            rest = bool(rng.randrange(2))
            if symbol in "GB":
                stream.put_cell(start, cell if symbol == "G" else bad_cell)
                entered[slot] = symbol == "G"
            elif symbol == "D":
                words = rng.randrange(1, min(3, phase + 1) + 1)
                stream.put_cell(start, cell, words=words)
                framing_cycles.append(start + words)
            elif symbol == "C":
                word = next(cut_words[phase])
                put_link_cut(stream, start, cell, word, rest)
                link_cycles.append(start + word)
                words_cut.add((phase, word))
            elif symbol == "W":
                assert phase >= 1, "at card phase 0 word 1 is in the boundary cycle"
                put_link_cut(stream, start, cell, 1)
                link_cycles.append(start + 1)
            elif symbol == "Z":
                assert phase <= 2, "at card phase 3 word 0 is in the boundary cycle of the slot before"
                put_link_cut(stream, start, cell, 0)
                link_cycles.append(start)
            elif symbol == "F":
                stream.put_cell(start, cell, words=CELL_WORDS if rest else 3)
                stream.sop[start + 1] = 1
                stream.set_link(start + 2, start + 3, 0)
                framing_cycles.append(start + 1)
                link_cycles.append(start + 2)
            elif symbol == "K":
                if phase == 3:
                    assert pattern[index + 1] == "x", "the next cell at phase 3 loses its word 0"
                    stream.put_cell(start, cell)
                    stream.set_link(4 * slot - 1, 4 * slot, 0)
                    entered[slot] = True
                else:
                    put_link_cut(stream, start, cell, phase + 1, rest)
                    link_cycles.append(4 * slot - 1)
            elif symbol in "LM":
                assert phase in (0, 1), "a cut after the slot began needs card phase 0 or 1"
                word = 2 + rng.randrange(2) if phase == 0 else 3
                put_link_cut(stream, start, cell if symbol == "L" else bad_cell, word, rest)
                link_cycles.append(start + word)
                entered[slot] = symbol == "L"
            elif symbol == "n":
                cycle = rng.randrange(max(4 * slot - 4, 4 * slot - 2 - phase), 4 * slot - 1)
                stream.set_link(cycle, cycle + 1, 0)
            kinds[slot] = symbol
            phases[slot] = phase
            slot += 1
        slot += 4
    return kinds, phases, entered, framing_cycles, link_cycles, words_cut


async def check_lost_header_patterns(dut, name, patterns, seed, alternating=""):
    """Run the patterns and check framing pulses, present cells and header_lost against the run rule.

    With `alternating`, every run of those symbols after a good header must show header_lost first in the
    link status of its third slot. Returns the symbol of each slot, the header_lost slots, the card phase
    and word of each C cut and the observed outputs."""
    rng = random.Random(seed)
    cycles = 4 * (sum(len(pattern) + 4 for pattern in patterns.values()) + 8)
    watch = start_clock(dut, name, cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    kinds, phases, entered, framing_cycles, link_cycles, words_cut = place_patterns(stream, rng, patterns, 3)
    assert 4 * max(kinds) + 32 <= cycles
    dut._log.info(f"{name}: {len(kinds)} slots, {len(link_cycles)} link cuts, {len(framing_cycles)} framing cuts")
    model, observed = await run_stream(dut, stream, name)
    assert sorted(model.framing_cycles) == sorted(framing_cycles), "model and stimulus disagree on the framing errors"

    # Only framing cuts pulse framing_error
    framing_slots = events_in(observed, EV_FRAMING)
    expected_framing = sorted(cycle // 4 for cycle in framing_cycles)
    assert framing_slots == expected_framing, (
        f"port {PORT}: framing_error pulses for slots {framing_slots}, expected {expected_framing}")
    for slot, symbol in kinds.items():
        present = bit(slot_values(observed, slot, "rx_slot_cell"), RX_CELL_PRESENT)
        assert present == int(slot in entered), f"slot {slot} port {PORT}: {symbol} slot has present {present}"

    # Check that each alternating run goes down in its third slot
    slots = len(observed) // 4
    lost = [s for s in range(slots) if bit(slot_values(observed, s, "rx_fence_link"), LINK_HEADER_LOST)]
    starts = [slot for slot, symbol in kinds.items() if symbol in alternating and kinds.get(slot - 1) == "G"]
    late = []
    for first in starts:
        seen = next((slot for slot in lost if slot >= first), None)
        if seen != first + 2:
            late.append(f"{kinds[first]}{kinds[first + 1]}... from slot {first} at card phase {phases[first]} "
                        f"first in slot {seen}")
    assert not late, f"port {PORT}: header_lost expected in the third slot of each run, " + ", ".join(late)
    if alternating:
        dut._log.info(f"{name}: {len(starts)} runs show header_lost in their third slot")

    # Apply the run rule slot by slot
    link_low = {cycle for cycle in range(cycles) if not stream.link_up[cycle]}
    expected = lost_header_slots(slots, entered, link_low)
    assert lost == expected, f"port {PORT}: header_lost in slots {lost}, expected {expected}"
    watch.cancel()
    return kinds, expected, words_cut, observed


@cocotb.test()
async def header_lost_link_cut(dut):
    """A cell cut by pcs_rx_link_up low before its slot counts in the run of lost headers as a discarded
    cell, at every card phase and on every word that cuts before the slot, alone and in every order of
    runs of two and three with framing cuts and header errors. A link cut is no framing error. A slot with
    neither a cell nor a cut adds one as well, also when the link drops between cells, and the link low at
    the boundary clears the run. A cell cut by the link after its slot began is judged by its header."""
    patterns = {}
    for phase in range(4):
        kinds = "CDB" + ("F" if phase >= 2 else "")
        groups = []
        if phase:
            for length in (3, 2):
                groups += ["".join(run) + "G" for run in itertools.product(kinds, repeat=length)
                           if set(run) & {"C", "F"}]
            # At phase 3 the link low at the boundary also drops word 0 of the next cell
            groups += ["WWWWWWG", "CnCCG", "CxCxCG", "CCnG", "CGCCG", "CCK" + "x" * (phase == 3) + "CCG"]
        if phase <= 1:
            groups += ["BBKBBG", "BnBBG", "DDLG", "BBMG", "MBBG"]
        patterns[phase] = "G" + "".join(groups)
    kinds, expected, words_cut, _ = await check_lost_header_patterns(dut, "header_lost_link_cut", patterns, 27)
    assert words_cut == {(phase, word) for phase in range(1, 4) for word in range(1, phase + 1)}
    link_ended = [slot for slot in expected if kinds.get(slot) in ("C", "W", "F")]
    assert len(link_ended) >= 40, f"port {PORT}: {len(link_ended)} header_lost slots ended by a link cut"
    dut._log.info(f"header_lost_link_cut: header_lost in {len(expected)} slots, {len(link_ended)} ended by a link cut")


@cocotb.test()
async def header_lost_late_cut_then_empty(dut):
    """A cell cut by the link after its slot began, at card phase 0 or 1, followed by a slot without a
    cell. The cell cut late is judged by its own header, so a good one clears the run and a bad one adds
    one, and its cut ends in the cycles of the empty slot without adding to it. The empty slot adds one,
    as every slot without a cell does, and a link drop between cells in it changes nothing."""
    groups = ("BLxBG", "MxBG", "LnBG", "MnBG", "LxxBG", "MxDG", "GLxG")
    patterns = {phase: "G" + "".join(groups) for phase in (0, 1)}
    kinds, expected, _, _ = await check_lost_header_patterns(dut, "header_lost_late_cut_then_empty", patterns, 29)

    # Only the groups with a bad late cell or two empty slots reach three
    ended = sorted("".join(kinds[slot - back] for back in (2, 1, 0)) for slot in expected if slot in kinds)
    assert ended == sorted(["MxB", "MnB", "xxB", "MxD"] * len(patterns)), (
        f"port {PORT}: runs of three end in groups {ended}")


def check_no_other_loss(observed, kinds, symbols):
    """Check that the link stays up and framing_lost low in every slot of the runs of `symbols`, so that
    header_lost is the only loss these slots show."""
    runs = [slot for slot, symbol in kinds.items() if symbol in symbols]
    for slot in runs:
        link = slot_values(observed, slot, "rx_fence_link")
        assert bit(link, LINK_UP) and not bit(link, LINK_FRAMING_LOST), (
            f"slot {slot} port {PORT}: {kinds[slot]} slot has link status {describe('rx_fence_link', link)}")
    return len(runs)


@cocotb.test()
async def header_lost_alternating_link_drops(dut):
    """A card at phase 1 or 2 whose slots alternate between pcs_rx_link_up low on word 0 only, after which
    the card sends nothing more of that cell, and low on word 1 only, with valid low for the rest of the
    cell. No cell enters in any of them and every other slot has a start-of-cell, so only the run of lost
    headers can take the port down, and header_lost is in the link status of the run's third slot for
    either start."""
    patterns = {phase: "GG" + "ZW" * 4 + "GG" + "WZ" * 4 + "GG" for phase in (1, 2)}
    kinds, expected, _, observed = await check_lost_header_patterns(
        dut, "header_lost_alternating_link_drops", patterns, 31, alternating="ZW")
    checked = check_no_other_loss(observed, kinds, "ZW")
    assert checked == 16 * len(patterns), f"port {PORT}: {checked} slots with a link drop"
    dut._log.info(f"header_lost_alternating_link_drops: header_lost in {len(expected)} slots")


@cocotb.test()
async def header_lost_bad_header_every_other_slot(dut):
    """No link drop, a CRC-16 error in every other slot and no cell between, at every card phase, starting
    with the bad header or with the empty slot. Every other slot has a start-of-cell, so only the run of
    lost headers can take the port down, and header_lost is in the link status of the run's third slot."""
    patterns = {phase: "GG" + "Bx" * 4 + "GG" + "xB" * 4 + "GG" for phase in range(4)}
    kinds, expected, _, observed = await check_lost_header_patterns(
        dut, "header_lost_bad_header_every_other_slot", patterns, 33, alternating="Bx")
    checked = check_no_other_loss(observed, kinds, "Bx")
    assert checked == 16 * len(patterns), f"port {PORT}: {checked} slots with a bad header or no cell"
    dut._log.info(f"header_lost_bad_header_every_other_slot: header_lost in {len(expected)} slots")


@cocotb.test()
async def header_lost_single_slot_without_cell(dut):
    """One slot without a cell between good headers, at every card phase and of every kind that the phase
    allows (nothing sent, a framing cut, a link drop on word 0, on word 1 and on each later word before the
    slot, and a link drop between cells), never raises header_lost."""
    patterns = {}
    for phase in range(4):
        symbols = "xDn" + ("Z" if phase <= 2 else "") + ("W" + "C" * phase if phase else "")
        patterns[phase] = "G" + "".join(symbol + "G" for symbol in symbols)
    kinds, expected, words_cut, observed = await check_lost_header_patterns(
        dut, "header_lost_single_slot_without_cell", patterns, 35)
    assert words_cut == {(phase, word) for phase in range(1, 4) for word in range(1, phase + 1)}
    inside = [slot for slot in expected if slot in kinds]
    assert inside == [], f"port {PORT}: header_lost in slots {inside} of the patterns"
    singles = sum(1 for slot, symbol in kinds.items() if symbol != "G")
    assert singles == sum(len(pattern) // 2 for pattern in patterns.values()), f"{singles} slots without a cell"
    dut._log.info(f"header_lost_single_slot_without_cell: {singles} single slots without a cell")


@cocotb.test()
async def link_cut_window(dut):
    """Cells cut by the link before their slot take no place in the error window and are no errors. Two
    windows of cells with many link cuts among them end where the cells, header errors and framing errors
    alone fill 1,024 places: the first, with clear_threshold errors, ends good, and the second, with
    degrade_threshold errors, ends bad and degrades the link."""
    rng = random.Random(28)
    degrade_threshold = 4
    clear_threshold = 3
    # Card phase and errors of each window
    plan = ((1, clear_threshold), (3, degrade_threshold))
    symbols = []
    for phase, errors in plan:
        errored = dict(zip(sorted(rng.sample(range(WINDOW_CELLS), errors)), itertools.cycle("DB")))
        for place in range(WINDOW_CELLS):
            # A framing cut after a slot without a cell takes a place of its own
            symbols += [(phase, "C")] * rng.choice((0, 0, 1, 2))
            if errored.get(place) == "D":
                symbols += [(phase, "C"), (phase, "D")]
            elif errored.get(place) == "B":
                symbols.append((phase, "B"))
            else:
                symbols.append((phase, "G"))
        symbols += [(phase, "x")] * 4
    cycles = 4 * (len(symbols) + 12)
    watch = start_clock(dut, "link_cut_window", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    entered = {}
    framing_cycles = []
    link_cuts = 0
    cut_words = {phase: itertools.cycle(range(1, phase + 1)) for phase, _ in plan}
    slot = 3

    # Place the cells
    for phase, symbol in symbols:
        start = 4 * slot - 2 - phase
        cell = random_data_cell(rng)
        if symbol == "G":
            stream.put_cell(start, cell)
            entered[slot] = True
        elif symbol == "B":
            stream.put_cell(start, flip_bit(cell, rng.randrange(16 * 8)))
            entered[slot] = False
        elif symbol == "D":
            words = rng.randrange(1, min(3, phase + 1) + 1)
            stream.put_cell(start, cell, words=words)
            framing_cycles.append(start + words)
        elif symbol == "C":
            put_link_cut(stream, start, cell, next(cut_words[phase]), bool(rng.randrange(2)))
            link_cuts += 1
        slot += 1
    assert 4 * slot + 32 <= cycles
    dut._log.info(f"link_cut_window: {len(entered)} cells, {len(framing_cycles)} framing cuts, {link_cuts} link cuts")
    model, observed = await run_stream(dut, stream, "link_cut_window", degrade_threshold, clear_threshold)
    assert sorted(model.framing_cycles) == framing_cycles, "model and stimulus disagree on the framing errors"
    assert events_in(observed, EV_FRAMING) == [cycle // 4 for cycle in framing_cycles], (
        f"port {PORT}: framing_error pulses differ from the framing cuts")

    # Count the places: the event pulse of a slot's cell and of the framing errors of its cycles
    pulses = {}
    for cell_slot, good in entered.items():
        pulses[4 * (cell_slot + 1)] = not good
    for cycle in framing_cycles:
        pulses[4 * (cycle // 4 + 1)] = True
    ends = []
    errors = 0
    for place, cycle in enumerate(sorted(pulses), start=1):
        errors += pulses[cycle]
        if place % WINDOW_CELLS == 0:
            ends.append((cycle // 4 + 1, errors))
            errors = 0
    assert [count for _, count in ends] == [count for _, count in plan], f"windows and their errors {ends}"
    good_slot, bad_slot = ends[0][0], ends[1][0]

    # Check the window flags and the degraded level
    slots = range(len(observed) // 4)
    bad_slots = [s for s in slots if bit(slot_values(observed, s, "rx_fence_link"), LINK_WINDOW_BAD)]
    good_slots = [s for s in slots if bit(slot_values(observed, s, "rx_fence_link"), LINK_WINDOW_GOOD)]
    degraded = [s for s in slots if bit(slot_values(observed, s, "rx_fence_link"), LINK_DEGRADED)]
    assert good_slots == [good_slot], f"port {PORT}: window_good in slots {good_slots}, expected {good_slot}"
    assert bad_slots == [bad_slot], f"port {PORT}: window_bad in slots {bad_slots}, expected {bad_slot}"
    assert degraded == list(range(bad_slot, len(slots))), (
        f"port {PORT}: degraded from slot {degraded[:1]}, expected from slot {bad_slot}")
    assert link_cuts >= 1000, f"{link_cuts} link cuts"
    watch.cancel()


@cocotb.test()
async def payload_errors(dut):
    """Payload bit flips and PCS flags on words 1 to 3 give the payload verdict one slot later; idle cells
    with a zero payload are never CRC-32 errors (design review DR-3)."""
    rng = random.Random(16)
    cycles = 1000
    watch = start_clock(dut, "payload_errors", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    checks = []
    start = 7
    for word in range(4):
        first_byte = 16 if word == 0 else 64 * word
        cell = flip_bit(random_data_cell(rng), 8 * rng.randrange(first_byte, 64 * word + 64))
        stream.put_cell(start, cell)
        checks.append((slot_of(start), 1 << PAYLOAD_CRC_ERROR, f"bit flip in word {word}"))
        start += 5
    for word in (1, 2, 3):
        pcs = tuple(int(k == word) for k in range(4))
        stream.put_cell(start, random_data_cell(rng), pcs=pcs)
        checks.append((slot_of(start), 1 << PAYLOAD_PCS_ERROR, f"PCS flag on word {word}"))
        start += 6
    for index in range(12):
        idle = build_cell(random_header(rng, CELL_IDLE))
        pcs = (0, 0, 1, 0) if index % 4 == 3 else (0, 0, 0, 0)
        stream.put_cell(start, idle, pcs=pcs)
        checks.append((slot_of(start), 0, "idle cell with zero payload"))
        start += 4 + (index % 3)
    clean = random_data_cell(rng)
    stream.put_cell(start, clean)
    checks.append((slot_of(start), 0, "clean data cell"))
    assert start < cycles - 24
    model, observed = await run_stream(dut, stream, "payload_errors")
    for slot, verdict, what in checks:
        got = slot_values(observed, slot + 1, "rx_xbar_payload")
        assert got == verdict, f"slot {slot} port {PORT} ({what}): payload verdict {got:#04b}, expected {verdict:#04b}"
    pcs_slots = events_in(observed, EV_PCS)
    assert len(pcs_slots) == 6, f"port {PORT}: pcs_error pulses in slots {pcs_slots}, expected 6"
    assert len(events_in(observed, EV_PAYLOAD)) == 7
    watch.cancel()


@cocotb.test()
async def error_window(dut):
    """A 1,024-cell window with degrade_threshold errors sets degraded, one less does not; a window with
    clear_threshold errors clears it, one more does not. The bad and good window-end flags mark exactly
    the slots where those two windows reach the link status."""
    rng = random.Random(17)
    degrade_threshold = 5
    clear_threshold = 2
    plan = [degrade_threshold - 1, degrade_threshold, clear_threshold + 1, clear_threshold]
    expected_flag = [0, 1, 1, 0]
    first = 6
    cycles = 4 * (slot_of(first) + WINDOW_CELLS * len(plan) + 4)
    watch = start_clock(dut, "error_window", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    clean = random_data_cell(rng)
    bad = flip_bit(clean, 3)
    error_cells = set()
    for window, errors in enumerate(plan):
        for index in rng.sample(range(WINDOW_CELLS), errors):
            error_cells.add(window * WINDOW_CELLS + index)
    for index in range(WINDOW_CELLS * len(plan)):
        stream.put_cell(first + 4 * index, bad if index in error_cells else clean)
    model, observed = await run_stream(dut, stream, "error_window", degrade_threshold, clear_threshold)
    first_slot = slot_of(first)
    for window, flag in enumerate(expected_flag):
        end_slot = first_slot + WINDOW_CELLS * (window + 1) - 1
        # The flag reaches the slot outputs two slots after the window's last cell
        for slot, value in ((end_slot + 1, expected_flag[window - 1] if window else 0), (end_slot + 2, flag)):
            got = bit(slot_values(observed, slot, "rx_fence_link"), LINK_DEGRADED)
            assert got == value, f"slot {slot} port {PORT}: degraded {got} after window {window}, expected {value}"
    window_end_slot = [first_slot + WINDOW_CELLS * (window + 1) + 1 for window in range(len(plan))]
    slots = range(len(observed) // 4)
    bad_slots = [s for s in slots if bit(slot_values(observed, s, "rx_fence_link"), LINK_WINDOW_BAD)]
    good_slots = [s for s in slots if bit(slot_values(observed, s, "rx_fence_link"), LINK_WINDOW_GOOD)]
    assert bad_slots == [window_end_slot[1]], f"port {PORT}: window_bad in slots {bad_slots}, expected {window_end_slot[1]}"
    assert good_slots == [window_end_slot[3]], (
        f"port {PORT}: window_good in slots {good_slots}, expected {window_end_slot[3]}")
    watch.cancel()


@cocotb.test()
async def link_down(dut):
    """While pcs_rx_link_up is low the pins are ignored: a cell cut by link loss is discarded without a
    framing error, cells sent meanwhile are not delineated, and framing_lost stays low."""
    rng = random.Random(18)
    cycles = 500
    watch = start_clock(dut, "link_down", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    back_to_back(stream, rng, 8, 10)
    stream.put_cell(48, random_data_cell(rng))
    stream.set_link(50, 120, 0)
    back_to_back(stream, rng, 52, 16)
    back_to_back(stream, rng, 122, 20)
    model, observed = await run_stream(dut, stream, "link_down")
    assert events_in(observed, EV_FRAMING) == [], f"port {PORT}: framing error on link loss"
    for slot in range(slot_of(50), 120 // 4):
        values = observed[4 * slot]
        assert not bit(values["rx_slot_cell"], RX_CELL_PRESENT), f"slot {slot} port {PORT}: cell while link down"
        assert not bit(values["rx_fence_link"], LINK_FRAMING_LOST), f"slot {slot} port {PORT}: framing_lost while down"
    assert bit(slot_values(observed, 20, "rx_fence_link"), LINK_UP) == 0
    assert bit(slot_values(observed, 40, "rx_fence_link"), LINK_UP) == 1
    watch.cancel()


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in the middle of a cell clears every output; a cell whose word 0 arrives in the first
    cycle after reset is delineated normally."""
    rng = random.Random(19)
    cycles = 200
    watch = start_clock(dut, "reset_mid_traffic", 2 * cycles + 4 * RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    # The last cell starts in cycle 198; reset cuts it after its second word
    back_to_back(stream, rng, 6, (cycles - 6) // 4 + 1)
    assert stream.valid[cycles - 1] and not stream.sop[cycles - 1]
    await run_stream(dut, stream, "reset_mid_traffic before reset")
    await hold_reset(dut)
    stream = PinStream(cycles)
    placed = back_to_back(stream, rng, 0, 20)
    model, observed = await run_stream(dut, stream, "reset_mid_traffic after reset")
    start, cell = placed[0]
    assert observed[4 * slot_of(start)]["rx_xbar_word"] == cell_words(cell)[0]
    watch.cancel()


@cocotb.test()
async def random_stress(dut):
    """Random traffic with every error kind, phase changes and link flaps matches the model over 3,000 slots."""
    rng = random.Random(20)
    slots = 3000
    cycles = 4 * slots
    watch = start_clock(dut, "random_stress", cycles + RESET_CYCLES)
    await hold_reset(dut)
    stream = PinStream(cycles)
    start = 5
    kinds = {}
    while start < cycles - 40:
        roll = rng.random()
        cell = random_data_cell(rng) if rng.random() < 0.8 else build_cell(random_header(rng, CELL_IDLE))
        pcs = [0, 0, 0, 0]
        words = 4
        step = 4
        if roll < 0.03:
            cell, kind = flip_bit(cell, rng.randrange(128)), "header_flip"
        elif roll < 0.06:
            cell, kind = flip_bit(cell, rng.randrange(128, 2048)), "payload_flip"
        elif roll < 0.08:
            pcs[rng.randrange(4)] = 1
            kind = "pcs"
        elif roll < 0.10:
            words = rng.randrange(1, 4)
            step, kind = words, "sop_inside"
        elif roll < 0.12:
            words = rng.randrange(1, 4)
            step, kind = words + rng.randrange(1, 4), "valid_gap"
        elif roll < 0.14:
            step, kind = 4 + rng.randrange(1, 12), "gap"
        elif roll < 0.15:
            stream.set_link(start + rng.randrange(4), start + rng.randrange(4, 24), 0)
            step, kind = 24, "link_flap"
        else:
            kind = "clean"
        kinds[kind] = kinds.get(kind, 0) + 1
        stream.put_cell(start, cell, pcs=tuple(pcs), words=words)
        start += step
    model, observed = await run_stream(dut, stream, "random_stress", degrade_threshold=60, clear_threshold=20)
    missing = {"header_flip", "payload_flip", "pcs", "sop_inside", "valid_gap", "gap", "link_flap"} - set(kinds)
    assert not missing, f"random stream lacks {missing}"
    dut._log.info(f"random_stress: stimulus {kinds}, window ends {model.window_ends}")
    for position in (EV_HEADER, EV_FRAMING, EV_PAYLOAD, EV_PCS):
        assert events_in(observed, position), f"port {PORT}: no event pulse on bit {position}"
    watch.cancel()


def run_link_rx(name="link_rx", testcase=None, extra_env=None):
    from tb import runner

    here = Path(__file__).resolve().parent
    runner.run(
        name=name,
        toplevel="chx_link_rx",
        filelists=["rtl/common/common.f", "rtl/link_rx/link_rx.f", "rtl/link_rx/link_rx_checkers.f"],
        test_module="test_link_rx",
        module_dir=here,
        testcase=testcase,
        # Randomize every register and memory at time zero, on a fixed seed
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        extra_env=extra_env,
        build_name="link_rx",
    )


def test_link_rx():
    """Build chx_link_rx with its bound checker and run every cocotb test above but the known issues."""
    run_link_rx()


# Define the known-issue run only when there is a case, as an empty parameter list reports a skip
if KNOWN_ISSUES:

    @pytest.mark.parametrize("case", [
        pytest.param(case, marks=pytest.mark.xfail(reason=f"known issue: {reason}", strict=False))
        for case, reason in KNOWN_ISSUES.items()
    ])
    def test_link_rx_known_issue(case):
        """Run one case that the RTL fails today on its own, in the same build."""
        run_link_rx(name=f"link_rx_{case}", testcase=case, extra_env={KNOWN_ISSUE_ENV: case})
