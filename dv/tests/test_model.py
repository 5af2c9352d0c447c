"""Hand-worked checks of the Python reference models against the interface specification."""

import numpy as np
import pytest
from scipy.optimize import linear_sum_assignment

from model import auction_memory_study, commit_model, loop_model, mwm_model, weight_model
from model.auction_model import AuctionContexts, discount, run_matching
from model.commit_model import CommitModel
from model.credit_model import CreditModel
from model.params import CLASS_HI, CLASS_LO, GRANT_EST_MAX, NITER, PRICE_MAX, WEIGHT_MAX
from model.tracker_model import ReportOutcome, TrackerModel, Update
from tb import crc
from tb.pcs import FRAMING_GAP, FRAMING_SOP, PcsPort

ALL8 = 0xFF


def expect(label, seen, expected):
    """Fail with the label, the expected and the seen values."""
    assert seen == expected, f"{label}: expected {expected}, seen {seen}"


# Auction


def test_auction_dr1_zero_rows_bid():
    """DR-1: 8 ports, eps 1, one nonzero row (w00 30, w01 45), carried p1 40. Zero rows bid and spread
    over the outputs by their staggered tie order, but inputs 1 and 2 both start on output 2 because output 1
    is dear. The displaced input then pushes one input along per iteration, so the matching holds seven inputs
    after four iterations and is not converged; its weight 30 is not held to W* - n*eps."""
    weights = [[0] * 8 for _ in range(8)]
    weights[0][0] = 30
    weights[0][1] = 45
    prices = [0, 40, 0, 0, 0, 0, 0, 0]
    result = run_matching(weights, 1, ALL8, prices, 0, 8)
    expect("iteration 1 assigned", result["iterations"][0]["assigned"], [0, 2, None, 3, 4, 5, 6, 7])
    expect("iteration 1 prices", result["iterations"][0]["prices"], [26, 40, 1, 1, 1, 1, 1, 1])
    expect("iteration 2 assigned", result["iterations"][1]["assigned"], [0, None, 2, 3, 4, 5, 6, 7])
    expect("iteration 3 assigned", result["iterations"][2]["assigned"], [0, 3, 2, None, 4, 5, 6, 7])
    expect("assigned", result["assigned"], [0, 3, 2, 4, None, 5, 6, 7])
    expect("prices", result["prices"], [26, 40, 2, 2, 2, 1, 1, 1])
    expect("converged", result["converged"], False)
    expect("weight", result["weight"], 30)
    expect("input prices untouched", prices, [0, 40, 0, 0, 0, 0, 0, 0])


def test_auction_renormalizes_after_first_iteration():
    """The starting minimum over scheduled outputs (10) is subtracted after iteration 1's write-back."""
    result = run_matching([[5, 0], [0, 5]], 1, 0b11, [10, 12], 0, 2)
    expect("iteration 1 prices", result["iterations"][0]["prices"], [8, 6])
    expect("assigned", result["assigned"], [0, 1])
    expect("converged", result["converged"], True)
    expect("weight", result["weight"], 10)


def test_auction_saturation_counted_then_renormalized():
    """A price that passes 2^18 - 1 saturates and is counted; renormalization then subtracts the start minimum.
    Input 1 ties over both outputs and starts its tie order at output 1, so it takes output 1 unopposed."""
    result = run_matching([[100, 0], [0, 0]], 1, 0b11, [PRICE_MAX - 2, PRICE_MAX - 2], 0, 2)
    expect("saturations", result["saturations"], 1)
    expect("iteration 1 prices", result["iterations"][0]["prices"], [2, 1])
    expect("iteration 1 assigned", result["iterations"][0]["assigned"], [0, 1])
    expect("prices", result["prices"], [2, 1])
    expect("assigned", result["assigned"], [0, 1])


def test_auction_lone_output_and_unscheduled_floor():
    """One scheduled port: the increment is max(v, 0) + eps; unscheduled prices floor at zero (DR-8)."""
    weights = [[0] * 4 for _ in range(4)]
    weights[1][1] = 7
    result = run_matching(weights, 2, 0b0010, [2, 3, 0, 0], 0, 4)
    expect("prices", result["prices"], [0, 6, 0, 0])
    expect("assigned", result["assigned"], [None, 1, None, None])
    expect("converged", result["converged"], True)
    negative = run_matching([[0] * 4 for _ in range(4)], 2, 0b0010, [0, 5, 0, 0], 0, 4)
    expect("negative lone value prices", negative["prices"], [0, 2, 0, 0])


# Largest weight plus largest epsilon: a bid leaves a price at most this above the cheapest other output
PRICE_SPREAD_MAX = 2 * WEIGHT_MAX


def test_auction_prices_bounded_with_fixed_scheduled_set():
    """Every port scheduled from reset and epsilon 8191. A bid leaves a price at most 8191 + eps above the
    cheapest other scheduled output, the minimum rises by at most four such spreads in one matching, and the
    next matching's renormalization takes that rise off. No price after an iteration can then pass five
    spreads, far below 2^18 - 1, so nothing saturates. Checked on 300 matchings at 8 ports and 60 at 32
    ports of random 0/8191, random and single-column weights."""
    rng = np.random.default_rng(11)
    for n, matchings in ((8, 300), (32, 60)):
        prices = [0] * n
        peak = 0
        for index in range(matchings):
            if index % 3 == 0:
                weights = rng.integers(0, 2, (n, n)) * WEIGHT_MAX
            elif index % 3 == 1:
                weights = rng.integers(0, WEIGHT_MAX + 1, (n, n))
            else:
                weights = np.zeros((n, n), dtype=np.int64)
                weights[:, rng.integers(0, n)] = WEIGHT_MAX
            result = run_matching(weights.tolist(), WEIGHT_MAX, (1 << n) - 1, prices, index % n, n)
            expect(f"{n} ports matching {index} saturations", result["saturations"], 0)
            peak = max([peak] + [max(step["prices"]) for step in result["iterations"]])
            prices = result["prices"]
        print(f"{n} ports: highest price after an iteration {peak} in {matchings} matchings")
        assert peak <= 5 * PRICE_SPREAD_MAX, f"{n} ports: price {peak} above {5 * PRICE_SPREAD_MAX}"


