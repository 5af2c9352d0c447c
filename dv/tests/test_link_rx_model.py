"""Receive model: run of lost headers, link cuts and PCS flags on cut cells."""

import random

import numpy as np

from model.cell_format import CELL_DATA, PAYLOAD_DATA_BYTES, UP_FIELDS, build_cell, data_payload, flip_bit, pack_fields
from model.link_rx_model import (EV_FRAMING, EV_PCS, LINK_FRAMING_LOST, LINK_HEADER_LOST, LINK_UP, LinkRxModel,
                                  PinStream)
from tb import pcs as pcs_model

CYCLES = 4 * 48
FAULT_SLOTS = (5, 6, 7)


def data_cell(rng):
    fields = pack_fields(UP_FIELDS, {"type": CELL_DATA, "dest": rng.randrange(8), "stamp": rng.randrange(256)})
    return build_cell(fields, data_payload(rng.randbytes(PAYLOAD_DATA_BYTES)))


def word0_cycle(slot, phase=0):
    return 4 * slot - 2 - phase


def lost_slots(model, slots=None):
    slots = range(model.slots) if slots is None else slots
    return [slot for slot in slots if model.expect[slot].link >> LINK_HEADER_LOST & 1]


def plan_slots(plan, first_slot=4):
    return range(first_slot, first_slot + len(plan))


def framing_lost_slots(model, slots):
    return [slot for slot in slots if model.expect[slot].link >> LINK_FRAMING_LOST & 1]


def link_down_slots(model, slots):
    return [slot for slot in slots if not model.expect[slot].link >> LINK_UP & 1]


def put_link_cut(stream, cell, start, word=1):
    """Put words 0 to `word` of `cell` from cycle `start` with link_up low in the cycle of `word` alone."""
    stream.put_cell(start, cell, words=word + 1)
    stream.set_link(start + word, start + word + 1, 0)


def put_plan(stream, rng, plan, first_slot, phase=0):
    """Put one cell a slot from `first_slot`: G whole, B header CRC error, D cut after word 0, S cut after
    word 0 by a stray start-of-cell whose fragment the next cell cuts, C cut by link_up low on word 1,
    L word 0 alone with link_up low on it, x nothing."""
    for offset, symbol in enumerate(plan):
        slot = first_slot + offset
        start = word0_cycle(slot, phase)
        cell = data_cell(rng)
        if symbol == "G":
            stream.put_cell(start, cell)
        elif symbol == "B":
            stream.put_cell(start, flip_bit(cell, rng.randrange(16 * 8)))
        elif symbol == "D":
            stream.put_cell(start, cell, words=1)
        elif symbol == "S":
            stream.put_cell(start, cell)
            stream.sop[start + 1] = 1
        elif symbol == "C":
            put_link_cut(stream, cell, start)
        elif symbol == "L":
            put_link_cut(stream, cell, start, word=0)


def pcs_stream(port, rng, kind, word, link=False):
    """Pins of `port` with one data cell a slot in slots 2 to 11 and fault `kind` on `word` of the cells of
    FAULT_SLOTS, with the port's per-cycle link level when `link` is set."""
    stream = PinStream(4 * 16)
    for slot in range(2, 12):
        cell = data_cell(rng)
        if slot in FAULT_SLOTS:
            port.schedule(slot, kind, word)
        port.load_cell(slot, cell, CELL_DATA)
        for index in range(4):
            pins = port.uplink_word(index)
            cycle = port.word_cycle(slot, index)
            stream.valid[cycle], stream.sop[cycle] = pins.valid, pins.sop
            if link:
                stream.link_up[cycle] = int(port.link_up and not pins.link_drop)
            stream.data[cycle] = int.from_bytes(pins.data, "little")
    return stream


def test_discarded_cells_take_the_run():
    """Cells cut after word 0 at every phase raise header_lost from the slot of the third, and the first
    whole cell clears it; the missing start-of-cell rule never fires."""
    rng = random.Random(3)
    for phase in range(4):
        stream = PinStream(CYCLES)
        plan = "GGG" + "D" * 20 + "G" * 10
        put_plan(stream, rng, plan, 4, phase)
        model = LinkRxModel(stream)
        lost = lost_slots(model, plan_slots(plan))
        print(f"phase {phase}: header_lost in slots {lost}")
        assert lost == list(range(9, 27)), f"phase {phase}: header_lost in slots {lost}"
        framing_lost = [slot for slot in range(6, 37) if model.expect[slot].link >> LINK_FRAMING_LOST & 1]
        assert not framing_lost, f"phase {phase}: framing_lost in slots {framing_lost}"


