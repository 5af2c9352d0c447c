"""PCS model of one fabric link: word serialization, card phase, link status and error injection.

The uplink carries one word per cycle. A card at phase p (0 to 3) puts word k of the cell that enters
the crossbar in slot s on the receive pins in cycle 4s - 2 - p + k (interface specification, Receive
and alignment), so its cells are back to back and it keeps its phase. The downlink cell of tx slot t
has word k in cycle 4t + 3 + k.

Every injected fault is written to ``PcsPort.injections`` so tests can predict the fabric's counters
exactly.
"""

from dataclasses import dataclass

from tb import crc

# Injection kinds on the uplink
HEADER_BIT = "header_bit"  # flip one bit of bytes 0-15: header error
PAYLOAD_BIT = "payload_bit"  # flip one bit of bytes 16-255: payload error on a data cell
PCS_HEADER = "pcs_header"  # PCS error flag on word 0: header error
PCS_PAYLOAD = "pcs_payload"  # PCS error flag on word 1, 2 or 3: payload error on a data cell
FRAMING_GAP = "framing_gap"  # valid low on word 1 (or the word named): words not back to back
FRAMING_SOP = "framing_sop"  # start-of-cell also on word 2 (or the word named): start-of-cell inside a cell
FRAMING_CUT = "framing_cut"  # valid low from word 1 (or the word named) to the cell's end: the cell ends early
LINK_DOWN = "link_down"  # cell sent while link_up is low: the PCS presents no valid word, the cell is lost
LINK_SILENT = "link_silent"  # cell built while sending is off: link_up stays high, no word reaches the pins
LINK_CUT = "link_cut"  # link_up low for word 1 (or the word named, 0 to 3) only, valid low after it: no framing error
UPLINK_KINDS = (HEADER_BIT, PAYLOAD_BIT, PCS_HEADER, PCS_PAYLOAD, FRAMING_GAP, FRAMING_SOP, FRAMING_CUT, LINK_DOWN,
                LINK_SILENT, LINK_CUT)
# Kinds that a schedule call may aim at one word
WORD_KINDS = (PCS_PAYLOAD, FRAMING_GAP, FRAMING_SOP, FRAMING_CUT, LINK_CUT)

# Injection kind on the downlink, applied before the card reads the cell
DOWN_HEADER_BIT = "down_header_bit"

# Word 1 reaches the pins before the cell's slot begins at every phase, so a gap there always discards
# the cell; a later cut is forwarded marked (interface specification, Receive and alignment)
FRAMING_GAP_WORD = 1
FRAMING_SOP_WORD = 2
LINK_CUT_WORD = 1


@dataclass
class Injection:
    """One injected fault: slot the cell enters (uplink) or tx slot (downlink), kind, and the cell it hit."""

    slot: int
    port: int
    kind: str
    cell_type: int
    detail: int


@dataclass
class Frame:
    """Words the fabric takes as one cell: from a start-of-cell to four words or to a cut.

    `slot` is the slot its word 0 aligns to, `source` the card slot and word it began with, `cut` the
    word at which a gap, a start-of-cell or link_up low cut it (None when whole), `late` whether the cut came
    in or after the first cycle of its slot, `words` its words with those from the cut on zero, and `by_link`
    whether link_up low made the cut, which is no framing error."""

    slot: int
    source: tuple
    cut: int
    late: bool
    words: list
    by_link: bool = False

    @property
    def takes_slot(self):
        """True when the frame reaches the crossbar as the cell of its slot."""
        return self.cut is None or self.late

    @property
    def header(self):
        """(header field value, CRC-16 good) of the frame's word 0."""
        return crc.header_fields(self.words[0])


@dataclass
class UplinkWord:
    """Pin values of one port for one cycle."""

    valid: int
    sop: int
    error: int
    data: bytes
    link_drop: int = 0


IDLE_WORD = bytes(crc.WORD_BYTES)
SILENT = UplinkWord(0, 0, 0, IDLE_WORD)