def test_auction_saturates_when_scheduled_set_moves():
    """Renormalization bounds prices only while the scheduled set holds still. At 32 ports with epsilon
    8191, matching t schedules ports t and t + 1 only, both inputs weigh output t + 1 at 8191 and
    everything else at 0, and port t + 1 enters at price 0, so the start minimum is 0 and nothing is taken
    off. Both prices end the matching at (t + 1) x 16382, which first passes 2^18 - 1 in matching 16."""
    n = 32
    prices = [0] * n
    for index in range(17):
        weights = [[0] * n for _ in range(n)]
        weights[index][index + 1] = WEIGHT_MAX
        weights[index + 1][index + 1] = WEIGHT_MAX
        result = run_matching(weights, WEIGHT_MAX, 0b11 << index, prices, index, n)
        prices = result["prices"]
        level = (index + 1) * PRICE_SPREAD_MAX
        if level <= PRICE_MAX:
            expect(f"matching {index} saturations", result["saturations"], 0)
            expect(f"matching {index} prices", prices[index : index + 2], [level, level])
        else:
            assert result["saturations"] >= 1, f"matching {index}: no saturation at prices {prices[index : index + 2]}"
            expect(f"matching {index} highest price", max(prices), PRICE_MAX)

def test_auction_staggered_ties():
    """All weights equal, pointer 2: input i starts its tie order at (2 + i) mod 4, so the first iteration
    gives the perfect matching 0-2, 1-3, 2-0, 3-1 and every price rises by eps."""
    result = run_matching([[10] * 4 for _ in range(4)], 1, 0xF, [0] * 4, 2, 4)
    expect("assigned per iteration", [it["assigned"] for it in result["iterations"]], [[2, 3, 0, 1]] * 4)
    expect("prices", result["prices"], [1, 1, 1, 1])
    expect("weight", result["weight"], 40)
    expect("converged", result["converged"], True)


def test_auction_staggered_ties_skip_unscheduled():
    """Port 2 unscheduled, pointer 1, equal weights: input 1 starts at output 2, skips it and takes 3;
    input 3 wraps to output 0."""
    result = run_matching([[10] * 4 for _ in range(4)], 1, 0b1011, [0] * 4, 1, 4)
    expect("iteration 1 assigned", result["iterations"][0]["assigned"], [1, 3, None, 0])
    expect("prices", result["prices"], [1, 1, 0, 1])
    expect("converged", result["converged"], True)


def test_auction_equal_increments_from_pointer():
    """Pointer 1: inputs 0 and 2 bid 6 for output 0 and input 2 wins, being first from 1 in 1, 2, 0.
    Input 1 ties everywhere and starts at output 2. Input 0 rebids for output 1 in iteration 2."""
    result = run_matching([[5, 0, 0], [0, 0, 0], [5, 0, 0]], 1, 0b111, [0] * 3, 1, 3)
    expect("per iteration", [(it["assigned"], it["prices"]) for it in result["iterations"]][:2], [
        ([None, 2, 0], [6, 0, 1]),
        ([1, 2, 0], [6, 2, 1]),
    ])
    expect("converged", result["converged"], True)
    expect("weight", result["weight"], 5)


def test_auction_displacement():
    """An unassigned input outbids the owner of output 0 in iteration 2; the owner rebids in iteration 3."""
    result = run_matching([[5, 0, 0], [10, 9, 0], [0, 9, 0]], 1, 0b111, [0, 0, 0], 0, 3)
    expect("per iteration", [(it["assigned"], it["prices"]) for it in result["iterations"]], [
        ([0, None, 1], [6, 10, 0]),
        ([None, 0, 1], [11, 10, 0]),
        ([2, 0, 1], [11, 10, 7]),
        ([2, 0, 1], [11, 10, 7]),
    ])
    expect("weight", result["weight"], 19)


def test_auction_lemma2_on_converged_random():
    """On random matrices with carried prices, every converged matching weighs at least W* - n*eps."""
    rng = np.random.default_rng(7)
    checked = 0
    for trial in range(200):
        n = 8
        weights = rng.integers(0, WEIGHT_MAX + 1, (n, n)) >> rng.integers(0, 8)
        epsilon = max(1, int(weights.max()) >> 3) if trial % 2 else 1
        rows, cols = linear_sum_assignment(weights, maximize=True)
        best = int(weights[rows, cols].sum())
        prices = [0] * n
        for matching in range(6):
            result = run_matching(weights.tolist(), epsilon, ALL8, prices, matching % n, n)
            prices = result["prices"]
            if result["converged"]:
                checked += 1
                assert result["weight"] >= best - n * epsilon, (
                    f"trial {trial} matching {matching}: weight {result['weight']} below W* {best} - {n}*{epsilon}"
                )
    assert checked > 100, f"only {checked} converged matchings checked"


def test_discount_rules():
    """A pair weighs zero when its cells are no more than the other contexts' claims (DR-12); a capped
    count of 3 stands for three or more and is never discounted."""
    weights = [[5] * 4 for _ in range(4)]
    cells = [[3] * 4 for _ in range(4)]
    cells[0][0] = 2
    cells[3][3] = 0
    others = [[0, 1, 2, None], [0, 1, 2, None], [None, None, 2, None]]
    snapshot = discount(weights, cells, others, 4)
    expect("two cells, two claims", snapshot[0][0], 0)
    expect("three cells, two claims", snapshot[1][1], 5)
    expect("three capped cells, three claims", snapshot[2][2], 5)
    expect("no cells", snapshot[3][3], 0)
    expect("unclaimed", snapshot[0][1], 5)


