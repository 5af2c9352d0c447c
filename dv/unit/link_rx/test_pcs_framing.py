"""Framing agreement between the receive model and the PCS model."""

import random

import numpy as np

from model import cell_format
from model.link_rx_model import LinkRxModel, PinStream
from tb import pcs as pcs_model

RUNS = 1500
FIRST_SLOT = 2
LAST_SLOT = 12


def card_stream(rng, seed):
    """Return a PCS port with framing faults on about half its cells and the pins it presents."""
    port = pcs_model.PcsPort(0, rng.randrange(4), np.random.Generator(np.random.PCG64(seed)))
    cells = {}
    for slot in range(FIRST_SLOT, LAST_SLOT):
        header = cell_format.pack_fields(cell_format.UP_FIELDS, {"type": cell_format.CELL_DATA, "stamp": slot})
        cells[slot] = cell_format.build_cell(header, cell_format.data_payload(rng.randbytes(236)))
        if rng.random() < 0.5:
            for _ in range(rng.randrange(1, 3)):
                port.schedule(slot, rng.choice((pcs_model.FRAMING_GAP, pcs_model.FRAMING_SOP)), rng.randrange(1, 4))
        port.load_cell(slot, cells[slot], cell_format.CELL_DATA)

    # Put every word on the pins at the card's phase
    stream = PinStream(4 * (LAST_SLOT + 3))
    for slot, cell in cells.items():
        whole = ([cell[64 * word:64 * (word + 1)] for word in range(4)], [[1, int(word == 0), 0] for word in range(4)])
        words, flags = port.framed.get(slot, whole)
        for word in range(4):
            valid, sop, _ = flags[word]
            if valid:
                cycle = port.word_cycle(slot, word)
                stream.valid[cycle] = 1
                stream.sop[cycle] = sop
                stream.data[cycle] = int.from_bytes(words[word], "little")
    return port, stream


def test_framing_outcome_agrees():
    """Random gaps and stray start-of-cells at every card phase: the PCS model's frames take the same slots
    with the same cut, late flag and word 0 as the receive model's cells, and both count the same cuts."""
    rng = random.Random(41)
    late = 0
    for run in range(RUNS):
        port, stream = card_stream(rng, run)
        model = LinkRxModel(stream)
        taken, cut = port.framing_outcome()
        assert len(cut) == len(model.framing_cycles), (
            f"run {run} phase {port.phase}: PCS model cuts {len(cut)} frames, receive model {len(model.framing_cycles)}")
        for slot in sorted(port.framed):
            frame = taken.get(slot)
            cell = model.presented.get(slot)
            seen = None if frame is None else (frame.cut, frame.late, frame.words[0])
            want = None if cell is None else (cell.cut_index, cell.cut_cycle is not None,
                                              cell.words[0].to_bytes(cell_format.WORD_BYTES, "little"))
            assert seen == want, f"run {run} phase {port.phase} slot {slot}: PCS model {seen and seen[:2]}, " \
                                 f"receive model {want and want[:2]}"
            late += int(frame is not None and frame.late)
    print(f"{RUNS} runs agree, {late} frames cut late")
    assert late > RUNS // 10