class PcsPort:
    """PCS of one port.

    Attributes a test may set:
      phase: the card's word phase (0 to 3), fixed per card.
      link_up: level driven on pcs_rx_link_up; while it is low the PCS presents no valid word and
        cells the card sends are lost on the link (logged as LINK_DOWN).
      sending: False stops the uplink (valid low) from the next cell boundary on, which the fabric sees
        as framing loss; every cell the card builds meanwhile is lost (logged as LINK_SILENT).
      header_error_rate, payload_error_rate, pcs_header_rate, pcs_payload_rate: per-cell probability
        of that uplink fault; down_header_error_rate likewise on downlink headers.
      errors_enabled: random faults are drawn only while this is True.
    One-shot faults: ``schedule(slot, kind)`` hits the cell entering in that slot (uplink kinds) or the
    downlink cell of that tx slot (DOWN_HEADER_BIT); ``schedule(slot, kind, word)`` places a framing
    fault, a link cut or a payload PCS flag on word 1, 2 or 3, or a link cut on word 0. Cells hit by a framing fault or a link cut
    are kept in ``framed`` ({slot: (words, flags)}, flags as on the pins) for the receive model of
    ``framing_outcome``. A link cut drives pcs_rx_link_up low in the cycle of its word alone, through
    ``UplinkWord.link_drop``, while the word itself stays on the pins with valid high.
    """

    def __init__(self, port, phase, rng):
        self.port = port
        self.phase = phase
        self.rng = rng
        self.link_up = 1
        self.sending = True
        self.header_error_rate = 0.0
        self.payload_error_rate = 0.0
        self.pcs_header_rate = 0.0
        self.pcs_payload_rate = 0.0
        self.down_header_error_rate = 0.0
        self.errors_enabled = False
        self.scheduled = {}
        self.injections = []
        self.framed = {}
        self.loaded = 0
        self.first_load_slot = None
        self._words = None
        self._flags = None
        self._link_cut = None
        self._down_words = []

    def schedule(self, slot, kind, word=None):
        """Inject fault `kind` into the cell of `slot` (entering slot on the uplink, tx slot on the downlink);
        `word` picks the word of a framing fault or a payload PCS flag."""
        if word is not None and kind not in WORD_KINDS:
            raise ValueError(f"port {self.port}: only a framing fault, a link cut or a payload PCS flag takes a word, "
                             f"not {kind}")
        # Only a link cut may fall on word 0, where it keeps the whole cell off the link
        first_word = 0 if kind == LINK_CUT else 1
        if word is not None and not first_word <= word < crc.CELL_WORDS:
            raise ValueError(f"port {self.port}: {kind} on word {word}, expected {first_word} to 3")
        self.scheduled.setdefault(slot, []).append((kind, word))

    def injected(self, kind=None, cell_type=None, first_slot=0, last_slot=None):
        """Return the injections of a kind and cell type within a slot range (None matches every value)."""
        return [
            injection
            for injection in self.injections
            if (kind is None or injection.kind == kind)
            and (cell_type is None or injection.cell_type == cell_type)
            and injection.slot >= first_slot
            and (last_slot is None or injection.slot <= last_slot)
        ]

    def _draw(self, rate):
        return rate > 0.0 and self.errors_enabled and self.rng.random() < rate

    def _uplink_faults(self, slot):
        kinds = list(self.scheduled.pop(slot, ()))
        for kind, rate in (
            (HEADER_BIT, self.header_error_rate),
            (PAYLOAD_BIT, self.payload_error_rate),
            (PCS_HEADER, self.pcs_header_rate),
            (PCS_PAYLOAD, self.pcs_payload_rate),
        ):
            if self._draw(rate):
                kinds.append((kind, None))
        return kinds

    def load_cell(self, slot, cell, cell_type):
        """Serialize the cell entering in `slot`, applying the faults due for it."""
        flags = [[1, 1 if word == 0 else 0, 0] for word in range(crc.CELL_WORDS)]
        link_cut = None
        if not self.link_up:
            self.injections.append(Injection(slot, self.port, LINK_DOWN, cell_type, 0))
            self._words = None
            return
        for kind, word in self._uplink_faults(slot):
            if kind == HEADER_BIT:
                detail = int(self.rng.integers(0, crc.HDR_BYTES * 8))
                cell = crc.flip_bit(cell, detail)
            elif kind == PAYLOAD_BIT:
                detail = int(self.rng.integers(crc.HDR_BYTES * 8, crc.CELL_BYTES * 8))
                cell = crc.flip_bit(cell, detail)
            elif kind == PCS_HEADER:
                detail = 0
                flags[0][2] = 1
            elif kind == PCS_PAYLOAD:
                detail = int(self.rng.integers(1, crc.CELL_WORDS)) if word is None else word
                flags[detail][2] = 1
            elif kind == FRAMING_GAP:
                detail = FRAMING_GAP_WORD if word is None else word
                flags[detail][0] = 0
            elif kind == FRAMING_SOP:
                detail = FRAMING_SOP_WORD if word is None else word
                flags[detail][1] = 1
            elif kind == FRAMING_CUT:
                detail = FRAMING_GAP_WORD if word is None else word
                for cut in range(detail, crc.CELL_WORDS):
                    flags[cut][0] = 0
            elif kind == LINK_CUT:
                detail = LINK_CUT_WORD if word is None else word
                link_cut = detail if link_cut is None else min(link_cut, detail)
                for cut in range(detail + 1, crc.CELL_WORDS):
                    flags[cut][0] = 0
            else:
                raise ValueError(f"port {self.port}: unknown uplink fault {kind}")
            self.injections.append(Injection(slot, self.port, kind, cell_type, detail))
        self._words = crc.cell_words(cell)
        self._flags = flags
        self._link_cut = link_cut
        if link_cut is not None or any(not valid or (sop and word) for word, (valid, sop, _) in enumerate(flags)):
            self.framed[slot] = (self._words, flags)
        self.loaded += 1
        if self.first_load_slot is None:
            self.first_load_slot = slot

    def uplink_word(self, word_index):
        """Return the UplinkWord for word `word_index` of the loaded cell."""
        if self._words is None:
            return SILENT
        valid, sop, error = self._flags[word_index]
        link_drop = int(word_index == self._link_cut)
        if not valid:
            return UplinkWord(0, 0, 0, IDLE_WORD, link_drop)
        return UplinkWord(1, sop, error, self._words[word_index], link_drop)

    def stop(self):
        """Drop the loaded cell, as a link that went quiet."""
        self._words = None

    def silence(self, slot, cell_type):
        """Lose the cell entering in `slot` on a link that sends nothing while link_up stays high."""
        self.injections.append(Injection(slot, self.port, LINK_SILENT, cell_type, 0))
        self._words = None

    def word_cycle(self, slot, word):
        """Cycle in which word `word` of the cell entering in `slot` is on the receive pins."""
        return crc.CELL_WORDS * slot - 2 - self.phase + word

    def framing_outcome(self):
        """Delineate the uplink around every cell in ``framed`` as the receive link must, and return
        (frames by the slot they take, every frame cut by a framing error). A frame cut by link_up low is
        never in the second list, and it takes its slot only when cut late. A run of framed cells is replayed
        from the whole cell before it to the whole cell after it."""
        taken = {}
        cut = []
        slots = sorted(self.framed)
        index = 0
        while index < len(slots):
            last = index
            while last + 1 < len(slots) and slots[last + 1] == slots[last] + 1:
                last += 1
            for frame in self._delineate(slots[index] - 1, slots[last] + 1):
                # Leave the whole cells around the run to the card's own record
                if frame.takes_slot and frame.source[0] in self.framed:
                    if frame.slot in taken:
                        raise ValueError(f"port {self.port}: two frames take slot {frame.slot}")
                    taken[frame.slot] = frame
                if frame.cut is not None and not frame.by_link:
                    cut.append(frame)
            index = last + 1
        return taken, cut

    def _delineate(self, first_slot, last_slot):
        frames = []
        current = None
        link_cuts = {}
        for injection in self.injected(LINK_CUT):
            link_cuts[injection.slot] = min(injection.detail, link_cuts.get(injection.slot, injection.detail))

        # Close the open frame at a cut
        def close(word_index, cycle, by_link):
            slot, source, words = current
            late = cycle >= crc.CELL_WORDS * slot
            words = words + [IDLE_WORD] * (crc.CELL_WORDS - word_index)
            frames.append(Frame(slot, source, word_index, late, words, by_link))

        for cell_slot in range(first_slot, last_slot + 1):
            words, flags = self.framed.get(cell_slot, (None, None))
            for word_index in range(crc.CELL_WORDS):
                valid, sop = (1, int(word_index == 0)) if flags is None else flags[word_index][:2]
                # Ignore a word sent while link_up is low
                link_drop = link_cuts.get(cell_slot) == word_index
                valid = valid and not link_drop
                data = words[word_index] if words is not None else None
                cycle = self.word_cycle(cell_slot, word_index)
                if current is not None and not (valid and not sop):
                    close(len(current[2]), cycle, link_drop)
                    current = None
                if valid and sop:
                    current = (-(-(cycle + 2) // crc.CELL_WORDS), (cell_slot, word_index), [])
                if current is not None and valid:
                    current[2].append(data)
                    if len(current[2]) == crc.CELL_WORDS:
                        slot, source, frame_words = current
                        frames.append(Frame(slot, source, None, False, frame_words))
                        current = None
        if current is not None:
            raise ValueError(f"port {self.port}: frame open at the end of slot {last_slot}")
        return frames

    def downlink_header(self, tx_slot, header):
        """Return the 16 header bytes the card reads for tx slot `tx_slot`, after downlink faults."""
        kinds = list(self.scheduled.pop(("down", tx_slot), ()))
        if self._draw(self.down_header_error_rate):
            kinds.append(DOWN_HEADER_BIT)
        fields, _ = crc.header_fields(header)
        cell_type = (fields >> crc.DOWN_TYPE_LOW) & crc.TYPE_MASK
        for kind in kinds:
            detail = int(self.rng.integers(0, crc.HDR_BYTES * 8))
            header = crc.flip_bit(header, detail)
            self.injections.append(Injection(tx_slot, self.port, kind, cell_type, detail))
        return header

    def schedule_downlink(self, tx_slot):
        """Corrupt one header bit of the downlink cell of `tx_slot` before the card reads it."""
        self.scheduled.setdefault(("down", tx_slot), []).append(DOWN_HEADER_BIT)