def test_contexts_carry_prices_and_pointer():
    """Each context keeps its own prices and counts its own matchings for the pointer."""
    contexts = AuctionContexts(4)
    first = contexts.start(1, [[10] * 4 for _ in range(4)], 1, 0xF)
    expect("context 1 prices", contexts.prices[1], first["prices"])
    expect("context 0 prices", contexts.prices[0], [0, 0, 0, 0])
    expect("context 1 started", contexts.started, [0, 1, 0, 0])
    second = contexts.start(1, [[10] * 4 for _ in range(4)], 1, 0xF)
    expect("second matching", second, run_matching([[10] * 4 for _ in range(4)], 1, 0xF, first["prices"], 1, 4))


def test_auction_dominant_row_32_ports_outruns_four_iterations():
    """The 32-port dominant_row unit case replayed in the model for its 60 slots. No matching converges
    (0 of 60 started, 55 delivered), as in the RTL. The prices neither cycle nor grow: the largest is 639
    and none saturates. Every matching needs more than four iterations to seat all 32 inputs from its
    carried prices (5 to 2,958), and 44 leave unowned an output that an earlier dominant row bid out of
    the light rows' reach. From zero prices 10 of the 60 seat every input within four iterations."""
    case = auction_memory_study.run_case(32, 60, needed=True)
    print(f"carried prices: {case['converged']} of {case['started']} converged, largest price"
          f" {case['largest_price']}, {case['stranded']} stranded, iterations needed {min(case['needed'])} to"
          f" {max(case['needed'], key=lambda n: n or 0)}")
    expect("started", case["started"], 60)
    expect("delivered", case["delivered"], 55)
    expect("converged", case["converged"], 0)
    expect("saturations", case["saturations"], 0)
    assert case["largest_price"] < 7 * PRICE_SPREAD_MAX, f"price {case['largest_price']} past the renormalized bound"
    expect("matchings with an unowned output out of reach", case["stranded"], 44)
    assert None not in case["needed"], "a matching did not seat every input within the study's cap"
    assert min(case["needed"]) > NITER, f"a matching seats every input in {min(case['needed'])} iterations"
    expect("seated within four from zero prices", sum(n <= NITER for n in case["needed_from_zero"]), 10)
    zeroed = auction_memory_study.run_case(32, 60, carry=False)
    print(f"prices zeroed at every start: {zeroed['converged']} of {zeroed['started']} converged")
    expect("converged with prices zeroed at every start", zeroed["converged"], 10)


def test_auction_dominant_row_8_ports_converges_after_reset_only():
    """The 8-port dominant_row unit case (300 slots) converges in 6 matchings, all started in the first
    8 slots, before the first dominant row moves on and leaves its output dear."""
    case = auction_memory_study.run_case(8, 300)
    print(f"{case['converged']} of {case['started']} converged, in slots {case['converged_slots']}")
    expect("converged", case["converged"], 6)
    assert max(case["converged_slots"]) < 8, f"converged in slots {case['converged_slots']}"


def test_auction_held_light_rows_32_ports():
    """Held for 128 matchings of one context at epsilon 1, carried prices settle weights of 0 to 8191 at
    32 ports (122 converged) but not 31 light rows of 0 to 20 with one dominant row (5 converged). Those
    prices repeat no state and stay at or below 134. The same shape at 8 ports converges in 86."""
    light = auction_memory_study.held_case(32, auction_memory_study.light_matrix(32, 1, True), 1, 128)
    spread = auction_memory_study.held_case(32, auction_memory_study.spread_matrix(32, 1), 1, 128)
    small = auction_memory_study.held_case(8, auction_memory_study.light_matrix(8, 1, True), 1, 128)
    print(f"32 ports light {light}, 32 ports spread {spread}, 8 ports light {small}")
    expect("32 ports light rows converged", light["converged"], 5)
    expect("32 ports light rows repeated states", light["repeats"], 0)
    expect("32 ports light rows largest price", light["largest_price"], 134)
    expect("32 ports spread weights converged", spread["converged"], 122)
    expect("8 ports light rows converged", small["converged"], 86)


# Tracker


def test_tracker_grant_answer_report():
    """A report of 3 cells, a grant, its forwarded answer and the next report give estimates 3, 2, 2, 2."""
    tracker = TrackerModel(8)
    tracker.report(1, 2, CLASS_HI, 3, 0, now=10)
    expect("after report", tracker.estimate(1, 2, CLASS_HI), 3)
    tracker.grant(1, 2, CLASS_HI, now=10)
    expect("after grant", tracker.estimate(1, 2, CLASS_HI), 2)
    tracker.answer(1, 2, CLASS_HI, forwarded=True, now=14)
    expect("after answer", tracker.estimate(1, 2, CLASS_HI), 2)
    tracker.report(1, 2, CLASS_HI, 2, 1, now=14)
    expect("after report", tracker.estimate(1, 2, CLASS_HI), 2)
    expect("reconciles", tracker.events[1].reconciles, 0)


def test_tracker_write_off_and_reconcile():
    """An empty answer writes the grant off; a served cell the fabric dropped is repaired by reconcile."""
    tracker = TrackerModel(8)
    tracker.report(0, 0, CLASS_LO, 4, 100, now=0)
    expect("first report reconciles G from reset", tracker.events[0].reconciles, 1)
    tracker.grant(0, 0, CLASS_LO, now=0)
    tracker.answer(0, 0, CLASS_LO, forwarded=False, now=3)
    record = tracker.record(0, 0, CLASS_LO)
    expect("write-off G", record.charged, 100)
    expect("write-offs", tracker.events[0].write_offs, 1)
    tracker.report(0, 0, CLASS_LO, 3, 101, now=4)
    expect("reconciled G", record.charged, 101)
    expect("reconciles", tracker.events[0].reconciles, 2)
    expect("estimate", tracker.estimate(0, 0, CLASS_LO), 3)


