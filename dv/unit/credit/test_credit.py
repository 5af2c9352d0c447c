"""Unit tests of chx_credit against the credit reference model."""

import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model.credit_model import CreditModel
from model.params import NCLASSES

NPORTS = int(os.environ.get("CHX_NPORTS", "8"))
CREDIT_MASK = 0xFFFF
WATCHDOG_CYCLES = 400_000

(FATE_NONE, FATE_FORWARDED, FATE_EMPTY, FATE_MISMATCH, FATE_HEADER_ERROR, FATE_UNEXPECTED, FATE_FENCED,
 FATE_FENCED_SERVED) = range(8)
RETURN_FATES = [FATE_EMPTY, FATE_MISMATCH, FATE_HEADER_ERROR, FATE_FENCED, FATE_FENCED_SERVED]

GRANT_W = 7
ANSWER_W = 10
CREDIT_W = 16


def pack_grants(grants):
    value = 0
    for port, grant in enumerate(grants):
        if grant is not None:
            out, cls = grant
            value |= ((1 << 6) | (out << 1) | cls) << (port * GRANT_W)
    return value


def pack_answers(answers):
    value = 0
    for port, answer in enumerate(answers):
        if answer is not None:
            granted, out, cls, fate = answer
            value |= ((granted << 9) | (out << 4) | (cls << 3) | fate) << (port * ANSWER_W)
    return value


def pack_counts(counts):
    value = 0
    for out in range(NPORTS):
        for cls in range(NCLASSES):
            value |= (counts[out][cls] & CREDIT_MASK) << ((out * NCLASSES + cls) * CREDIT_W)
    return value


def unpack_counts(value):
    return [[(value >> ((out * NCLASSES + cls) * CREDIT_W)) & CREDIT_MASK for cls in range(NCLASSES)]
            for out in range(NPORTS)]