def test_stray_start_of_cell_takes_the_run():
    """A stray start-of-cell on word 1 of every cell cuts the cell and its fragment before the slot: two
    framing errors a slot, and header_lost from the slot of the third cut cell."""
    rng = random.Random(4)
    stream = PinStream(CYCLES)
    plan = "GGG" + "S" * 20 + "G" * 10
    put_plan(stream, rng, plan, 4)
    model = LinkRxModel(stream)
    lost = lost_slots(model, plan_slots(plan))
    assert lost == list(range(9, 27)), f"header_lost in slots {lost}"
    framing = [sum(1 for cycle in model.framing_cycles if 4 * slot - 4 <= cycle < 4 * slot) for slot in range(7, 28)]
    print(f"framing errors in the cycles 4s - 4 to 4s - 1 of slots 7 to 27: {framing}")
    assert framing == [1] + [2] * 19 + [1], f"framing errors per slot {framing}"


def test_mixed_runs():
    """Discarded, header error, discarded makes a run of three at every phase, and so does a slot without a
    cell in place of any of them; two discarded cells and a good one do not."""
    rng = random.Random(5)
    cases = (("GDBDG", [7]), ("GDDGDDG", []), ("GDxDxBG", [7, 8, 9]), ("GBDxG", [7]), ("GxDBG", [7]),
             ("GDxGDxG", []))
    for phase in range(4):
        for plan, lost in cases:
            stream = PinStream(CYCLES)
            put_plan(stream, rng, plan, 4, phase)
            model = LinkRxModel(stream)
            seen = lost_slots(model, plan_slots(plan))
            assert seen == lost, f"phase {phase} plan {plan}: header_lost in slots {seen}, expected {lost}"


def test_slots_without_a_cell_take_the_run():
    """Single slots without a cell between good headers never raise header_lost, at every phase. Two header
    errors and one slot without a cell raise it in the third slot, in any order, and three slots without a
    cell raise it as well as framing_lost. Two slots without a cell raise framing_lost alone."""
    rng = random.Random(13)
    cases = (("GxGxGxG", []), ("GBxG", []), ("GxBG", []), ("GxxG", []), ("GBBxG", [7]), ("GBxBG", [7]),
             ("GxBBG", [7]), ("GxxxG", [7]), ("GBBxxG", [7, 8]))
    for phase in range(4):
        for plan, lost in cases:
            stream = PinStream(CYCLES)
            put_plan(stream, rng, plan, 4, phase)
            model = LinkRxModel(stream)
            slots = plan_slots(plan)
            seen = lost_slots(model, slots)
            print(f"phase {phase} plan {plan}: header_lost in slots {seen}")
            assert seen == lost, f"phase {phase} plan {plan}: header_lost in slots {seen}, expected {lost}"
            # Two slots in a row without a start-of-cell raise framing_lost in the second
            empty = [slot for slot in slots if plan[slot - 4] == "x"]
            framing_lost = [slot for slot in empty if slot - 1 in empty]
            seen = framing_lost_slots(model, slots)
            assert seen == framing_lost, f"phase {phase} plan {plan}: framing_lost in slots {seen}"


def test_idle_link_takes_the_run():
    """A link that is up and carries no cell raises header_lost from slot 3 on, the third slot after reset,
    and from the third slot after the last good cell; a link that is down throughout never raises it."""
    last = CYCLES // 4
    stream = PinStream(CYCLES)
    model = LinkRxModel(stream)
    seen = lost_slots(model, range(1, last + 1))
    assert seen == list(range(3, last + 1)), f"idle link: header_lost in slots {seen}"

    stream = PinStream(CYCLES, link_up=0)
    model = LinkRxModel(stream)
    seen = lost_slots(model, range(1, last + 1))
    assert seen == [], f"link down: header_lost in slots {seen}"

    stream = PinStream(CYCLES)
    put_plan(stream, random.Random(14), "G" * 7, 4, 2)
    model = LinkRxModel(stream)
    seen = lost_slots(model, range(1, last + 1))
    assert seen == [3] + list(range(13, last + 1)), f"cells in slots 4 to 10: header_lost in slots {seen}"