def test_tracker_report_and_grant_as_count_wraps():
    """Corner case: one slot holds the answer, a report whose count wraps 4095 to 0, and a new grant."""
    tracker = TrackerModel(8)
    tracker.report(2, 5, CLASS_HI, 6, 4095, now=0)
    expect("first report reconciles G from reset", tracker.events[2].reconciles, 1)
    tracker.grant(2, 5, CLASS_HI, now=0)
    expect("G wrapped", tracker.record(2, 5, CLASS_HI).charged, 0)
    expect("estimate", tracker.estimate(2, 5, CLASS_HI), 5)
    answers = [None] * 8
    answers[2] = (5, CLASS_HI, True)
    reports = [[] for _ in range(8)]
    reports[2] = [(5, CLASS_HI, 5, 0)]
    grants = [None] * 8
    grants[2] = (5, CLASS_HI)
    tracker.apply_slot(4, answers, reports, grants)
    record = tracker.record(2, 5, CLASS_HI)
    expect("no reconcile across the wrap", tracker.events[2].reconciles, 1)
    expect("G", record.charged, 1)
    expect("F", record.in_flight, 1)
    expect("estimate", tracker.estimate(2, 5, CLASS_HI), 4)


def test_tracker_clamp_and_bad_port():
    """An occupancy above the limit is clamped and counted; a port at or above NPORTS is refused."""
    tracker = TrackerModel(8, voq_limit=100)
    tracker.report(3, 1, CLASS_HI, 200, 0, now=0)
    expect("clamped", tracker.estimate(3, 1, CLASS_HI), 100)
    expect("clamps", tracker.events[3].occupancy_clamps, 1)
    expect("refused", tracker.report(3, 8, CLASS_HI, 1, 0, now=0).accepted, False)
    expect("bad ports", tracker.events[3].bad_report_ports, 1)


def test_tracker_age_and_boost():
    """T is set when the estimate rises from zero; boost sets at the threshold and clears at a grant."""
    tracker = TrackerModel(8, age_threshold=4)
    tracker.report(0, 1, CLASS_HI, 2, 0, now=10)
    record = tracker.record(0, 1, CLASS_HI)
    expect("T", record.age_stamp, 10)
    tracker.report(0, 1, CLASS_HI, 2, 0, now=13)
    expect("boost before threshold", record.boost, False)
    tracker.report(0, 1, CLASS_HI, 2, 0, now=14)
    expect("boost at threshold", record.boost, True)
    tracker.grant(0, 1, CLASS_HI, now=15)
    expect("boost after grant", record.boost, False)
    expect("T after grant", record.age_stamp, 15)


def test_tracker_boost_recomputed_at_every_event():
    """The boost flag follows the values each event leaves: a report that empties the VOQ clears it, a
    report that refills it sets T again, and an age that wraps past 4,096 slots drops below the threshold."""
    tracker = TrackerModel(8, age_threshold=100)
    record = tracker.record(2, 3, CLASS_LO)
    tracker.report(2, 3, CLASS_LO, 5, 0, now=0)
    tracker.report(2, 3, CLASS_LO, 5, 0, now=100)
    expect("boost at threshold", record.boost, True)

    # Empty the VOQ, then refill it
    tracker.report(2, 3, CLASS_LO, 0, 0, now=120)
    expect("boost after an empty report", record.boost, False)
    expect("T kept while empty", record.age_stamp, 0)
    tracker.report(2, 3, CLASS_LO, 1, 0, now=130)
    expect("T on refill", record.age_stamp, 130)
    expect("boost on refill", record.boost, False)

    # Wait past the age wrap without a grant
    tracker.report(2, 3, CLASS_LO, 1, 0, now=130 + 4095)
    expect("boost before the wrap", record.boost, True)
    tracker.report(2, 3, CLASS_LO, 1, 0, now=130 + 4096 + 99)
    expect("boost after the wrap", record.boost, False)
    tracker.report(2, 3, CLASS_LO, 1, 0, now=130 + 4096 + 100)
    expect("boost once the age reaches the threshold again", record.boost, True)


def test_tracker_threshold_zero_boosts_every_nonzero_estimate():
    """With a threshold of 0 every event that leaves a nonzero estimate sets the flag, a grant included,
    and an event that leaves zero clears it."""
    tracker = TrackerModel(8, age_threshold=0)
    record = tracker.record(0, 0, CLASS_HI)
    tracker.report(0, 0, CLASS_HI, 2, 0, now=7)
    expect("boost on the first report", record.boost, True)
    tracker.grant(0, 0, CLASS_HI, now=8)
    expect("boost after a grant that leaves one cell", record.boost, True)
    tracker.grant(0, 0, CLASS_HI, now=9)
    expect("boost after a grant that leaves none", record.boost, False)


def test_tracker_slot_of_report_b_and_grant():
    """Report B and the grant of slot s are applied in slot s + 1, so they age against it."""
    tracker = TrackerModel(8, age_threshold=3)
    record = tracker.record(1, 0, CLASS_HI)
    answers = [None] * 8
    grants = [None] * 8
    reports = [[] for _ in range(8)]
    reports[1] = [None, (0, CLASS_HI, 4, 0)]
    tracker.apply_slot(10, answers, reports, grants)
    expect("T from report B", record.age_stamp, 11)
    reports[1] = [(0, CLASS_HI, 4, 0), None]
    tracker.apply_slot(13, answers, reports, grants)
    expect("boost from report A one slot short", record.boost, False)
    reports[1] = [None, (0, CLASS_HI, 4, 0)]
    tracker.apply_slot(13, answers, reports, grants)
    expect("boost from report B at the threshold", record.boost, True)
    grants[1] = (0, CLASS_HI)
    reports[1] = []
    tracker.apply_slot(20, answers, reports, grants)
    expect("T from the grant", record.age_stamp, 21)


