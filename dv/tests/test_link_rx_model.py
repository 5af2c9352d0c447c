"""Receive model: run of lost headers and PCS flags on cut cells."""

import random

import numpy as np

from model.cell_format import CELL_DATA, PAYLOAD_DATA_BYTES, UP_FIELDS, build_cell, data_payload, flip_bit, pack_fields
from model.link_rx_model import EV_FRAMING, EV_PCS, LINK_FRAMING_LOST, LINK_HEADER_LOST, LinkRxModel, PinStream
from tb import pcs as pcs_model

CYCLES = 4 * 48


def data_cell(rng):
    fields = pack_fields(UP_FIELDS, {"type": CELL_DATA, "dest": rng.randrange(8), "stamp": rng.randrange(256)})
    return build_cell(fields, data_payload(rng.randbytes(PAYLOAD_DATA_BYTES)))


def word0_cycle(slot, phase=0):
    return 4 * slot - 2 - phase


def lost_slots(model):
    return [slot for slot in range(model.slots) if model.expect[slot].link >> LINK_HEADER_LOST & 1]


def put_plan(stream, rng, plan, first_slot, phase=0):
    """Put one cell a slot from `first_slot`: G whole, B header CRC error, D cut after word 0, S cut after
    word 0 by a stray start-of-cell whose fragment the next cell cuts, x nothing."""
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


def test_discarded_cells_take_the_run():
    """Cells cut after word 0 at every phase raise header_lost from the slot of the third, and the first
    whole cell clears it; the missing start-of-cell rule never fires."""
    rng = random.Random(3)
    for phase in range(4):
        stream = PinStream(CYCLES)
        put_plan(stream, rng, "GGG" + "D" * 20 + "G" * 10, 4, phase)
        model = LinkRxModel(stream)
        print(f"phase {phase}: header_lost in slots {lost_slots(model)}")
        assert lost_slots(model) == list(range(9, 27)), f"phase {phase}: header_lost in slots {lost_slots(model)}"
        framing_lost = [slot for slot in range(6, 37) if model.expect[slot].link >> LINK_FRAMING_LOST & 1]
        assert not framing_lost, f"phase {phase}: framing_lost in slots {framing_lost}"


def test_stray_start_of_cell_takes_the_run():
    """A stray start-of-cell on word 1 of every cell cuts the cell and its fragment before the slot: two
    framing errors a slot, and header_lost from the slot of the third cut cell."""
    rng = random.Random(4)
    stream = PinStream(CYCLES)
    put_plan(stream, rng, "GGG" + "S" * 20 + "G" * 10, 4)
    model = LinkRxModel(stream)
    assert lost_slots(model) == list(range(9, 27)), f"header_lost in slots {lost_slots(model)}"
    framing = [sum(1 for cycle in model.framing_cycles if 4 * slot - 4 <= cycle < 4 * slot) for slot in range(7, 28)]
    print(f"framing errors in the cycles 4s - 4 to 4s - 1 of slots 7 to 27: {framing}")
    assert framing == [1] + [2] * 19 + [1], f"framing errors per slot {framing}"


def test_mixed_runs():
    """Discarded, header error, discarded makes a run of three; two discarded cells and a good one do not,
    and a slot without a cell or a cut leaves the run as it is."""
    rng = random.Random(5)
    cases = (("GDBDG", [7]), ("GDDGDDG", []), ("GDxDxBG", [9]), ("GBDxG", []))
    for plan, lost in cases:
        stream = PinStream(CYCLES)
        put_plan(stream, rng, plan, 4)
        model = LinkRxModel(stream)
        seen = lost_slots(model)
        assert seen == lost, f"plan {plan}: header_lost in slots {seen}, expected {lost}"


def test_link_down_clears_the_run():
    """Two discarded cells, link_up low in the boundary cycle of the next slot, then two more: no run of three."""
    rng = random.Random(6)
    stream = PinStream(CYCLES)
    put_plan(stream, rng, "GDDxDDG", 4)
    stream.set_link(word0_cycle(7) + 1, word0_cycle(7) + 2, 0)
    model = LinkRxModel(stream)
    assert lost_slots(model) == [], f"header_lost in slots {lost_slots(model)}"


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
    models take the same slots and count the same cuts, and a cut after word 0 discards the cell."""
    rng = random.Random(8)
    for phase in range(4):
        for word in (1, 2, 3):
            port = pcs_model.PcsPort(0, phase, np.random.Generator(np.random.PCG64(phase)))
            stream = PinStream(4 * 16)
            for slot in range(2, 12):
                cell = data_cell(rng)
                if slot in (5, 6, 7):
                    port.schedule(slot, pcs_model.FRAMING_CUT, word)
                port.load_cell(slot, cell, CELL_DATA)
                for index in range(4):
                    flags = port.uplink_word(index)
                    cycle = port.word_cycle(slot, index)
                    stream.valid[cycle], stream.sop[cycle] = flags.valid, flags.sop
                    stream.data[cycle] = int.from_bytes(flags.data, "little")
            model = LinkRxModel(stream)
            taken, cut = port.framing_outcome()
            where = f"card phase {phase}, cut from word {word}"
            assert len(cut) == len(model.framing_cycles) == 3, f"{where}: cuts {len(cut)} and {len(model.framing_cycles)}"
            for slot in (5, 6, 7):
                frame, cell = taken.get(slot), model.presented.get(slot)
                assert (frame is None) == (cell is None), f"{where} slot {slot}: PCS model {frame}, receive model {cell}"
                if word == 1:
                    assert cell is None, f"{where} slot {slot}: a cell cut after word 0 took its slot"
            if word == 1:
                assert lost_slots(model) == [7], f"{where}: header_lost in slots {lost_slots(model)}"