class CreditBench:
    """Drives the credit unit on the contract's cycle timeline and checks it against the model every slot.

    Slot s: freed counts held in cycles 4s..4s+3, answers strobed in cycle 4s+1, grants strobed in 4s+3.
    Both credit flags are read in cycle 4s, as commit reads them for the matching delivered in cycle 4s-1,
    and the grants strobed in cycle 4s+7 are chosen from that read. A class needs credit_available, or
    credit_available_two where the strobe of cycle 4s+3, not yet counted at the read, granted the same output
    and class. A limit change is staged at a slot boundary and loaded as csr loads it: cfg_apply in the last
    cycle of that slot, the live limit from the next cycle. With `staged_noise` the staged limits carry random
    values outside the apply cycle, which the unit must ignore."""

    def __init__(self, dut, seed, limit, latency_slots=3, outputs=NPORTS, check_delivered_early=True,
                 staged_noise=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CreditModel(NPORTS, limit)
        self.latency = latency_slots
        self.outputs = outputs
        self.check_delivered_early = check_delivered_early
        self.in_flight = {}
        self.cycle = 0
        self.card_freed = [[0] * NCLASSES for _ in range(NPORTS)]
        self.refused_expected = [0] * NPORTS
        self.checks = 0
        self.staged_noise = staged_noise
        self.staged = None
        self.applies = 0
        self.read = None
        self.strobed = set()
        self.held_for_two = 0

    async def start(self, clock=True):
        """Reset the unit; the first bench of a test starts the clock, later ones reset it under traffic."""
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        else:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.cfg_credit_limit.value = pack_counts(self.model.limit)
        dut.cfg_staged_credit_limit.value = pack_counts(self.model.limit)
        dut.cfg_apply.value = 0
        dut.commit_slot_grant.value = 0
        dut.commit_grant_strobe.value = 0
        dut.slot_answer.value = 0
        dut.slot_answer_strobe.value = 0
        dut.rx_credit_freed_valid.value = 0
        dut.rx_credit_freed.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def next_cycle(self):
        """Wait for the next rising edge; inputs written after it are sampled at the edge that follows."""
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle > WATCHDOG_CYCLES:
            raise AssertionError(f"watchdog: test still running after {WATCHDOG_CYCLES} cycles")

    def card_counts(self, bogus_rate):
        """Freed counts of every egress card: delivered cells it has let go of, now and then a bogus count."""
        counts = [[0] * NCLASSES for _ in range(NPORTS)]
        for out in range(self.outputs):
            for cls in range(NCLASSES):
                unfreed = (self.model.delivered[out][cls] - self.card_freed[out][cls]) & CREDIT_MASK
                self.card_freed[out][cls] = (self.card_freed[out][cls] + self.rng.randint(0, unfreed)) & CREDIT_MASK
                counts[out][cls] = self.card_freed[out][cls]
            if self.rng.random() < bogus_rate:
                cls = self.rng.randrange(NCLASSES)
                counts[out][cls] = (self.model.granted[out][cls] + self.rng.randint(1, 200)) & CREDIT_MASK
        return counts

    def drive_staged_noise(self):
        if self.staged_noise:
            self.dut.cfg_staged_credit_limit.value = self.rng.getrandbits(NPORTS * NCLASSES * CREDIT_W)

    async def run_slot(self, slot, freed_valid_rate=0.8, bogus_rate=0.02, forward_rate=0.8,
                       grant_rate=0.9, hot_pair=None, limits=None, freed_offsets=None):
        """Run slot `slot`; `limits` lists (output, class, limit) to stage at its start and apply at its end."""
        dut = self.dut
        rng = self.rng
        model = self.model

        # Cycle 4s: the previous slot is complete; load a limit applied at its end and take this slot's freed counts
        await self.next_cycle()
        dut.commit_grant_strobe.value = 0
        if self.staged is not None:
            dut.cfg_apply.value = 0
            dut.cfg_credit_limit.value = pack_counts(self.staged)
            model.limit = self.staged
            self.staged = None
            self.applies += 1
        if limits is not None:
            self.staged = [row[:] for row in model.limit]
            for out, cls, limit in limits:
                self.staged[out][cls] = limit
        self.drive_staged_noise()
        freed_counts = self.card_counts(bogus_rate)
        freed_valid = 0
        for out in range(self.outputs):
            if rng.random() < freed_valid_rate:
                freed_valid |= 1 << out

        # Set chosen outputs' counts relative to granted, which no answer of this slot may change
        for out, offsets in (freed_offsets or {}).items():
            assert forward_rate == 1.0, "freed offsets need every answer forwarded"
            freed_counts[out] = [(model.granted[out][cls] + offsets[cls]) & CREDIT_MASK for cls in range(NCLASSES)]
            freed_valid |= 1 << out
        dut.rx_credit_freed_valid.value = freed_valid
        dut.rx_credit_freed.value = pack_counts(freed_counts)
        await ReadOnly()
        self.check_state(slot - 1)
        chosen_from = self.read
        self.read = (int(dut.credit_available.value.to_unsigned()), int(dut.credit_available_two.value.to_unsigned()))

        # Cycle 4s+1: answers of the grants issued L slots ago, and some ungranted answers
        await self.next_cycle()
        answers = [None] * NPORTS
        for port, out, cls in self.in_flight.pop(slot, []):
            fate = FATE_FORWARDED if rng.random() < forward_rate else rng.choice(RETURN_FATES)
            answers[port] = (1, out, cls, fate)
            model.answer(out, cls, fate == FATE_FORWARDED)
        for port in range(NPORTS):
            if answers[port] is None and rng.random() < 0.2:
                answers[port] = (0, rng.randrange(NPORTS), rng.randrange(NCLASSES),
                                 rng.choice([FATE_NONE, FATE_UNEXPECTED, FATE_HEADER_ERROR]))
        dut.slot_answer.value = pack_answers(answers)
        dut.slot_answer_strobe.value = 1
        self.drive_staged_noise()

        # Cycle 4s+2: delivered counts include this slot's answers; freed counts are judged after them
        await self.next_cycle()
        dut.slot_answer_strobe.value = 0
        self.drive_staged_noise()
        if self.check_delivered_early:
            await ReadOnly()
            self.check_counts("delivered", dut.credit_tx_delivered, model.delivered, slot)
        for out in range(self.outputs):
            if (freed_valid >> out) & 1 and not model.freed_report(out, freed_counts[out]):
                self.refused_expected[out] += 1

        # Cycle 4s+3: grant strobe for tx slot s+1 from the read of slot s-1, one grant per input and output
        await self.next_cycle()
        grants = [None] * NPORTS
        inputs = list(range(NPORTS))
        rng.shuffle(inputs)
        outputs = list(range(self.outputs)) if chosen_from is not None else []
        rng.shuffle(outputs)
        for port, out in zip(inputs, outputs):
            classes = [cls for cls in range(NCLASSES) if self.read_credit(chosen_from, out, cls)]
            if hot_pair is not None and out == hot_pair[0]:
                classes = [hot_pair[1]] if hot_pair[1] in classes else []
            if classes and rng.random() < grant_rate:
                cls = rng.choice(classes)
                grants[port] = (out, cls)
                model.grant(out, cls)
                self.in_flight.setdefault(slot + 1 + self.latency, []).append((port, out, cls))
        dut.commit_slot_grant.value = pack_grants(grants)
        dut.commit_grant_strobe.value = 1
        self.strobed = {grant for grant in grants if grant is not None}

        # Raise the apply strobe with the grants, as csr does in the last cycle of the slot
        if self.staged is not None:
            dut.cfg_staged_credit_limit.value = pack_counts(self.staged)
            dut.cfg_apply.value = 1
        else:
            self.drive_staged_noise()
        await ReadOnly()
        refused = int(dut.credit_csr_freed_refused.value.to_unsigned())
        for out in range(NPORTS):
            got = (refused >> out) & 1
            want = self.refused_expected[out]
            assert got == want, f"slot {slot} output {out}: freed refusal pulse {got}, model expects {want}"
            self.refused_expected[out] = 0

    def read_credit(self, read, out, cls):
        """Credit for one more grant in a read: the flag for two cells where the strobe before granted there."""
        available, available_two = ((flags >> (out * NCLASSES + cls)) & 1 for flags in read)
        if (out, cls) not in self.strobed:
            return available
        if available and not available_two:
            self.held_for_two += 1
        return available_two

    def check_state(self, slot):
        """Both availability flags, freed and delivered counts after every event of `slot` and its grant strobe."""
        model = self.model
        for name, signal, expected in (("credit_available", self.dut.credit_available, model.has_credit),
                                       ("credit_available_two", self.dut.credit_available_two,
                                        model.has_credit_two)):
            flags = int(signal.value.to_unsigned())
            for out in range(NPORTS):
                for cls in range(NCLASSES):
                    got = (flags >> (out * NCLASSES + cls)) & 1
                    want = int(expected(out, cls))
                    assert got == want, (
                        f"slot {slot} output {out} class {cls}: {name} {got}, model {want} "
                        f"(granted {model.granted[out][cls]}, freed {model.freed[out][cls]}, "
                        f"limit {model.limit[out][cls]})")
        self.check_counts("freed", self.dut.credit_tx_freed, self.model.freed, slot)
        self.check_counts("delivered", self.dut.credit_tx_delivered, self.model.delivered, slot)
        self.checks += 1

    def check_counts(self, name, signal, expected, slot):
        got = unpack_counts(int(signal.value.to_unsigned()))
        for out in range(NPORTS):
            for cls in range(NCLASSES):
                assert got[out][cls] == expected[out][cls], (
                    f"slot {slot} output {out} class {cls}: {name} {got[out][cls]}, model {expected[out][cls]}")


@cocotb.test()
async def random_traffic(dut):
    """Checks availability, delivered and freed counts and refusals every slot under random grants, answers
    of every fate, lost and bogus freed counts, and limit changes that leave outstanding above the limit."""
    bench = CreditBench(dut, seed=11, limit=6, staged_noise=True)
    await bench.start()
    for slot in range(1, 3001):
        limits = None
        if slot == 1000:
            limits = [(out, 0, 2) for out in range(NPORTS)] + [(out, 1, 40) for out in range(NPORTS)]
        if slot == 2000:
            limits = [(out, 0, 64) for out in range(NPORTS)] + [(out, 1, 1) for out in range(NPORTS)]
        lost = 1500 <= slot < 1700
        await bench.run_slot(slot, freed_valid_rate=0.0 if lost else 0.8, limits=limits)
        if slot % 500 == 0:
            dut._log.info("random_traffic: slot %d, %d slot checks passed, %d grants held for the flag for two",
                          slot, bench.checks, bench.held_for_two)
    assert bench.held_for_two > 0, "no grant was held back by credit_available_two, so that rule was not reached"


@cocotb.test()
async def limit_applies(dut):
    """Raises a class-0 limit by one on an output that has used all its credit: the new limit is read in the
    first cycle after the apply and allows exactly one more grant. That grant is strobed in the second slot
    after the apply, because the strobe of the first slot was chosen from the read before it, and the read
    after the grant has credit for one cell but not two, so the next strobe holds back. Then applies random
    limits from 0 to 8, now and then in consecutive slots, with random staged values between applies."""
    bench = CreditBench(dut, seed=83, limit=4, staged_noise=True)
    await bench.start()
    model = bench.model

    # Use up output 0 class 0 with no freed counts
    for slot in range(1, 21):
        await bench.run_slot(slot, freed_valid_rate=0.0, bogus_rate=0.0, forward_rate=1.0, grant_rate=1.0,
                             hot_pair=(0, 0))
    assert model.outstanding(0, 0) == 4 and not model.has_credit(0, 0), (
        f"output 0 class 0 at {model.outstanding(0, 0)} outstanding after 20 slots, expected the limit of 4")

    # Raise its limit by one and count the grants of each following slot
    granted = model.granted[0][0]
    await bench.run_slot(21, freed_valid_rate=0.0, bogus_rate=0.0, forward_rate=1.0, grant_rate=1.0,
                         hot_pair=(0, 0), limits=[(0, 0, 5)])
    assert model.granted[0][0] == granted, "output 0 class 0 granted in the apply slot, before the new limit"
    per_slot = []
    for slot in range(22, 26):
        before = model.granted[0][0]
        await bench.run_slot(slot, freed_valid_rate=0.0, bogus_rate=0.0, forward_rate=1.0, grant_rate=1.0,
                             hot_pair=(0, 0))
        per_slot.append((model.granted[0][0] - before) & CREDIT_MASK)
    assert per_slot == [0, 1, 0, 0], (
        f"grants to output 0 class 0 in the slots after the raise {per_slot}, expected [0, 1, 0, 0]")
    dut._log.info("limit_applies: limit raised from 4 to 5, grants per slot after the apply %s", per_slot)

    # Apply random limits, some in consecutive slots
    rng = random.Random(89)
    for slot in range(26, 2026):
        limits = None
        if rng.random() < 0.2:
            limits = [(out, cls, rng.randint(0, 8)) for out in range(NPORTS) for cls in range(NCLASSES)
                      if rng.random() < 0.5]
        await bench.run_slot(slot, freed_valid_rate=0.6, bogus_rate=0.0, limits=limits)
    assert bench.applies > 300, f"only {bench.applies} applies in 2,000 slots"
    dut._log.info("limit_applies: %d applies, %d slot checks passed", bench.applies, bench.checks)


@cocotb.test()
async def lost_freed_and_returns(dut):
    """Checks that credit runs out while freed counts are lost, that undelivered grants return their credit,
    and that freed counts bring it back."""
    bench = CreditBench(dut, seed=23, limit=4)
    await bench.start()
    for slot in range(1, 201):
        await bench.run_slot(slot, freed_valid_rate=0.0, bogus_rate=0.0, forward_rate=1.0)
    exhausted = [(out, cls) for out in range(NPORTS) for cls in range(NCLASSES) if bench.model.has_credit(out, cls)]
    assert not exhausted, f"credit still available after 200 slots with no freed counts: {exhausted}"
    for slot in range(201, 401):
        await bench.run_slot(slot, freed_valid_rate=0.0, bogus_rate=0.0, forward_rate=0.0)
    for slot in range(401, 601):
        await bench.run_slot(slot, freed_valid_rate=0.5, bogus_rate=0.0, forward_rate=0.5)
    dut._log.info("lost_freed_and_returns: %d slot checks passed", bench.checks)


@cocotb.test()
async def counter_wrap(dut):
    """Checks the 16-bit counts across their wrap: output 0 class 0 is granted every slot for 68,000 slots
    with a limit of 20, with stretches of lost freed counts, bogus counts and returns across the wrap."""
    bench = CreditBench(dut, seed=37, limit=20, latency_slots=2, outputs=1, check_delivered_early=False)
    await bench.start()
    wrapped = False
    for slot in range(1, 68_001):
        lost = slot % 1000 < 30
        await bench.run_slot(slot, freed_valid_rate=0.0 if lost else 0.9, bogus_rate=0.01,
                             forward_rate=1.0 if slot % 97 else 0.0, grant_rate=1.0, hot_pair=(0, 0))
        wrapped = wrapped or (slot > 60_000 and bench.model.granted[0][0] < 100)
        if slot % 10_000 == 0:
            dut._log.info("counter_wrap: slot %d, granted %d, freed %d", slot, bench.model.granted[0][0],
                          bench.model.freed[0][0])
    assert wrapped, f"output 0 class 0 granted count {bench.model.granted[0][0]} did not wrap in 68,000 slots"


@cocotb.test()
async def freed_against_granted(dut):
    """A freed count equal to granted is taken, one to 32,767 ahead of it is refused, 32,768 ahead counts as
    behind and is taken, and the two classes of one header are judged apart with one refusal pulse."""
    bench = CreditBench(dut, seed=61, limit=64)
    await bench.start()
    for slot in range(1, 41):
        await bench.run_slot(slot, bogus_rate=0.0, forward_rate=1.0)

    # Offsets from granted per class, and whether each class is taken
    cases = {0: ((0, 0), (True, True)), 1: ((1, 0), (False, True)), 2: ((32767, 32767), (False, False)),
             3: ((32768, 0), (True, True))}
    granted = [bench.model.granted[out][:] for out in range(NPORTS)]
    freed_before = [bench.model.freed[out][:] for out in range(NPORTS)]
    # Grant in this slot too: a grant chosen from the earlier credit still counts after a count taken as
    # behind has raised the outstanding count to 32,768
    await bench.run_slot(41, bogus_rate=0.0, forward_rate=1.0,
                         freed_offsets={out: offsets for out, (offsets, _) in cases.items()})
    freed = unpack_counts(int(dut.credit_tx_freed.value.to_unsigned()))
    for out, (offsets, taken) in cases.items():
        for cls in range(NCLASSES):
            want = (granted[out][cls] + offsets[cls]) & CREDIT_MASK if taken[cls] else freed_before[out][cls]
            assert freed[out][cls] == want, (
                f"output {out} class {cls}: freed {freed[out][cls]} for a count {offsets[cls]} ahead of granted "
                f"{granted[out][cls]}, expected {want}")
    dut._log.info("freed_against_granted: equal taken, 1 and 32,767 ahead refused, 32,768 ahead taken")
    await bench.run_slot(42, bogus_rate=0.0, forward_rate=1.0)


@cocotb.test()
async def freed_moves_back(dut):
    """Moves the freed count of four outputs back, below the last freed count and far enough that the
    outstanding count passes the limit, in a slot whose grants were chosen from the credit before it. The
    lower counts are taken without a refusal, the grants are counted, and so are those of the next slot,
    chosen in the read just before the counts moved back. Credit is gone until the cards' counts move forward
    again, and every grant stays within the credit read seven cycles before its strobe."""
    limit = 8
    bench = CreditBench(dut, seed=71, limit=limit)
    await bench.start()

    # Run traffic so that every output has freed cells behind it
    for slot in range(1, 61):
        await bench.run_slot(slot, bogus_rate=0.0)
    await bench.run_slot(61, bogus_rate=0.0, forward_rate=1.0, grant_rate=0.0)

    # Set four outputs three cells past the limit and move output 4 class 0 back by one cell
    moved = [0, 1, 2, 3]
    model = bench.model
    granted = [model.granted[out][:] for out in range(NPORTS)]
    freed_before = [model.freed[out][:] for out in range(NPORTS)]
    offsets = {out: [(-(limit + 3)) & CREDIT_MASK] * NCLASSES for out in moved}
    offsets[4] = [(freed_before[4][0] - 1 - granted[4][0]) & CREDIT_MASK,
                  (freed_before[4][1] - granted[4][1]) & CREDIT_MASK]
    expected_freed = {out: [(granted[out][cls] + offsets[out][cls]) & CREDIT_MASK for cls in range(NCLASSES)]
                      for out in offsets}
    for out in moved:
        for cls in range(NCLASSES):
            back = (freed_before[out][cls] - expected_freed[out][cls]) & CREDIT_MASK
            assert 0 < back < 0x8000, f"output {out} class {cls}: count {expected_freed[out][cls]} is not behind " \
                                      f"freed {freed_before[out][cls]}"
    dut._log.info("freed_moves_back: outputs %s move freed back to granted - %d", moved, limit + 3)

    await bench.run_slot(62, bogus_rate=0.0, forward_rate=1.0, grant_rate=1.0, freed_offsets=offsets)

    # Check the lower counts taken and the grants chosen before them counted
    freed = unpack_counts(int(dut.credit_tx_freed.value.to_unsigned()))
    late_grants = 0
    for out, counts in expected_freed.items():
        for cls in range(NCLASSES):
            assert freed[out][cls] == counts[cls], (
                f"output {out} class {cls}: freed {freed[out][cls]}, expected the lower count {counts[cls]}")
    for out in moved:
        for cls in range(NCLASSES):
            grants = (model.granted[out][cls] - granted[out][cls]) & CREDIT_MASK
            late_grants += grants
            outstanding = model.outstanding(out, cls)
            assert outstanding == limit + 3 + grants, (
                f"output {out} class {cls}: model outstanding {outstanding}, expected {limit + 3 + grants}")
            assert not model.has_credit(out, cls), f"output {out} class {cls}: model still has credit"
    assert late_grants > 0, "no grant was chosen before the freed counts moved back, so the case was not reached"
    dut._log.info("freed_moves_back: lower counts taken, %d grants chosen before them counted", late_grants)

    # Strobe the grants read before the counts moved back, with no freed counts to move them again
    await bench.run_slot(63, freed_valid_rate=0.0, bogus_rate=0.0, forward_rate=1.0, grant_rate=1.0)
    second_grants = 0
    for out in moved:
        for cls in range(NCLASSES):
            grants = (model.granted[out][cls] - granted[out][cls]) & CREDIT_MASK
            second_grants += grants
            outstanding = model.outstanding(out, cls)
            assert outstanding == limit + 3 + grants, (
                f"output {out} class {cls}: model outstanding {outstanding}, expected {limit + 3 + grants}")
            assert not model.has_credit(out, cls), f"output {out} class {cls}: model still has credit"
    second_grants -= late_grants
    dut._log.info("freed_moves_back: %d more grants read before the move counted in the next slot", second_grants)

    # Check that credit returns once the cards' counts move forward
    returned = set()
    for slot in range(64, 264):
        await bench.run_slot(slot, bogus_rate=0.0)
        returned |= {out for out in moved if any(model.has_credit(out, cls) for cls in range(NCLASSES))}
    assert returned == set(moved), f"credit did not return on outputs {sorted(set(moved) - returned)}"
    dut._log.info("freed_moves_back: credit back on outputs %s, %d slot checks passed", moved, bench.checks)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Asserts reset in the middle of a grant-strobe cycle under traffic, three times: every count restarts
    from zero and the slots right after reset match a fresh model."""
    for run in range(3):
        bench = CreditBench(dut, seed=50 + run, limit=5)
        await bench.start(clock=run == 0)
        for slot in range(1, 150 + 37 * run):
            await bench.run_slot(slot)
        dut._log.info("reset_mid_traffic: run %d, %d slot checks passed before reset", run, bench.checks)


@pytest.mark.parametrize("nports", [8, 32])
def test_credit(nports):
    import sys
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    from tb import runner

    runner.run(name=f"credit_{nports}p", toplevel="chx_credit",
               filelists=["rtl/common/common.f", "rtl/credit/credit.f", "rtl/credit/credit_checkers.f"],
               test_module="test_credit", module_dir=Path(__file__).resolve().parent,
               parameters={"NPORTS": nports}, extra_env={"CHX_NPORTS": str(nports)})
