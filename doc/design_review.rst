Design review
=============

The plan was reviewed twice by reviewers who had the requirements and the plan and no part in either. They worked concrete cases through it and reported only faults they could show. The tables give each failing case, its severity, the fix (or the reason for none) and the test or run that covers it, with its result on the current design. A result of "passes" means the named test was run on this design and passed.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by, result
   * - DR-1
     - 8 ports, epsilon 1, one nonzero row (w00 = 30, w01 = 45) and a carried price p1 = 40. Input 0 takes output 0 and the matching is called converged at weight 30, below W* - n epsilon = 37.
     - High
     - Every input of a scheduled port bids, zero rows included. A matching has converged only when every scheduled input holds an output.
     - ``dv/tests/test_top_sched.py::dr1_zero_rows_bid``, ``dv/tests/test_model.py`` (the hand-worked case); passes
   * - DR-2
     - Contexts started one slot apart at the same phase all need stage 1 in the same cycle.
     - High
     - Context k owns the cycles of phase k and starts at frame cycle 5k. A holding register of 0 to 3 cycles aligns each matching to commit.
     - Auction checker assertion (one context per stage per cycle) in every test that builds the auction; ``dv/unit/auction``; passes
   * - DR-3
     - After reset the cards send idle cells with a zero payload. If they were CRC-32 checked, every port would count errors and turn DEGRADED before reaching RESYNC.
     - High
     - CRC-32 is checked and counted on data cells only.
     - ``dv/unit/link_rx::payload_errors``, ``dv/tests/test_top_errors.py::idle_cells_after_reset``; passes
   * - DR-4
     - A VOQ with estimate 1 granted for tx slot t reaches the estimate after commit's check for slot t+3, which grants it again.
     - High
     - Commit keeps a scoreboard of its own grants tagged by tx slot. An entry retires only once the estimate includes it (GRANT_EST_MAX cycles).
     - ``dv/unit/commit::scoreboard_single_cell``, ``dv/tests/test_top_sched.py::dr4_single_cells``; passes
   * - DR-5
     - A context's next matching enters stage 1 the cycle after its last stage 4, so renormalization has no cycle of its own.
     - Medium
     - A side tree finds the previous minimum during iteration 1, and iteration 1's write-back subtracts it with a floor at zero.
     - ``dv/unit/auction`` (prices compared with the bit-exact model every matching); passes
   * - DR-6
     - A corrupted downlink header hides a data cell from its card, so the card never frees it and credit leaks, about 16 credits an output per 20,000 slots at 1 in 1,000.
     - High
     - The downlink carries cumulative delivered counts. The card's freed count is delivered-seen minus held, and granted is never restarted.
     - ``dv/tests/test_top_sched.py::dr6_downlink_header_credit``, ``dv/unit/credit::lost_freed_and_returns``; passes
   * - DR-7
     - L = 40. A port leaves UP at slot 1,000, its link drops at 9,000, and the report round completes at 9,020 while answers run to 9,041. F goes negative and reconcile copies it.
     - High
     - Per-port in-flight grant counters as input and as output. RESYNC to UP and any L apply wait for zero. History valid bits in flops are cleared at reset and at an L apply.
     - ``dv/unit/fence::readmission_waits_for_in_flight``, ``dv/unit/slot_ctl``, ``dv/tests/test_top_fence.py::readmission_waits_for_grants``, ``dv/tests/test_top_csr.py::latency_change``; passes
   * - DR-8
     - A fenced output with price 400 while the minimum of the others is at least epsilon each matching. Its price wraps to near 2^18 and nobody bids for it after readmission.
     - Medium
     - Renormalization floors at zero, and the minimum of an empty set is zero.
     - ``dv/unit/auction`` (fenced-output case); passes
   * - DR-9
     - 32 ports: the last dropped report for VOQ (0, 20, hi) is not repeated until slot E+64 with a 64-slot round-robin.
     - High
     - Every VOQ is reported at least every 32 slots. Both report fields walk round-robin on the 32-port build.
     - ``dv/tests/test_top_errors.py`` (line-card report coverage check on both builds); passes
   * - DR-10
     - Card 4 answers one slot late and the late cell's header is corrupted. Forwarding by grant would send it to the next grant's output.
     - High
     - A cell with a bad header is dropped, written off and its credit returned.
     - ``dv/tests/test_top_errors.py::late_answer_bad_header``; passes
   * - DR-11
     - Arrival to departure takes at least about 12 slots, about 91 cells at load 0.95 on 8 ports, before any queueing.
     - High
     - Report field B takes the oldest unreported change on the 8-port build, L starts at the fabric's own minimum, and the max-weight model's occupancy sets the delay budget. The budget is not met; see the second review, case 1.
     - ``dv/tests/test_top_sched.py::sustained_scheduling``, ``dv/model/occupancy_study.py``; fails (known issue)
   * - DR-12
     - VOQ (3, 3) holds 2 cells and all four contexts pick it. Two grants are dropped and the fill finds nothing, so input 3 idles.
     - Medium
     - Snapshot discount: a pair whose estimated cells are all claimed by the other contexts' current assignments weighs zero.
     - ``dv/tests/test_top_sched.py::dr12_two_cells_several_contexts`` (the discount acted twice in it) and the discount check of every matching in ``dr6_downlink_header_credit`` (433 times); passes
   * - DR-13
     - 32 ports need about 12 compare levels an iteration against about 8 that fit in 2.083 ns.
     - High
     - Folded subtraction in stage 1, outputs compare increments from stage 3, renormalization at write-back. One 32-port iteration was synthesized alone first.
     - ``make timing-auction8``: the 8-port auction meets 2,083 ps with +208.3 ps. ``make timing-auction-stages``: at 32 ports stages 1, 2 and 4 meet with +70.7, +246.9 and +212.2 ps and stage 3 misses by 388.7 ps. The whole 32-port unit has no figure (known issue)
   * - DR-14
     - Snapshots, estimates, weights and counters read in parallel would infer memories of 13 to 53 kbit on the 32-port build.
     - Medium
     - Parallel-read state lives in flops sliced per row or port, each slice under 4,096 bits. Only address-indexed state goes into register files.
     - ``make elab`` (fails on any inferred memory over 4,096 bits outside the register-file wrapper, both builds); passes

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by, result
   * - SR-1
     - 8 ports, diagonal pattern, load 0.95. The loop delay alone, report to grant to answer, takes more than the 1.5x occupancy allowance over the max-weight model.
     - High
     - Not fixed. Weight now follows an event four cycles after it is applied instead of five. The slot-accurate loop model with the stated cycles still misses with an exact max-weight matcher in every context (109.0, 153.6 and 244.2 cells at 0.90, 0.95 and 0.98, against 69.7 at 0.95 for max-weight every slot). A forecast of arrivals raised occupancy at every load in the loop model and is not built. The occupancy test stays in the suite as a known failure.
     - ``dv/tests/test_top_sched.py::sustained_scheduling``, ``dv/model/occupancy_study.py``; fails (known issue)
   * - SR-2
     - A low-class cell passes the age threshold and its pair wins the auction on the boost, but commit grants the steady high-class flow, so the boosted cell never leaves and the pair stays boosted.
     - High
     - Weight passes per-class boost flags to commit, which grants a boosted eligible class first, then high, then low.
     - ``dv/unit/commit::class_choice_with_boost``; passes
   * - SR-3
     - Output 1 has no high-class credit. Input 0's high cells to it pass the age threshold, and boost_add alone wins the pair every slot for an edge that commit drops.
     - Medium
     - boost_add is added only when the boosted class itself has a nonzero estimate and credit at that output.
     - ``dv/unit/weight`` (boost without credit on the boosted class); passes
   * - SR-4
     - Port 3 keeps link_up and start-of-cell but every header fails CRC-16. It never goes DOWN, its write-offs restore its estimates, and it keeps winning outputs. The same holds for a card whose every cell is cut before its slot, by a framing error or by a one-cycle drop of ``pcs_rx_link_up`` outside cycle ``4s - 1``, because no header of the port is ever read. A card that alternates such slots with slots in which no cell enters, for example with a link drop on word 0 of one cell and on word 1 of the next, or with a bad header every other slot and no cell between, stays in matchings past the 8 slots of use case 3 unless a slot without a cell counts as a lost header.
     - High
     - Three lost headers in a row send the port to DOWN. A lost header is a cell with a header error or a slot in which no cell entered, whether its cell was discarded, by a framing error or by ``pcs_rx_link_up`` low, or never started. A card that delivers no good header therefore goes DOWN at the third such slot, whatever the mix. A good header ends the run, also on a cell cut late. Commit applies the fence mask to finished matchings.
     - ``dv/unit/link_rx::header_lost``, ``::header_lost_discarded``, ``::header_lost_link_cut`` (a link drop on every word that cuts before the slot at card phases 1 to 3, alone and in runs with framing cuts and header errors), ``::header_lost_late_cut_then_empty``, ``::header_lost_alternating_link_drops``, ``::header_lost_bad_header_every_other_slot``, ``::header_lost_single_slot_without_cell``, ``::link_cut_window``, ``dv/unit/fence::every_transition``, ``dv/tests/test_top_fence.py::port_failure_bad_headers``, ``::port_failure_headers_between_silence``, ``::port_failure_cuts_between_silence``, ``dv/tests/test_top_discard.py`` (every cell cut after word 0 or by a stray start-of-cell, ``every_cell_cut_by_link_phase1`` to ``_phase3`` with a one-cycle link drop on word 1 at card phases 1 to 3, ``link_drops_word0_then_word1_*`` and ``link_drops_word1_then_word0_*`` with drops on word 0 and word 1 in turn at phases 1 and 2 and at L = 40, and mixed runs), ``dv/tests/test_top_down_rule.py::bad_headers_between_empty_slots_take_port_down`` (every card phase, either slot first) and ``::empty_slot_between_good_headers``. The cases of drops on word 0 and word 1 in turn and of bad headers between empty slots fail on the RTL before a slot without a cell counted as a lost header, and pass in ``make test`` with the other unit cases and 8-port cases named here
   * - SR-5
     - At L = 64 the commit of tx slot t+1 writes answer slot t+65 while answer slot t+1 is still unread, so a 64-entry history overwrites a live grant.
     - High
     - The grant history holds 128 answer slots.
     - ``dv/unit/slot_ctl`` (history wrap at L = 64 with a grant on every slot); passes