def test_tracker_unreported_after_resync():
    """After its input enters RESYNC a VOQ keeps the live estimate and boost of its last event until an event
    reaches it. Every event until the VOQ's next accepted report takes the estimate as zero, so an answer or
    grant leaves zero and no boost, and the first report that leaves a nonzero estimate sets T again: an
    age that had passed the threshold restarts. A refused report names no VOQ and the record is kept."""
    tracker = TrackerModel(8, age_threshold=20)
    record = tracker.record(4, 2, CLASS_HI)
    other = tracker.record(4, 5, CLASS_LO)
    held = tracker.record(4, 6, CLASS_HI)
    tracker.report(4, 2, CLASS_HI, 6, 0, now=10)
    tracker.report(4, 5, CLASS_LO, 3, 7, now=10)
    tracker.report(4, 6, CLASS_HI, 2, 0, now=10)
    tracker.report(4, 2, CLASS_HI, 6, 0, now=40)
    tracker.report(4, 6, CLASS_HI, 2, 0, now=40)
    expect("boost before RESYNC", record.boost, True)
    tracker.grant(4, 2, CLASS_HI, now=40)

    # Enter RESYNC at slot 50: the answer of the slot comes first and sees zero
    answers = [None] * 8
    answers[4] = (2, CLASS_HI, False)
    reports = [[] for _ in range(8)]
    reports[4] = [(8, CLASS_HI, 1, 0), (5, CLASS_LO, 3, 7)]
    tracker.apply_slot(50, answers, reports, [None] * 8, resyncs=[4])
    expect("estimate left by an answer while unreported", tracker.estimate(4, 2, CLASS_HI), 0)
    expect("boost left by an answer while unreported", record.boost, False)
    expect("record kept: G after the write-off", record.charged, 0)
    expect("record kept: Q", record.occupancy, 6)
    expect("T kept while unreported", record.age_stamp, 40)
    expect("live estimate with no event since RESYNC", tracker.estimate(4, 6, CLASS_HI), 2)
    expect("live boost with no event since RESYNC", held.boost, True)
    expect("other VOQ reported by B", other.unreported, False)
    expect("T of the other VOQ from report B", other.age_stamp, 51)

    # Grant while unreported, then report
    tracker.grant(4, 2, CLASS_HI, now=52)
    expect("estimate left by a grant while unreported", tracker.estimate(4, 2, CLASS_HI), 0)
    tracker.answer(4, 2, CLASS_HI, forwarded=True, now=55)
    tracker.report(4, 2, CLASS_HI, 5, 1, now=60)
    expect("estimate after the report", tracker.estimate(4, 2, CLASS_HI), 5)
    expect("T set by the first report", record.age_stamp, 60)
    expect("boost restarts", record.boost, False)
    tracker.report(4, 2, CLASS_HI, 5, 1, now=80)
    expect("boost at the threshold again", record.boost, True)
    tracker.report(4, 6, CLASS_HI, 2, 0, now=61)
    expect("T of a held VOQ set by its first report", held.age_stamp, 61)
    expect("boost of a held VOQ cleared by its first report", held.boost, False)
    expect("other inputs untouched", tracker.record(3, 2, CLASS_HI).unreported, False)


def test_tracker_report_round_and_updates():
    """A port's round is done once all of its VOQs are reported since reset or RESYNC; a refused report counts
    for nothing. Each event leaves the update weight takes, and a report says what it raised."""
    tracker = TrackerModel(2, voq_limit=10)
    for output in range(2):
        for cls in (CLASS_HI, CLASS_LO):
            expect(f"round before VOQ {output}/{cls}", tracker.round_done(1), False)
            outcome = tracker.report(1, output, cls, 12 if output else 3, 0, now=5)
    expect("round done", tracker.round_done(1), True)
    expect("last report", outcome, ReportOutcome(True, reconcile=False, clamp=True))
    expect("other port", tracker.round_done(0), False)
    tracker.grant(1, 1, CLASS_LO, now=6)
    expect("update after the grant", tracker.update(1, 1, CLASS_LO), Update(1, CLASS_LO, 9, False))
    tracker.resync(1)
    expect("round after RESYNC", tracker.round_done(1), False)
    expect("refused", tracker.report(1, 3, CLASS_HI, 1, 0, now=7), ReportOutcome(False, bad_port=True))
    expect("round after a refused report", tracker.round_done(1), False)
    expect("totals", (tracker.totals().occupancy_clamps, tracker.totals().bad_report_ports), (2, 1))
    tracker.reset()
    expect("round after reset", tracker.round_done(1), False)


# Weight


def test_weight_registers_hold_high_terms():
    """A held high term takes the hi_shift of the cycle its high-class estimate is written, and the sweep
    visits output (c + i) mod n of row i in cycle c, so after a shift change a pair keeps its old term until
    the sweep reaches it or its high-class estimate is written again."""
    n = 2
    registers = weight_model.WeightRegisters(n)
    registers.apply({0: (1, CLASS_HI, 3, 0), 1: (1, CLASS_HI, 5, 0)}, 1, cycle=0)
    expect("terms with shift 1", registers.high, [0, 6, 0, 10])
    registers.apply({}, 4, cycle=2)
    expect("sweep of cycle 2 reaches (0, 0) and (1, 1)", registers.high, [0, 6, 0, 80])
    registers.apply({0: (1, CLASS_LO, 1, 1)}, 4, cycle=2)
    expect("low-class update keeps the term", registers.high[1], 6)
    registers.apply({}, 4, cycle=3)
    expect("sweep of cycle 3 reaches (0, 1)", registers.high[1], 48)
    credit = [[True, True], [True, True]]
    weights = weight_model.WeightRegisters.matrix(registers.snapshot(), credit, 1024, [True, True])
    expect("weights", weights, [0, 48 + 1 + 1024, 0, 80])
    expect("pair cells", weight_model.WeightRegisters.cells(registers.snapshot(), credit), [0, 3, 0, 3])