def test_link_down_clears_the_run():
    """Two discarded cells, link_up low in the boundary cycle of the next slot, then two more: no run of three."""
    rng = random.Random(6)
    stream = PinStream(CYCLES)
    plan = "GDDxDDG"
    put_plan(stream, rng, plan, 4)
    model = LinkRxModel(stream)
    seen = lost_slots(model, plan_slots(plan))
    assert seen == [7, 8, 9], f"without the drop: header_lost in slots {seen}"

    stream.set_link(word0_cycle(7) + 1, word0_cycle(7) + 2, 0)
    model = LinkRxModel(stream)
    seen = lost_slots(model, plan_slots(plan))
    assert seen == [], f"header_lost in slots {seen}"
    assert link_down_slots(model, plan_slots(plan)) == [7], "link_up low at a boundary other than slot 7's"


def test_pcs_flag_on_late_cut_cell():
    """A PCS flag on word 1 or 2 of a cell cut late at phases 0 and 1 counts a PCS error and a framing error,
    and the cell takes its slot; the same cut with no flag counts no PCS error."""
    rng = random.Random(7)
    for phase, cut_word in ((0, 2), (0, 3), (1, 3)):
        for flagged in [None] + list(range(1, cut_word)):
            stream = PinStream(CYCLES)
            put_plan(stream, rng, "GG", 4, phase)
            pcs = tuple(int(word == flagged) for word in range(4))
            stream.put_cell(word0_cycle(6, phase), data_cell(rng), pcs=pcs, words=cut_word)
            put_plan(stream, rng, "GG", 7, phase)
            model = LinkRxModel(stream)
            where = f"phase {phase} cut at word {cut_word} flag on word {flagged}"
            assert 6 in model.presented, f"{where}: the cell took no slot"
            # Events of slot 6 pulse at phase 0 of slot 7, framing errors in cycles 24 to 27 count in slot 6
            events = model.expect[6].events
            assert events >> EV_PCS & 1 == int(flagged is not None), f"{where}: events {events:#07b}"
            assert events >> EV_FRAMING & 1, f"{where}: events {events:#07b}"


def test_cut_fault_agrees_with_receive_model():
    """The PCS model's cut fault (valid low from a word to the cell's end) at every card phase and word: both
    models take the same slots and count the same cuts. A cut before the cell's slot discards it, and three
    discarded cells raise header_lost in the slot of the third. A cell cut late enters with its good header."""
    rng = random.Random(8)
    for phase in range(4):
        for word in (1, 2, 3):
            port = pcs_model.PcsPort(0, phase, np.random.Generator(np.random.PCG64(phase)))
            stream = pcs_stream(port, rng, pcs_model.FRAMING_CUT, word)
            model = LinkRxModel(stream)
            taken, cut = port.framing_outcome()
            where = f"card phase {phase}, cut from word {word}"
            assert len(cut) == len(model.framing_cycles) == 3, f"{where}: cuts {len(cut)} and {len(model.framing_cycles)}"
            # The word after the last one sent is the cut, before the slot when its cycle is below 4s
            discarded = port.word_cycle(FAULT_SLOTS[0], word) < 4 * FAULT_SLOTS[0]
            for slot in FAULT_SLOTS:
                frame, cell = taken.get(slot), model.presented.get(slot)
                assert (frame is None) == (cell is None), f"{where} slot {slot}: PCS model {frame}, receive model {cell}"
                assert (cell is None) == discarded, f"{where} slot {slot}: cell {cell}, discard expected {discarded}"
            lost = [FAULT_SLOTS[-1]] if discarded else []
            seen = lost_slots(model, range(2, 12))
            assert seen == lost, f"{where}: header_lost in slots {seen}, expected {lost}"


def test_link_cuts_take_the_run():
    """Every cell cut by link_up low on word 1 at card phases 1 to 3, with link_up high in every other cycle:
    each slot counts as a lost header, so header_lost is raised from the slot of the third cut cell and the
    first whole cell clears it. The cuts count no framing error and no event, so the error window takes no
    place for them, and the missing start-of-cell rule never fires."""
    rng = random.Random(9)
    for phase in (1, 2, 3):
        stream = PinStream(CYCLES)
        plan = "GGG" + "C" * 20 + "G" * 10
        put_plan(stream, rng, plan, 4, phase)
        model = LinkRxModel(stream)
        where = f"phase {phase}"
        lost = lost_slots(model, plan_slots(plan))
        print(f"{where}: header_lost in slots {lost}, link cuts in cycles {model.link_cut_cycles[:3]} ...")
        assert lost == list(range(9, 27)), f"{where}: header_lost in slots {lost}"
        assert model.framing_cycles == [], f"{where}: framing errors in cycles {model.framing_cycles}"
        assert model.link_cut_cycles == [word0_cycle(slot, phase) + 1 for slot in range(7, 27)], (
            f"{where}: link cuts in cycles {model.link_cut_cycles}")
        busy = [slot for slot in range(7, 27) if model.expect[slot].events or slot in model.presented]
        assert not busy, f"{where}: cut slots {busy} took a cell or an event"
        framing_lost = [slot for slot in range(6, 37) if model.expect[slot].link >> LINK_FRAMING_LOST & 1]
        assert not framing_lost, f"{where}: framing_lost in slots {framing_lost}"
        link_down = [slot for slot in range(1, 37) if not model.expect[slot].link >> LINK_UP & 1]
        assert not link_down, f"{where}: link_up low at the boundary of slots {link_down}"