Closure review
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by, result
   * - CR-1
     - 8 ports, every weight equal and every queue deep. Every input of a context shares one tie pointer, so every input bids for the same output, one input is assigned per iteration and no matching converges in four iterations (0 of 10,000), so the Lemma 2 check never applies.
     - Medium
     - Each input starts its tie order at ``(r + i) mod NPORTS``. With equal prices the first iteration gives a perfect matching, and each pair is granted exactly four times in any ``4 NPORTS`` tx slots. Prices left apart by earlier unequal weights can still keep equal-weight matchings from converging (known issue).
     - ``dv/tests/test_top_sched.py::all_weights_equal`` (10,000 of 10,000 converged and checked against Lemma 2, exactly 4 grants a pair in every 32-slot window), ``dv/unit/auction``; passes at 8 ports. The 32-port ``dominant_row`` unit case finds no converged matching in 60 slots (known issue).
   * - CR-2
     - The top-level scheduling monitor takes each snapshot from the RTL and checks only whether a pair's weight is zero, so a wrong class shift, boost, credit mask or saturation passes both the Lemma 2 check and the auction comparison.
     - High
     - Every snapshot weight whose pair held still over the latch slot and the four slots before it is compared with the tracker and weight models. Elsewhere the check accepts any value the models gave the pair in that window.
     - ``dv/tests/test_top_sched.py`` (sustained runs, ``all_weights_equal``) and ``dv/tests/test_top_errors.py::bad_links``; about 1,280,000 weights a sustained run and 640,000 in ``all_weights_equal`` with no mismatch. ``bad_links`` fails on one grant that takes the tracker model's estimate below zero (known issue).
   * - CR-3
     - 32 ports: weight evaluates 2,048 class terms and 1,024 variable shifts and sums in every cycle although at most one VOQ per input changes in a cycle. The unit is 492,604 cells and misses 2,083 ps.
     - High
     - The shifted high-class term is held per pair, recomputed at every tracker event on its high-class VOQ and refreshed by a sweep of one output per row each cycle. The per-cycle logic is the masking, the sum and the Q* tree. The age test was already done once per event in the tracker, so no age sweep was needed.
     - ``dv/unit/weight`` (sweep timing checked exactly); passes. ``make timing-weight8``: +661.6 ps. ``make timing-weight32``: +448.7 ps at 445,972 cells, with a sweep ring and copies of the shift and boost in every row. The first form, with one sweep select shared by all rows, missed by 1,015.2 ps.
   * - CR-4
     - The requirements name cocotb-coverage, which the testbench never imported. The test plan's cover points existed only as cover properties inside units, so nothing showed which protocol cases crossed the ports.
     - Medium
     - The top-level environment samples the test plan's points at the ports with cocotb-coverage (``dv/tb/funcov.py``): cell fate by reason, a report and a grant as the count wraps, every fence transition under traffic, credit at zero and at its limit per class, both epsilon modes, converged and unconverged matchings and each reset case.
     - ``make coverage`` (fails on a point never hit), in CI
   * - CR-5
     - csr held 633 lines of logic in one module, past the 600-line split guide, with the counter bank and the interrupt status mixed into the APB decode.
     - Low
     - The counters are placed in ``chx_csr_counters`` and the interrupt causes, status and enables in ``chx_csr_irq``, with the counter and cause numbering in ``chx_csr_pkg``. ``chx_csr`` keeps the decode, shadows, apply and read path in 530 lines of logic. Behaviour is unchanged.
     - ``dv/unit/csr`` on both builds, ``dv/unit/csr/test_regs_header.py`` (reads the counter order from the package); passes
   * - CR-6
     - Every csr counter (13 per port and 3 global, 32 bits each) loaded its adder output in every cycle, with no explicit enable, so synthesis could not gate the clock of a bank that is idle in most cycles.
     - Low
     - A counter loads only in a cycle with an event or a clearing write, and ``IRQ_STATUS`` only with a cause or a clear. Saturation and clear-on-write keep their results and their cycles.
     - ``dv/unit/csr`` (``test_counters``, ``test_saturation_cycle``: one to three events from below the maximum, at it, and with a same-cycle clear, checked every cycle against the model); passes. ``make timing-csr32``: +458.2 ps, 95,593 cells
   * - CR-7
     - link_tx drove ``pcs_tx_valid`` from the synchronized reset through a continuous assignment, so the reset buffer tree was a timed path to every transmit valid pin.
     - Medium
     - ``pcs_tx_valid`` is a flop with an asynchronous reset in each link. The reset synchronizer has three stages and gives a second output after its second stage, one edge ahead of the block reset, and the top resets the transmit links from it. Valid still rises in cycle 0, now the third rising edge after ``rst_n`` rises. The tap was first taken from the first stage, which can still be resolving on the release edge, and was moved after review.
     - ``dv/unit/link_tx`` (valid and data low in the lead cycle after the link's reset, valid high from cycle 0), ``dv/unit/xbar``, ``dv/tests/test_top_reset.py``, ``dv/tests/test_top_reset_edges.py``; passes at 8 ports (the 32-port crossbar unit case and the 32-port top-level reset tests were not run on this change). ``make timing-link_tx``: +1,247.8 ps
   * - CR-8
     - The top ANDed ``apb_pready`` with the synchronized reset, which already holds the csr ready flop low, so the reset tree was a timed path to the APB ready pin.
     - Low
     - ``apb_pready`` comes straight from the csr flop. That flop is reset by the block reset, so no transfer is accepted while the logic behind the port is in reset, and the first is accepted in cycle 0.
     - ``dv/tests/test_top_reset.py`` (APB held off in reset, access in cycle 0), ``dv/tests/test_top_reset_edges.py``, ``dv/tests/test_top_register_access.py``; passes at 8 ports
   * - CR-9
     - The register map's reset values were written again as local constants in req_track and weight, the pair cell count width and cap were defined in both weight and the auction package, and the APB protection width was a literal. A reset value changed in one place would leave the others stale.
     - Low
     - ``CFG_RESET``, ``CREDIT_LIMIT_RESET``, the pair cell count (``pair_cells_t``) and ``APB_PROT_W`` are defined once in ``chx_pkg`` and read by csr, req_track, weight, the auction and the top.
     - ``make lint``, ``make elab``, ``dv/unit/csr/test_regs_header.py`` (reset values against the register map and header), the unit tests of csr, req_track, weight and the auction; pass
   * - CR-10
     - The one-hot winner and runner-up selection from an all-pairs beats matrix was written twice, in ``chx_auction_value`` and ``chx_auction_reduce``.
     - Low
     - One module, ``chx_auction_rank`` (parameter ``MEMBERS``), ranks the group members for stages 1 and 2. The new value stage was proved equal to the old one by Yosys SAT at 4 ports.
     - ``dv/unit/auction`` (every matching against the bit-exact model, 8 and 32 ports; the 32-port ``dominant_row`` case fails on its known issue), the auction proof and its three planted faults; pass
   * - CR-11
     - The two ASAP7 register-file simulation models (``fakeregfile_64x64`` and ``fakeregfile_128x64``) repeat each other.
     - Low
     - None. The platform's LEF and Liberty fix the two module names and address widths, and the netlist instances them by name without parameters. Their logic is already one module (``fakeregfile_model``), and each file only names its macro and depth.
     - Not applicable
   * - CR-12
     - On the 32-port build bank 1 of the slot_ctl history reads through its own copy of the read address, loaded a cycle after bank 0's, and no assertion tied the copy to the read address at the fetch. A fault that only bank 1 sees would be found only by a 32-port top-level run.
     - Medium
     - The bound checker asserts that every bank's read address equals the history read address in the fetch phase and in the select cycle.
     - ``dv/unit/slot_ctl`` at 8, 20 and 32 ports; passes. On a copy of the RTL with bank 1's address one slot ahead, the assertion fired at 32 and 20 ports
   * - CR-13
     - credit's outstanding and available registers loaded their adder outputs in every cycle, without an explicit enable.
     - Low
     - ``outstanding`` loads on a grant, a return or an accepted freed count, and ``available`` on those or on ``cfg_apply``. In the apply cycle every compare takes the staged limit, which csr loads into the live set at the same edge, so commit's edge check in the first cycle of a new limit reads its credit.
     - ``dv/unit/credit`` (``limit_applies``, and staged limits that differ from the live ones outside the apply cycle), the credit proof with limits applied at any slot end and its three planted faults, ``test_top_precedence[8-credit_limit_at_boundary]``; pass. ``make timing-credit32``: +440.5 ps (+446.7 ps before the apply load)
   * - CR-14
     - Configuration staged and applied on one strobe: report A of a slot is issued in the strobe cycle and computed in the next, so it read the group copy after the load and took the new VOQ limit and age threshold, where the register map gives it the old ones.
     - Medium
     - Each tracker event takes its group's limit and threshold into its own issue-stage register, so an event issued with the strobe keeps the old values.
     - ``dv/unit/req_track`` (``config_apply_*``, report A in the strobe cycle and B after it), ``test_top_precedence[8-voq_limit_between_reports]`` and ``[8-age_threshold_between_reports]``; pass at 8 ports
   * - CR-15
     - Configuration staged and applied on one strobe: a second APPLY accessed in the last cycle of the slot in which an accepted one had not yet staged was checked against the older staged latency, so it was refused with a port up although the first APPLY was taking the same latency.
     - Low
     - The latency-change check compares against the last accepted APPLY.
     - ``dv/unit/csr`` (two APPLYs in consecutive slots and in one slot, refusal rule); passes on both builds
   * - CR-16
     - Every port goes DOWN at one slot boundary under load and a loop-latency change is applied one or two cycles after every port reads DOWN. The review held that the check could pass before commit's last grant is counted in flight, since slot_ctl counts a grant only from the cycle after its strobe, so that grant's answer would be judged under the new latency.
     - Low
     - Not a fault of this design: commit masks each grant set with the scheduled set of its issue cycle, so the last grant naming a port is strobed two cycles before that port reads DOWN and is already counted in flight. The check no longer relies on that mask. A latency change now also needs every port DOWN in the three cycles before its first access cycle, which covers a grant decided at commit's edge check.
     - ``dv/unit/csr`` (``test_latency_change_after_ports_down``: access 0 to 5 cycles after every port reads DOWN, and 0 to 4 cycles after one port's single cycle in RESYNC), ``dv/tests/test_top_csr.py``, ``test_top_register_access``, ``test_top_reset_edges``; pass at 8 ports. A monitor on a copy of the 8-port top saw the last grant set two cycles before every port read DOWN in each of six admin clears at load 0.95
   * - CR-17
     - The specification did not say what a VOQ shows between its port's entry into RESYNC and its first event after it, or which cycle's scheduled set commit's edge check reads when a port is readmitted, so the tracker model could not be checked against the text there.
     - Low
     - The interface specification now gives both (VOQ tracking and Commit): a VOQ keeps its live estimate and boost flag until its first event, and the edge check and fill use the scheduled set of cycles ``4m + 3`` and ``4m + 4`` (the same set) and the grant set is masked with that of cycle ``4m + 6``.
     - ``test_top_sched_readmission[8]``; passes
   * - CR-18
     - A data cell from a card at phase 2 is cut by a start-of-cell on its word 2. The top-level case expected it forwarded with the CRC and PCS marks and counted as a payload error, and saw it discarded with two framing errors and no fate counter for its granted slot.
     - Low
     - None in the RTL. Word 2 of a phase-2 card is on the pins in cycle ``4s - 2``, before slot ``s`` begins, so the cell is discarded. The late forms of the framing rule are named by the cycle phase of word 0, which is card phase 0 for words 2 and 3 and card phase 1 for word 3, and the case moves to card phase 0. At card phase 2 the stray start-of-cell opens a fragment that enters slot ``s`` and is cut late in turn, so the slot takes the header-error fate, which only ``FRAMING_ERRORS`` shows. The slot_ctl checker now asserts that every granted slot takes exactly one fate and one counter event.
     - ``dv/unit/link_rx::late_cut_forms`` (every cut of words 2 and 3 at every phase on data, idle and bad-header cells), ``dv/unit/slot_ctl::test_late_cut_fates`` at 8 and 32 ports, ``test_top_errors[8-late_cut_forwarded_marked]`` at card phase 0; pass. On a copy of slot_ctl that also counts a forwarded slot as empty, the one-fate assertion fired

Protocol models
---------------

The report, grant and answer loop is checked by two Murphi models and the multicast loop by a third, which ``make model`` runs with rumur outside CI. Each model is cut to the smallest size at which its events collide. Each run also checks a set of cover points, and it fails on a point that is never reached.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - Checks
   * - ``dv/murphi/loop_messages.m``
     - One card and one VOQ of one class, ``L = 2``, grant count modulus 4 (the smallest above the VOQ limit 3 and the L + 1 grants in flight), VOQ limit 3, stamps mod 4, a report of the VOQ at least every 2 slots
     - Every uplink case is matched to a fate of the fate table and an unmatched one is an error. No cell is granted twice beyond the cells lost since the last accepted report. A late answer is never forwarded. The estimate equals the occupancy less the grants in flight after every accepted report. ``(G - C)`` stays within one count modulus, and every state can drain.
   * - ``dv/murphi/track_pipeline.m``
     - One port with two VOQs of one class, ``L = 2``, grant count modulus 4, age modulus 4 with threshold 2, VOQ limit 1, record pipeline of depth 3 and of depth 2
     - Every event of the pipeline, read from the table or forwarded from a stage, gives the same record and the same reconcile as the events applied in order. ``F`` matches the grants awaiting answers. An answer with no grant in flight is an error. Every state can drain its grants.
   * - ``dv/murphi/mc_messages.m``
     - One input and one class, two outputs, three groups (output 0, output 1, both), ``L = 2``, an active window of 2 cells, a known range of 2 cells, sequence numbers mod 4 (twice the known range, the smallest modulus at which a stale report is never read as a live one), up to 3 cells held by the card. A header's released count is taken before or after the releases of its own grant, and before the fences of its slot
     - No copy is delivered twice, delivered outside its cell's group, delivered after it was counted lost or counted lost twice. Each output receives the queue's cells in queue order. Every copy of a cell that leaves the observer's record was delivered or counted, unless a card reset lost the cell. The card releases only cells that the fabric has released, the fabric's released count never passes a cell that the card has not numbered, and the card holds every cell that a grant it reads names. Every state can drain to an empty queue with the two released counts equal. A report past the known range, a report that gives a known cell another group and an MC data cell in a slot without a grant are errors.

The message model leaves out credit and the freed and delivered counts, fences and the reclaim of grants, the sharing of the report fields among VOQs, the auction and commit (a grant is issued whenever the estimate is nonzero, or not), commit's scoreboard, the age stamp and boost, the occupancy clamp, payload and framing errors, changes of ``L``, and reset. Losses of grants, answers and reports are unbounded in number. The one card fault in the model is an answer one slot late, so stamp aliasing (an answer 256 slots late) is not covered.

The MC message model leaves out credit and the freed and delivered counts, the second class and the other inputs, the unicast cells that share the input's slots, the weights and ages, commit's choice of copies (the fabric grants any nonempty set of eligible copies of a window cell, or nothing), the tracker's cycles and its limit of one activation and one release a cycle, the group table writes, stamps and late answers, DEGRADED (it acts as UP) and the block reset. The card reports any cell that it holds in its range, which covers the specified report order but not its 8-slot bound, and its DOWN rule is checked only where it keeps every number. Losses of reports, grants and answers are unbounded in number, and the fences and the card reset fall between any two messages, including between a grant and the header that carries it. A run at a known range of 3 and sequence numbers mod 6 passed once with 1,120,452 states in 419 s on 2 threads, past the five-minute limit, so ``make model`` runs the known range of 2.

The tracker model leaves out the readers of the record table (weight and commit) and the cycle in which they see a result, the checks and counts of bad report ports and clamps, the report-round flags, fences, reset, and the other ports. Reports carry any occupancy and any grant count, which covers lost, repeated and stale reports. ``G`` and ``C`` are kept as their difference, the only form the rules read. The specification does not give the depth of the record pipeline, so the model is run at depth 3 (the table holds an event's result in time for the event three cycles later) and at depth 2.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time on a shared machine, 2 threads for a run that passes and 1 for a counterexample
     - Result
   * - ``loop_messages``
     - 69,056
     - 20 to 40 s
     - no error, every cover point reached
   * - ``track_pipeline``, depth 3, every stage forwarded
     - 447,552
     - 31 to 79 s
     - no error, every cover point reached
   * - ``track_pipeline``, depth 2, forwarded
     - 122,368
     - 8 to 26 s
     - no error, every cover point reached
   * - ``mc_messages``
     - 254,276
     - 105 to 149 s
     - no error, every cover point reached
   * - ``loop_messages`` with VOQ limit 4 and count modulus 4
     - 11,322 to 13,788 before the error
     - 1 to 2 s
     - counterexample: after a report of 4 cells, 4 grants bring ``(G - C) mod 4`` back to 0, so the estimate is 4 again and a fifth grant follows
   * - ``track_pipeline`` with no forwarding
     - 15
     - under 1 s
     - counterexample: report A and report B of one VOQ in consecutive cycles, B reads the record as it was before A and restarts the age stamp
   * - ``track_pipeline`` forwarding from distance 1 only
     - 27
     - under 1 s
     - counterexample: report A, then the grant of the same VOQ two cycles later, which reads the record without A's update
   * - ``mc_messages`` with the input fence passing only cells with a granted copy
     - 20,100
     - 1 s
     - counterexample: output 0 is not scheduled when cell 0 (both outputs) is activated, so its copy to output 0 is counted lost. The input leaves before any copy is granted, the base stays, and after readmission the cell is learned and activated again and the same copy is counted a second time (or delivered, had output 0 returned)
   * - ``mc_messages`` with RESYNC to DOWN keeping the known cells
     - 120,392
     - 16 to 22 s
     - counterexample (MR-4): RESYNC learns cell 0 of group {0}, the port goes back to DOWN, the card resets and numbers from 0. At readmission with output 0 fenced the old cell 0 is activated and released, so the released count passes a cell that the card has not numbered
   * - ``mc_messages`` judging reports while DOWN
     - 59,501
     - 6 to 8 s
     - counterexample: the same, with the old cell 0 learned while the port is DOWN
   * - ``mc_messages`` with the card taking a header's released count before its grant
     - 327
     - under 1 s
     - counterexample: the grant of cell 0 and its release come in one header, which the tracker's timing rules out but the model allows. The card drops the cell on the count and then holds a grant for a cell that it does not have
   * - ``mc_messages`` with the card numbering after its reset from any header
     - 1,157
     - 1 s
     - counterexample: cell 0 of group {0} is active when the card resets. The next header grants the old cell 0 and the card, with its port UP, numbers from that header's count of 0, so the release of the old cell 0 passes a cell that the card has not numbered
   * - ``mc_messages`` with the card acting on the first header that shows DOWN
     - 1,158
     - under 1 s
     - counterexample: the card resets, and in the same slot the fabric grants the last copy of cell 0 and the input leaves the scheduled set. The header shows DOWN with the released count from before the release of cell 0, the card numbers its next cell 0, and the base of 1 passes a cell that the card has not numbered. A count from before the input fence's move fails in the same way
   * - ``mc_messages`` with the card numbering cells past its known range, without input fences and card resets
     - 225,481
     - 41 to 137 s
     - counterexample: the card numbers three cells past its released count while its downlink headers are lost, and reports cell 0 when the base is 3. The report reads as cell 4 with cell 0's group, so the fabric serves a cell that the card never sent and counts a lost copy of it
   * - ``mc_messages`` with sequence numbers mod 3
     - 95,515
     - 12 s
     - counterexample (MR-6 at model size): the stale report of cell 0, sent before the card has read the released count of 2, reads as cell 3 and is learned, so the fabric serves a cell that the card never sent and counts a lost copy of it
   * - ``mc_messages`` with eligibility that ignores older cells (planted in a copy)
     - 46,653
     - 5 s
     - counterexample: cell 1 is granted to output 0 while the older cell 0 still needs output 0, and output 0 receives cell 1 first

The first six MC counterexamples are faults of the plan's rules or of a first form of the specification, fixed in the interface specification (Multicast). The input fence now passes every cell with a copy granted or counted lost, every entry to DOWN forgets the known cells, reports are not judged while the port is DOWN, and the card takes a header's grant before its released count. After a reset the card numbers its cells only from the second of two consecutive headers that show DOWN, because the first can carry a released count from before the input fence and the releases of its own grant, and it acts on a header that shows DOWN only in the same way. The last three show that the card's range, the modulus and the order rule are each needed. Every MC counterexample is written as a top-level case, stimulus and expected result, in ``dv/murphi/mc_cases.txt``. None of these top-level tests is written yet, because the MC datapath is not built.

The counterexamples of the unicast models are run at the top level on both builds by ``dv/tests/test_top_loop.py``. Report A followed two cycles later by the grant occurs in ``answer_then_report_a`` and ``report_a_then_report_b``, where the VOQ is granted in every slot. ``VOQ_LIMIT`` cannot be set to the count modulus, so the wrap case is run at its boundary instead. All five tests pass on both builds of the present design.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``answer_then_report_a``
     - Report A names the answered VOQ in every slot, with one data answer in 40 lost to a header error. Each port counts exactly one reconcile per lost answer, no empty slot and no protocol error, and every cell is accounted for.
   * - ``report_a_then_report_b``
     - As above, with reports A and B both naming the VOQ, so B follows A in the next cycle and must not reconcile again.
   * - ``report_b_then_grant``
     - As above, with report B naming the VOQ, so B and the VOQ's grant fall in consecutive cycles.
   * - ``late_answer_reconciled_once``
     - A card with 3 cells answers its first grant one slot late. The late cell is dropped as a mismatch or as unexpected, the VOQ's next report reconciles exactly once, and the other two cells are delivered. Every grant answered idle besides the late slot was decided before commit could see that report. This case pins the reading of ``C'`` in the report rule.
   * - ``reports_withheld_across_count_wrap``
     - A VOQ of 4,400 cells is reported at 4,095 and its reports are withheld for 4,200 slots while its grant counts wrap. The fabric grants exactly 4,095 less the grants in flight at the last report, then stops.

Release review
--------------

The RTL of credit, csr, fence, the top and the auction's stage modules was read against the interface specification and the register description for this release. Credit, csr, fence and the top showed no behaviour that differs from the specification, no hazard between cycles, no unreset control state and no width that wraps. The auction's arithmetic (the folded compares, the shared carry tree, the bid price and its saturation, the renormalization and the matching weight) matches the specification at both builds. Each row gives the place, what the RTL does against what the specification says, and the state of the case.

.. list-table::
   :header-rows: 1
   :widths: 5 12 33 8 20 22

   * - ID
     - Where
     - Case
     - Severity
     - State
     - Covered by, result
   * - RR-1
     - ``rtl/auction``, the stage registers of every stage module and the holding register
     - The bidder flags (``s2_bidder``, ``s3_bidder``), the stage 4 winner, keep, choice and saturation flags, the stage 3 assignment copy, the stage 4 scheduled mask and the context, converged and assigned flags of the held matching have no reset, against the rule that control state is reset. No stale flag is used today. The stage flags are loaded in every cycle, every write-back waits for the reset ``ctx_running_q``, and the first write-back after a reset is context 1's first stage 4 in cycle 8, three cycles after its stage 1. The held matching's flags are loaded at the end of a matching and read by commit only under the reset delivery strobe.
     - Low
     - Fixed. Every listed flag is reset, and the auction checker asserts that no stage value is written back or loaded into the holding register without a valid and that the stage flags are clear where their stage has no valid. The unit case ``reset_between_edges`` pulses reset between two clock edges and fails on a copy with the reset of ``s2_bidder`` removed (``dv/unit/auction``).
     - ``dv/unit/auction::reset_mid_run``; passes at 8 ports. No assertion checks that the write-back enables stay low in cycles 0 to 7 after a reset.
   * - RR-2
     - ``doc/interface.rst`` (Weights and epsilon), ``rtl/weight``, ``rtl/req_track``
     - The specification did not say whether a tracker event that leaves a VOQ's estimate unchanged recomputes the pair's held high-class term. The RTL recomputes it, because the tracker sends weight an update for every event and weight rewrites the term at every high-class update. This is the behaviour that you would expect, because the term then takes a new ``hi_shift`` at the pair's next event and an unchanged shift gives the same term.
     - Low
     - Fixed in the specification, which now gives the rule. The RTL is unchanged.
     - ``dv/unit/weight::unchanged_update_takes_new_hi_shift`` (a repeated estimate takes the new shift two cycles after its update, and a low-class update leaves the pair to the sweep); passes at 8 and 32 ports. On a copy of the RTL that recomputes the term only when the estimate changes, it fails at 8 ports.

Multicast review
----------------

The revision after release 1.0 (commit with two matchings in flight, and multicast with fanout splitting) was reviewed once in the same way. MR-1 is a fault of fanout expansion in the two-matching commit, and the others are faults of the MC loop.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by, result
   * - MR-1
     - Input 3 holds MC cell 9 with residue {5, 6} and output 6 has one credit. Matching k's fill gives output 5 to input 3, matching k+1 takes its two forms from k's first fill, and a separate expansion pick of k then gives output 6 to input 3 in the cycle of k+1's first pick. k+1 grants (3, 6) for cell 9 again, so output 6 receives the copy twice and its credit goes to -1. Waiting for k's last pick instead puts commit one slot behind per matching.
     - High
     - Fanout expansion lives inside commit's two fill iterations: an input that sends MC cell ``s`` accepts every grant for ``s``, so the loop keeps four picks.
     - Not yet tested. The MC commit is not built, and the MC message model grants any set of eligible copies without modelling commit.
   * - MR-2
     - ``L = 32``. Cell ``s`` is released in slot ``t``, the card reads the release at about ``t + 1 + L/2`` and its report of ``s + 16`` enters at about ``t + 31``. Cells ``s + 1`` to ``s + 15`` are sent by ``t + 15``, so the input's MC idles until ``t + 34``, about 16/(L + 3) cells a slot, with only 16 known cells.
     - High
     - 64 known cells per input and class, 8-bit sequence numbers and 7-bit groups.
     - Not yet tested. No test measures the MC cell rate of one input at ``L = 32`` or ``L = 64``.
   * - MR-3
     - A restarted card in RESYNC has no grant, and so no stamp, to learn the slot from. It guesses the class of its freed count by slot parity wrongly, its class 0 count (5,000) is read as class 1 and refused, and its class 1 count (200) is taken as class 0, leaving class 0 availability at limit - 4,800 for good.
     - High
     - Each uplink header carries the freed count of one class with its class bit (bit 16), and the card alternates the classes.
     - Not yet tested. The receive link and credit do not yet decode the new uplink layout.
   * - MR-4
     - Port 5 goes DOWN, which forgets its known cells, and learns cells 22 to 37 with group g in RESYNC. The card resets (RESYNC to DOWN, nothing forgotten) and numbers again from 22 with group h. Every report is a protocol error and the new cell 22 is copied to g's outputs.
     - High
     - Every entry to DOWN forgets the input's known cells. The MC message model found two more forms of the case, also fixed in the specification: reports judged while the port is DOWN, and a card that numbers cells after its reset before it has read a header that shows DOWN.
     - ``make model``: ``mc_messages`` passes with the rules, and the runs without them find the fault (Protocol models). The top-level cases ``mc_resync_to_down_forgets``, ``mc_no_learning_in_down`` and ``mc_card_reset_waits_for_down`` are not yet written.
   * - MR-5
     - 16 unreleased cells in each class, and the report of class 0 cell 50 (the base) is lost. New class 1 cells take the reports first and the round-robin walk covers 32 cells, so cell 50 is reported again only after about 60 slots and class 0 MC stalls.
     - Medium
     - One uplink cell in four reports the oldest unreleased MC cell of one class, the classes taking turns, so a lost report of the base cell is repeated within 8 slots.
     - Not yet tested. The MC message model lets the card report any of its cells, so it shows that the queue can always go on, not the 8-slot bound.
   * - MR-6
     - 7-bit sequence numbers, a known range of 80 and up to 70 releases in one round trip. A stale report of cell base - 66 reads as base + 62 and stores a wrong group, so that cell's copies go to the wrong outputs.
     - High
     - 8-bit sequence numbers and a known range of 64. The card numbers and reports only cells less than 64 past its released count, so a stale report is at most 64 below the base. Offsets 0 to 63 from the base are learned, 64 to 127 are protocol errors and 128 to 255 are stale.
     - ``make model``: ``mc_messages`` passes at twice its known range, and the runs at modulus 3 and with a card that numbers past its range find the fault. The top-level cases ``mc_stale_report_at_wrap`` and ``mc_report_offsets`` are not yet written.