def test_weights_classes_credit_boost():
    """Weights shift the high class, drop classes without credit, add boost only for a counted boosted class."""
    n = 2
    estimates = [[[3, 5], [2, 0]], [[0, 0], [4000, 4000]]]
    boosts = [[[False, False], [False, False]], [[False, False], [True, True]]]
    credit = [[True, True], [True, False]]
    matrix = weight_model.weight_matrix(estimates, boosts, credit, [True, True], 2, 1024, n)
    expect("hi << 2 + lo", matrix[0][0], 17)
    expect("high only", matrix[0][1], 8)
    expect("saturated", matrix[1][1], WEIGHT_MAX)
    boosts[0][0][CLASS_LO] = True
    credit[0][CLASS_LO] = False
    matrix = weight_model.weight_matrix(estimates, boosts, credit, [True, True], 2, 1024, n)
    expect("boost on a class without credit", matrix[0][0], 12)
    credit[0][CLASS_LO] = True
    matrix = weight_model.weight_matrix(estimates, boosts, credit, [True, True], 2, 1024, n)
    expect("boosted", matrix[0][0], 17 + 1024)
    matrix = weight_model.weight_matrix(estimates, boosts, credit, [True, False], 2, 1024, n)
    expect("unscheduled column", [matrix[0][1], matrix[1][1]], [0, 0])
    expect("pair cells", weight_model.pair_cells(estimates, credit, n), [[3, 2], [0, 3]])


def test_epsilon_modes():
    """Fraction mode gives max(1, Q* >> shift); constant mode max(1, const)."""
    expect("fraction", weight_model.epsilon([[0, 100], [7, 3]], False, 3, 9), 12)
    expect("fraction floor", weight_model.epsilon([[0, 5], [7, 3]], False, 3, 9), 1)
    expect("constant", weight_model.epsilon([[0, 100], [7, 3]], True, 3, 9), 9)
    expect("constant floor", weight_model.epsilon([[0, 100], [7, 3]], True, 3, 0), 1)


# Commit


def _zeros(n):
    return [[[0, 0] for _ in range(n)] for _ in range(n)]


def test_commit_edge_check_and_fill():
    """A high-empty edge takes low, an empty edge is dropped, and the fill grants idle pairs with pointer moves."""
    n = 4
    effective = _zeros(n)
    boost = [[[False, False] for _ in range(n)] for _ in range(n)]
    effective[0][1][CLASS_LO] = 2
    effective[1][3][CLASS_HI] = 1
    effective[2][2][CLASS_LO] = 1
    effective[2][3][CLASS_HI] = 1
    credit = [[True, True] for _ in range(n)]
    commit = CommitModel(n)
    outcome = commit.commit([1, 2, None, None], effective, boost, credit, [True] * n)
    expect("grants", outcome["grants"], [(1, CLASS_LO), (3, CLASS_HI), (2, CLASS_LO), None])
    expect("dropped", outcome["dropped"], [False, True, False, False])
    expect("filled", outcome["filled"], [False, True, True, False])
    expect("grant pointers", commit.grant_pointer, [0, 0, 3, 2])
    expect("accept pointers", commit.accept_pointer, [0, 0, 3, 0])


def test_commit_boost_first_and_credit():
    """A boosted eligible class goes first; a class without credit is not eligible."""
    n = 2
    effective = _zeros(n)
    boost = [[[False, False] for _ in range(n)] for _ in range(n)]
    effective[0][0] = [1, 1]
    boost[0][0][CLASS_LO] = True
    credit = [[True, True], [True, True]]
    outcome = CommitModel(n).commit([0, None], effective, boost, credit, [True, True])
    expect("boosted low first", outcome["grants"][0], (0, CLASS_LO))
    credit[0][CLASS_LO] = False
    outcome = CommitModel(n).commit([0, None], effective, boost, credit, [True, True])
    expect("boosted class without credit", outcome["grants"][0], (0, CLASS_HI))
    outcome = CommitModel(n).commit([0, None], effective, boost, credit, [True, False])
    expect("granted with an unscheduled port", outcome["grants"], [(0, CLASS_HI), None])
    outcome = CommitModel(n).commit([0, None], effective, boost, credit, [False, True])
    expect("unscheduled input", outcome["grants"], [None, None])


def test_commit_fill_second_iteration_keeps_pointers():
    """Output 1 loses input 0 in the first iteration and grants input 1 in the second, which moves no pointer."""
    n = 3
    effective = _zeros(n)
    boost = [[[False, False] for _ in range(n)] for _ in range(n)]
    for i, o in ((0, 0), (0, 1), (1, 1)):
        effective[i][o][CLASS_HI] = 1
    commit = CommitModel(n)
    outcome = commit.commit([None] * n, effective, boost, [[True, True]] * n, [True] * n)
    expect("grants", outcome["grants"], [(0, CLASS_HI), (1, CLASS_HI), None])
    expect("filled", outcome["filled"], [True, True, False])
    expect("grant pointers", commit.grant_pointer, [1, 0, 0])
    expect("accept pointers", commit.accept_pointer, [1, 0, 0])


@pytest.mark.parametrize("commit_cycles, tx_slot_ahead", ((4, 2), (8, 3)))
def test_commit_pipeline_takes_off_grants_not_in_the_estimate(monkeypatch, commit_cycles, tx_slot_ahead):
    """A VOQ reported once with 3 cells and picked by every matching gets exactly 3 grants, when the estimate
    holds a grant from GRANT_EST_MAX cycles after its strobe. The matching of slot 4 is read in cycle 20 and
    takes off every earlier grant strobed after cycle 14: those of slots 2 and 3 with a strobe 4 cycles on,
    and those of slots 1, 2 and 3 with a strobe 8 cycles on, when the matching of slot 3 is not yet strobed."""
    monkeypatch.setattr(commit_model, "COMMIT_CYCLES", commit_cycles)
    monkeypatch.setattr(commit_model, "COMMIT_TX_SLOT_AHEAD", tx_slot_ahead)
    n = 2
    pipeline = commit_model.CommitPipeline(n)
    boost = [[[False, False] for _ in range(n)] for _ in range(n)]
    credit = [[True, True] for _ in range(n)]
    strobed = []
    seen_at_slot_4 = None
    for slot in range(12):
        read = commit_model.read_cycle(slot)
        in_estimate = sum(1 for cycle in strobed if cycle + GRANT_EST_MAX <= read)
        estimate = _zeros(n)
        estimate[0][1][CLASS_HI] = 3 - in_estimate
        if slot == 4:
            seen_at_slot_4 = pipeline.effective(slot, estimate)[0][1][CLASS_HI]
        tx_slot = pipeline.decide(slot, [1, None], estimate, boost, credit, [True, True], credit_available_two=credit)
        expect(f"tx slot of the matching of slot {slot}", tx_slot, slot + tx_slot_ahead)
        if pipeline.strobed(tx_slot)["outcome"]["grants"][0] is not None:
            strobed.append(commit_model.strobe_cycle(slot))
    expect("grants of a VOQ with 3 cells", len(strobed), 3)
    expect("strobe cycles", strobed, [4 * slot + 3 + commit_cycles for slot in range(3)])
    expect("estimate less grants not yet in it at slot 4", seen_at_slot_4, 0)