def test_link_cut_word_and_phase():
    """A run of cells cut by link_up low on word k at card phase p, with word k in cycle 4s - 2 - p + k. Before
    cycle 4s - 1 the cell is discarded and the run reaches three. In cycle 4s - 1 the drop is at the boundary,
    which shows link_up low and clears the run. From cycle 4s on the cell enters cut late with its good
    header, which clears the run."""
    rng = random.Random(10)
    for phase in range(4):
        for word in (1, 2, 3):
            stream = PinStream(CYCLES)
            put_plan(stream, rng, "GGG", 4, phase)
            for slot in range(7, 17):
                put_link_cut(stream, data_cell(rng), word0_cycle(slot, phase), word)
            put_plan(stream, rng, "G" * 10, 17, phase)
            model = LinkRxModel(stream)
            offset = -2 - phase + word
            where = f"phase {phase} word {word} (cycle 4s{offset:+d})"
            lost = list(range(9, 17)) if offset < -1 else []
            seen = lost_slots(model, range(4, 27))
            assert seen == lost, f"{where}: header_lost in slots {seen}, expected {lost}"
            entered = [slot for slot in range(7, 17) if slot in model.presented]
            assert entered == (list(range(7, 17)) if offset >= 0 else []), f"{where}: cells took slots {entered}"
            link_down = [slot for slot in range(7, 17) if not model.expect[slot].link >> LINK_UP & 1]
            assert link_down == (list(range(7, 17)) if offset == -1 else []), f"{where}: link_up low in {link_down}"
            assert model.framing_cycles == [], f"{where}: framing errors in cycles {model.framing_cycles}"
            print(f"{where}: header_lost in slots {seen}")


def test_link_cuts_mixed_with_lost_headers():
    """Link cuts join header errors, framing cuts and slots without a cell in one run, and a good header
    clears it."""
    rng = random.Random(11)
    cases = (("GCBCG", [7]), ("GCDCG", [7]), ("GDCBG", [7]), ("GCCGCCG", []), ("GCxCxDG", [7, 8, 9]),
             ("GBCxG", [7]), ("GCxxCxxCG", [7, 8, 9, 10, 11]), ("GCxGCxG", []))
    for phase in (1, 2, 3):
        for plan, lost in cases:
            stream = PinStream(CYCLES)
            put_plan(stream, rng, plan, 4, phase)
            model = LinkRxModel(stream)
            seen = lost_slots(model, plan_slots(plan))
            assert seen == lost, f"phase {phase} plan {plan}: header_lost in slots {seen}, expected {lost}"
            framing = len(model.framing_cycles)
            assert framing == plan.count("D"), f"phase {phase} plan {plan}: {framing} framing errors"


