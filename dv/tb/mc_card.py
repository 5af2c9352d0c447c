"""Line card multicast queues."""

from dataclasses import dataclass

from tb.mc_header import McReport

SEQ_MOD = 256
STAMP_MOD = 256
KNOWN_RANGE = 64
OLDEST_PERIOD = 4
NCLASSES = 2
FENCE_DOWN = 0
FENCE_RESYNC = 1


@dataclass
class McCardCell:
    """One MC cell held by the card. `index` is the card's running number of the cell in its class,
    so its sequence number is index mod 256."""

    uid: int
    cls: int
    index: int
    group: int
    arrival: int
    reported: bool = False
    released: bool = False
    answered: bool = False
    pending: int = 0

    @property
    def seq(self):
        """Return the 8-bit sequence number."""
        return self.index % SEQ_MOD


@dataclass
class McCardGrant:
    """An MC grant as the card read it, and the cell it names if the card held it then."""

    tx_slot: int
    answer_slot: int
    cls: int
    seq: int
    stamp: int
    cell: McCardCell = None


@dataclass
class McUplink:
    """The MC side of one uplink cell: the MC cell sent (or None), the MC report and the freed class."""

    cell: McCardCell
    stamp: int
    report: McReport
    report_uid: int
    freed_cls: int


class McCardQueues:
    """MC queues of one card, per class, with numbering, reports, answers and drops.

    The card acts on a good header that shows its port DOWN only when the good header of the tx slot
    before it showed DOWN too, because the first one carries the released count from before the input
    fence moves it; of the first one it takes the grant alone. After a reset the card holds its new
    cells unnumbered, sends no MC report and answers MC grants idle until it acts on a DOWN header, and
    numbers its cells from that header's released count. With `act_on_first_down` it acts on every
    good DOWN header."""

    def __init__(self, port, latency, fail=None, known_range=KNOWN_RANGE, act_on_first_down=False):
        self.port = port
        self.latency = latency
        self.fail = fail or self._raise
        self.known_range = known_range
        self.act_on_first_down = act_on_first_down
        self.last_good = None
        self.queues = [[] for _ in range(NCLASSES)]
        self.unnumbered = []
        self.next_index = [0] * NCLASSES
        self.released_index = [0] * NCLASSES
        self.numbered = True
        self.needs_down = False
        self.grants = {}
        self.cells_sent = 0
        self.oldest_turn = 0
        self.walk_turn = 0
        self.walk_after = [None] * NCLASSES
        self.dropped = []
        self.lost = []
        self.read_released = [0] * NCLASSES
        self.report_log = []

    @staticmethod
    def _raise(message):
        raise AssertionError(message)

    # Queue

    def arrive(self, cls, group, slot, uid):
        """Queue one MC cell of `group` at the tail of class `cls`."""
        if not self.numbered:
            self.unnumbered.append((uid, cls, group, slot))
            return
        self.queues[cls].append(McCardCell(uid, cls, self.next_index[cls], group, slot))
        self.next_index[cls] += 1

    def held(self):
        """Return the number of MC cells held, numbered or not."""
        return sum(len(queue) for queue in self.queues) + len(self.unnumbered)

    def unreleased(self, cls):
        """Return the held cells of the class that the released count has not passed, oldest first."""
        return [cell for cell in self.queues[cls] if not cell.released]

    def reportable(self, cls):
        """Return the unreleased cells of the class less than 64 past the released count."""
        limit = self.released_index[cls] + self.known_range
        return [cell for cell in self.unreleased(cls) if cell.index < limit]

    def reset(self):
        """Lose every MC cell and grant, as a card reset does."""
        for queue in self.queues:
            self.lost.extend(cell.uid for cell in queue)
            queue.clear()
        self.lost.extend(uid for uid, *_ in self.unnumbered)
        self.unnumbered = []
        self.grants.clear()
        self.last_good = None
        self.numbered = False
        self.needs_down = False
        self.cells_sent = 0
        self.oldest_turn = 0
        self.walk_turn = 0
        self.walk_after = [None] * NCLASSES

    # Uplink

    def uplink(self, slot):
        """Return the MC side of the uplink cell that enters in `slot`: the answer, then the report."""
        grant = self.grants.pop(slot, None)
        sent = None
        stamp = 0
        if grant is not None and grant.cell is not None:
            sent = grant.cell
            stamp = grant.stamp
            sent.pending -= 1
            sent.answered = True
            self._drop(sent.cls)
        cell = self._choose_report() if self.numbered else None
        report = McReport() if cell is None else McReport(1, cell.cls, cell.seq, cell.group)
        if cell is not None:
            cell.reported = True
        self.report_log.append((slot, self.cells_sent, None if cell is None else (cell.cls, cell.index)))
        freed_cls = self.cells_sent % NCLASSES
        self.cells_sent += 1
        return McUplink(sent, stamp, report, None if cell is None else cell.uid, freed_cls)

    def _choose_report(self):
        """Pick the cell that the next MC report names."""
        if self.cells_sent % OLDEST_PERIOD == 0:
            turn = self.oldest_turn
            self.oldest_turn = 1 - turn
            for cls in (turn, 1 - turn):
                cells = self.reportable(cls)
                if cells:
                    return cells[0]
        fresh = [cell for cls in range(NCLASSES) for cell in self.reportable(cls) if not cell.reported]
        if fresh:
            return min(fresh, key=lambda cell: (cell.arrival, cell.uid))
        turn = self.walk_turn
        self.walk_turn = 1 - turn
        for cls in (turn, 1 - turn):
            cells = self.reportable(cls)
            if not cells:
                continue
            after = [cell for cell in cells if self.walk_after[cls] is not None and cell.index > self.walk_after[cls]]
            chosen = after[0] if after else cells[0]
            self.walk_after[cls] = chosen.index
            return chosen
        return None

    # Downlink

    def downlink(self, tx_slot, header_ok, fence_state, released, grant=None):
        """Read the MC fields of the downlink header of `tx_slot`.

        grant: None or (cls, seq, stamp) of an MC grant."""
        if not header_ok:
            return
        if grant is not None:
            cls, seq, stamp = grant
            answer_slot = tx_slot + self.latency
            if stamp != answer_slot % STAMP_MOD:
                self.fail(f"tx slot {tx_slot} port {self.port}: MC grant stamp {stamp:#x} for answer slot {answer_slot}")
            cell = self._lookup(cls, seq) if self.numbered else None
            if cell is not None:
                cell.pending += 1
            self.grants[answer_slot] = McCardGrant(tx_slot, answer_slot, cls, seq, stamp, cell)
        down_before = self.last_good == (tx_slot - 1, FENCE_DOWN)
        self.last_good = (tx_slot, fence_state)
        if fence_state == FENCE_DOWN and not (down_before or self.act_on_first_down):
            return
        self.read_released = list(released)
        if not self.numbered:
            if fence_state == FENCE_DOWN:
                self._number_from(released)
            elif fence_state == FENCE_RESYNC:
                self.needs_down = True
            return
        for cls in range(NCLASSES):
            if fence_state == FENCE_DOWN:
                self._down_header(cls, released[cls], tx_slot)
            else:
                self._release(cls, released[cls], tx_slot)
            self._drop(cls)

    def _lookup(self, cls, seq):
        """Return the held cell of class `cls` that `seq` names, read near the released count."""
        distance = (seq - self.released_index[cls]) % SEQ_MOD
        if distance >= SEQ_MOD // 2:
            distance -= SEQ_MOD
        index = self.released_index[cls] + distance
        for cell in self.queues[cls]:
            if cell.index == index:
                return cell
        return None

    def _release(self, cls, count, tx_slot):
        """Mark the cells that the released count has passed."""
        advance = (count - self.released_index[cls]) % SEQ_MOD
        if advance >= SEQ_MOD // 2:
            self.fail(f"tx slot {tx_slot} port {self.port} class {cls}: released count {count} behind "
                      f"{self.released_index[cls] % SEQ_MOD}")
            return
        if self.released_index[cls] + advance > self.next_index[cls]:
            self.fail(f"tx slot {tx_slot} port {self.port} class {cls}: released count {count} passes "
                      f"the next cell {self.next_index[cls] % SEQ_MOD}")
            return
        self.released_index[cls] += advance
        for cell in self.queues[cls]:
            if cell.index < self.released_index[cls]:
                cell.released = True

    def _down_header(self, cls, count, tx_slot):
        """Apply a header that shows the port DOWN. Every cell counts as not reported. A count that passes
        every answered cell and not the next number is taken as any released count; otherwise, as after
        a block reset, the answered cells and those older go once their grants are answered and the
        rest are numbered again from the count."""
        queue = self.queues[cls]
        for cell in queue:
            cell.reported = False
        advance = (count - self.released_index[cls]) % SEQ_MOD
        passed = self.released_index[cls] + advance
        answered = [k for k, cell in enumerate(queue) if cell.answered and not cell.released]
        if advance < SEQ_MOD // 2 and passed <= self.next_index[cls] and all(queue[k].index < passed for k in answered):
            self._release(cls, count, tx_slot)
            return
        youngest_answered = max(answered, default=-1)
        kept = []
        for k, cell in enumerate(queue):
            if cell.released or k <= youngest_answered:
                cell.released = True
            else:
                kept.append(cell)
        doomed = [cell.index for cell in queue if cell.released]
        if doomed:
            start = max(doomed) + 1
        else:
            start = kept[0].index if kept else self.next_index[cls]
        start += (count - start) % SEQ_MOD
        for k, cell in enumerate(kept):
            cell.index = start + k
        self.released_index[cls] = start
        self.next_index[cls] = start + len(kept)
        self.walk_after[cls] = None

    def _drop(self, cls):
        """Drop the released cells that owe no answer."""
        keep = []
        for cell in self.queues[cls]:
            if cell.released and cell.pending == 0:
                self.dropped.append(cell.uid)
            else:
                keep.append(cell)
        self.queues[cls] = keep

    def _number_from(self, released):
        """Number the cells held since a reset from the released counts read."""
        for cls in range(NCLASSES):
            index = self.next_index[cls] + (released[cls] - self.next_index[cls]) % SEQ_MOD
            self.next_index[cls] = index
            self.released_index[cls] = index
        self.numbered = True
        waiting, self.unnumbered = self.unnumbered, []
        for uid, cls, group, slot in waiting:
            self.arrive(cls, group, slot, uid)