def test_commit_pipeline_needs_two_credits_behind_a_matching_in_flight(monkeypatch):
    """With grants strobed 8 cycles after the delivery, the matching of slot 1 is read before the grants of slot
    0 are counted in credit, so a class that slot 0 granted takes its credit of two and any other class its
    plain credit. With 4 cycles every earlier grant is counted by the read and the credit of two is unused."""
    n = 2
    boost = [[[False, False] for _ in range(n)] for _ in range(n)]
    estimate = _zeros(n)
    estimate[0][1][CLASS_HI] = 5
    estimate[1][0][CLASS_HI] = 5
    one = [[True, True], [True, True]]
    two = [[True, True], [False, True]]
    for commit_cycles, tx_slot_ahead, granted in ((8, 3, [None, (0, CLASS_HI)]), (4, 2, [(1, CLASS_HI), (0, CLASS_HI)])):
        monkeypatch.setattr(commit_model, "COMMIT_CYCLES", commit_cycles)
        monkeypatch.setattr(commit_model, "COMMIT_TX_SLOT_AHEAD", tx_slot_ahead)
        pipeline = commit_model.CommitPipeline(n)
        pipeline.decide(0, [1, 0], estimate, boost, one, [True, True], credit_available_two=two)
        expect(f"{commit_cycles} cycles: credit of slot 1", pipeline.credit(1, one, two),
               [[True, True], [False, True]] if commit_cycles == 8 else one)
        tx_slot = pipeline.decide(1, [1, 0], estimate, boost, one, [True, True], credit_available_two=two)
        expect(f"{commit_cycles} cycles: grants of slot 1", pipeline.strobed(tx_slot)["outcome"]["grants"], granted)
    monkeypatch.setattr(commit_model, "COMMIT_CYCLES", 8)
    monkeypatch.setattr(commit_model, "COMMIT_TX_SLOT_AHEAD", 3)
    pipeline = commit_model.CommitPipeline(n)
    pipeline.decide(0, [1, 0], estimate, boost, one, [True, True], credit_available_two=two)
    with pytest.raises(ValueError):
        pipeline.decide(1, [1, 0], estimate, boost, one, [True, True])


def test_commit_second_mask_drops_edges_and_fills():
    """A port that leaves the scheduled set between the read and the strobe loses its grants: a matching edge
    is counted dropped, and a fill grant is removed without a second fill."""
    outcome = dict(grants=[(1, CLASS_HI), (0, CLASS_LO), (2, CLASS_HI)], dropped=[False, False, False],
                   filled=[False, True, False])
    masked = commit_model.mask_grants(outcome, [True, False, True])
    expect("grants", masked["grants"], [None, None, (2, CLASS_HI)])
    expect("dropped", masked["dropped"], [True, False, False])
    expect("filled", masked["filled"], [False, False, False])


# Credit


def test_credit_wraps_and_recovers_lost_frees():
    """Counts wrap at 16 bits; lost freed updates only hold credit back; a freed count ahead of granted is refused."""
    credit = CreditModel(2, limit=4)
    credit.granted[1][CLASS_HI] = 65534
    credit.freed[1][CLASS_HI] = 65534
    for _ in range(4):
        credit.grant(1, CLASS_HI)
    expect("granted wrapped", credit.granted[1][CLASS_HI], 2)
    expect("no credit", credit.has_credit(1, CLASS_HI), False)
    credit.answer(1, CLASS_HI, forwarded=False)
    expect("returned credit", credit.available(1, CLASS_HI), 1)
    expect("refused ahead", credit.freed_report(1, [3, 0]), False)
    expect("refusals", credit.refused[1], 1)
    expect("freed kept", credit.freed[1][CLASS_HI], 65534)
    expect("accepted after wrap", credit.freed_report(1, [1, 0]), True)
    expect("available", credit.available(1, CLASS_HI), 4)


# Max-weight and loop models


def test_max_weight_switch_hand_case():
    """Two ports: the queues [[3, 1], [0, 2]] are served by the diagonal, then arrivals join."""
    switch = mwm_model.MaxWeightSwitch(2)
    switch.queues[:] = [[3, 1], [0, 2]]
    total = switch.step(np.array([[0, 1], [1, 0]]))
    expect("queues", switch.queues.tolist(), [[2, 2], [1, 1]])
    expect("total", total, 6)


def test_diagonal_rates():
    """Input i sends 2/3 of the load to output i and 1/3 to output i+1."""
    rates = mwm_model.diagonal_rates(0.9, 8)
    assert abs(rates[7, 7] - 0.6) < 1e-12 and abs(rates[7, 0] - 0.3) < 1e-12, rates
    assert np.allclose(rates.sum(axis=0), 0.9) and np.allclose(rates.sum(axis=1), 0.9), rates