def test_link_cut_fault_agrees_with_receive_model():
    """The PCS model's link cut at every card phase and word, driven with its per-cycle link level: both models
    take the same slots, neither counts a framing error, and the receive model sees one link cut a cell. Drops
    before cycle 4s - 1 raise header_lost in the slot of the third cut cell, a drop in cycle 4s - 1 clears the
    run, and a cell cut later enters with its good header."""
    rng = random.Random(12)
    for phase in range(4):
        for word in (1, 2, 3):
            port = pcs_model.PcsPort(0, phase, np.random.Generator(np.random.PCG64(phase)))
            stream = pcs_stream(port, rng, pcs_model.LINK_CUT, word, link=True)
            model = LinkRxModel(stream)
            taken, cut = port.framing_outcome()
            where = f"card phase {phase}, link cut on word {word}"
            assert cut == [] and model.framing_cycles == [], f"{where}: framing cuts {cut}, {model.framing_cycles}"
            drops = [port.word_cycle(slot, word) for slot in FAULT_SLOTS]
            assert model.link_cut_cycles == drops, f"{where}: link cuts in {model.link_cut_cycles}, expected {drops}"
            assert len(port.injected(pcs_model.LINK_CUT)) == 3, f"{where}: injections {port.injections}"
            for slot in FAULT_SLOTS:
                frame, cell = taken.get(slot), model.presented.get(slot)
                assert (frame is None) == (cell is None), f"{where} slot {slot}: PCS model {frame}, receive model {cell}"
                assert (cell is None) == (drops[0] < 4 * FAULT_SLOTS[0]), f"{where} slot {slot}: cell {cell}"
                if frame is not None:
                    assert frame.by_link and frame.late and frame.cut == cell.cut_index == word, (
                        f"{where} slot {slot}: PCS model frame {frame.cut, frame.late}, receive model {cell.cut_index}")
            lost = [FAULT_SLOTS[-1]] if drops[0] < 4 * FAULT_SLOTS[0] - 1 else []
            seen = lost_slots(model, range(2, 12))
            assert seen == lost, f"{where}: header_lost in slots {seen}, expected {lost}"
            boundary = [slot for slot, cycle in zip(FAULT_SLOTS, drops) if cycle == 4 * slot - 1]
            assert link_down_slots(model, range(2, 12)) == boundary, f"{where}: link_up low at the wrong boundaries"


def alternating(first, second, slots):
    return "".join(first if slot % 2 == 0 else second for slot in range(slots))


def check_alternating_run(rng, first, second, phase):
    """Model a run of 12 slots alternating between two symbols after three good cells, and check that
    header_lost is raised at f + 2 and held to the run's end with no framing_lost and no link_up low at a
    boundary. Returns the plan, the faulted slots, the model and a label for messages."""
    run = alternating(first, second, 12)
    plan = "GGG" + run + "G" * 6
    stream = PinStream(CYCLES)
    put_plan(stream, rng, plan, 4, phase)
    model = LinkRxModel(stream)
    fault = 7
    where = f"phase {phase} run {run}"
    seen = lost_slots(model, plan_slots(plan))
    print(f"{where}: header_lost in slots {seen}")
    assert seen == list(range(fault + 2, fault + len(run))), f"{where}: header_lost in slots {seen}"
    assert framing_lost_slots(model, plan_slots(plan)) == [], f"{where}: framing_lost raised"
    assert link_down_slots(model, plan_slots(plan)) == [], f"{where}: link_up low at a boundary"
    return plan, range(fault, fault + len(run)), model, where


def test_link_drops_on_word_0_and_word_1_alternate():
    """Cards at phases 1 and 2 whose slots alternate between link_up low on word 0 alone (nothing more of that
    cell is sent) and link_up low on word 1 alone (valid low for the rest of the cell), starting with either
    kind. No cell enters, the slots of word 0 drops start no cell and those of word 1 drops discard theirs, so
    header_lost is raised at f + 2 and held until the first whole cell. No boundary shows link_up low and no
    two slots in a row lack a start-of-cell."""
    rng = random.Random(15)
    for phase in (1, 2):
        for first, second in (("L", "C"), ("C", "L")):
            plan, faulted, model, where = check_alternating_run(rng, first, second, phase)
            entered = [slot for slot in faulted if slot in model.presented]
            assert entered == [], f"{where}: cells took slots {entered}"
            cuts = [word0_cycle(slot, phase) + 1 for slot in faulted if plan[slot - 4] == "C"]
            assert model.link_cut_cycles == cuts, f"{where}: link cuts in cycles {model.link_cut_cycles}"
            assert model.framing_cycles == [], f"{where}: framing errors in cycles {model.framing_cycles}"


def test_bad_headers_alternate_with_slots_without_a_cell():
    """With the link up throughout, a header CRC-16 error every other slot and no cell between, starting with
    either kind, at every card phase. header_lost is raised at f + 2 and held until the first good header,
    and framing_lost never is."""
    rng = random.Random(16)
    for phase in range(4):
        for first, second in (("B", "x"), ("x", "B")):
            plan, _, model, where = check_alternating_run(rng, first, second, phase)
            bad = [slot for slot in plan_slots(plan) if plan[slot - 4] == "B"]
            errors = [slot for slot in plan_slots(plan) if model.expect[slot].header_error]
            assert errors == bad, f"{where}: header errors in slots {errors}, expected {bad}"
            assert sorted(model.presented) == [slot for slot in plan_slots(plan) if plan[slot - 4] != "x"], (
                f"{where}: cells took slots {sorted(model.presented)}")