def test_arrivals_from_voqs():
    """Card VOQ indices 2 * output + class map to [slot, input, output] counts; -1 is no arrival."""
    arrivals = mwm_model.arrivals_from_voqs([[0, -1, 3], [5, 2, -1, 1], [-1, -1, 4]], 3)
    expect("shape", arrivals.shape, (3, 3, 3))
    expect("slot 0", arrivals[0].tolist(), [[1, 0, 0], [0, 0, 1], [0, 0, 0]])
    expect("slot 1", arrivals[1].tolist(), [[0, 0, 0], [0, 1, 0], [0, 0, 0]])
    expect("slot 2", arrivals[2].tolist(), [[0, 1, 0], [0, 0, 0], [0, 0, 1]])


def test_input_bernoulli_arrivals():
    """At most one cell per input and slot, at the diagonal pattern's rates within 2% over 20,000 slots."""
    rates = mwm_model.diagonal_rates(0.9, 8)
    arrivals = mwm_model.input_bernoulli_arrivals(rates, 20000, 5)
    assert arrivals.sum(axis=2).max() == 1, "two cells at one input in one slot"
    measured = arrivals.mean(axis=0)
    assert np.allclose(measured, rates, atol=0.02), measured


@pytest.mark.parametrize("load", [0.5])
def test_loop_model_conserves_cells(load):
    """At light load the loop carries every offered cell, writes nothing off, and holds cells only in flight."""
    arrivals = mwm_model.bernoulli_arrivals(mwm_model.diagonal_rates(load, 8), 1500, 3)
    model = loop_model.LoopModel(8)
    stats = model.run(arrivals, 500)
    held = sum(card.occupancy() for card in model.cards)
    expect("write-offs", stats.write_offs, 0)
    assert abs(stats.carried - stats.offered) <= held, (stats.carried, stats.offered, held)
    assert np.mean(stats.occupancy) < 8 * load * 20, np.mean(stats.occupancy)
    expect("Lemma 2 failures", model.lemma2["failed"], 0)
    assert model.lemma2["checked"] > 100, model.lemma2


def test_loop_model_forecast_from_reports():
    """Reports of cumulative arrivals 0, 2, 4 and 8 at slots 0, 4, 8 and 16 with an 8-slot horizon keep the
    window from slot 8 on and forecast (8 - 4) * 8 / 8 = 4 arrivals."""
    model = loop_model.LoopModel(8, config=loop_model.LoopConfig(forecast_slots=8))
    for slot, occupancy, served in ((0, 0, 0), (4, 2, 0), (8, 3, 1), (16, 5, 3)):
        model._note_reports(0, [(1, 0, occupancy, served)], slot)
    expect("window", model.report_history[(0, 1, 0)], [(8, 4), (16, 8)])
    expect("forecast", model._forecast(0, 1, 0, 16), 4)
    expect("no reports", model._forecast(0, 2, 0, 16), 0)


def test_max_weight_contexts_weigh_their_matching():
    """The max-weight matcher of the loop study returns the optimum and its weight."""
    contexts = loop_model.MaxWeightContexts(3)
    result = contexts.start(0, [[5, 3, 0], [4, 0, 0], [0, 0, 2]], 1, 0b111)
    expect("assigned", result["assigned"], [1, 0, 2])
    expect("weight", result["weight"], 9)


# Uplink framing


def framing_outcome(phase, faults):
    """Delineate three data cells (slots 10 to 12) at card `phase`, with `faults` on the cell of slot 11."""
    pcs = PcsPort(0, phase, np.random.default_rng(1))
    cell = crc.build_cell(crc.UpHeader(cell_type=crc.CELL_DATA, dest=1).pack(), crc.build_payload(0, 1, 0, 5, 3))
    for kind, word in faults:
        pcs.schedule(11, kind, word)
    for slot in (10, 11, 12):
        pcs.load_cell(slot, cell, crc.CELL_DATA)
    return pcs.framing_outcome()


@pytest.mark.parametrize("kind", (FRAMING_GAP, FRAMING_SOP))
def test_framing_late_cuts_follow_the_slot_start(kind):
    """Word k of a card at phase p is in cycle 4s - 2 - p + k, so a cut is late exactly when k >= 2 + p: words
    2 and 3 at card phase 0 (cycle phase 2) and word 3 at card phase 1 (cycle phase 1). A late cut keeps the
    cell in slot 11 with its words from the cut on zero."""
    for phase in range(crc.CELL_WORDS):
        for word in range(1, crc.CELL_WORDS):
            taken, cut = framing_outcome(phase, [(kind, word)])
            kept = taken.get(11)
            late = word >= 2 + phase
            expect(f"{kind} on word {word} at card phase {phase}: cell kept", kept is not None and kept.source == (11, 0), late)
            expect(f"{kind} on word {word} at card phase {phase}: first cut late", cut[0].late, late)
            if late:
                expect("zero words", [not any(data) for data in kept.words[word:]], [True] * (crc.CELL_WORDS - word))
            expect(f"{kind} on word {word} at card phase {phase}: cuts", len(cut), 2 if kind == FRAMING_SOP else 1)


def test_framing_stray_start_fragments():
    """A start-of-cell on word k opens a fragment whose word 0 is in cycle 4s - 2 - p + k. At card phases 1
    and 2 with k <= p it enters slot 11 and the next start-of-cell cuts it late, with a header of payload
    bytes that fails CRC-16. Start-of-cells on words 1, 2 and 3 cut the cell and three fragments, all early."""
    for phase, word in ((1, 1), (2, 1), (2, 2)):
        taken, cut = framing_outcome(phase, [(FRAMING_SOP, word)])
        fragment = taken.get(11)
        expect(f"word {word} at card phase {phase}: fragment", fragment is not None and fragment.source, (11, word))
        expect(f"word {word} at card phase {phase}: fragment header good", fragment.header[1], False)
        expect(f"word {word} at card phase {phase}: cuts", [frame.late for frame in cut], [False, True])
    for phase in range(crc.CELL_WORDS):
        taken, cut = framing_outcome(phase, [(FRAMING_SOP, word) for word in (1, 2, 3)])
        expect(f"three start-of-cells at card phase {phase}: slot 11", taken.get(11), None)
        expect(f"three start-of-cells at card phase {phase}: cuts", [frame.late for frame in cut], [False] * 4)
