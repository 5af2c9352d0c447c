# Churu-XBAR

Churu-XBAR is an input-queued cell crossbar with a pipelined auction scheduler, written in SystemVerilog. The large build has 32 ports and the small build 8. Each port is a full-duplex fabric link that a PCS presents as one 512-bit word a cycle. At 480 MHz a 256-byte cell takes one four-cycle slot, which gives 245.76 Gb/s per port raw and 230.4 Gb/s of payload.

```
             +----------------------- chx_port_datapath -----------------------+
 pcs_rx x N  |  link_rx x N  --words-->  xbar (N:1 x 512, pipelined)  -->  link_tx x N  |  pcs_tx x N
             +------|--------------------------^------------------------------^----------+
                    | reports, freed counts,   | routes, forward           | grants, counts,
                    | header status            |                           | fence state
             +------v------------------------ chx_sched_core ---------------------------+
             |  req_track --> weight --> auction (4 contexts) --> commit --> credit      |
             |       ^                                              |                    |
             |       +------------ slot_ctl (grant history) <-------+     fence          |
             +---------------------------------------------------------------------------+
 APB4 ---> csr (shadowed configuration, counters, interrupts) ---> every unit
```

## Features

- One parameter, `NPORTS`, selects the 8-port or the 32-port build.
- link_rx on every port: cut-through delineation and alignment to the fabric slot, CRC-16 on every header and CRC-32 on data payloads, per-port error counters and a 1,024-cell error window that marks a degraded link.
- link_tx on every port: downlink headers with the grant, fence state and cumulative delivered and freed counts, and idle cells with control-only headers.
- VOQ tracking from absolute occupancy reports with cumulative grant counts, so a lost report, a lost grant or a misread slot is repaired at the VOQ's next report. Reports above `VOQ_LIMIT` are clamped and counted as protocol errors, and every VOQ keeps an age.
- Weights of 13 bits with the high class shifted above the low, a starvation boost once a VOQ has waited `AGE_THRESHOLD` slots, the Q* maximum tree, and epsilon as Q* shifted right by `eps_shift` (at least 1) or a constant. High-class terms are held and refreshed when the tracker changes a VOQ and by a sweep of one output per row each cycle.
- An epsilon-auction scheduler after the reference paper on iterative scheduling algorithms (Sections II-B, II-D and II-E): four interleaved contexts share one four-stage bid/assign datapath and deliver one matching a slot, with 18-bit prices carried between matchings and renormalized. Each input starts its tie order at its own offset, so equal weights give a perfect matching.
- Commit with per-edge occupancy and credit checks and a two-iteration round-robin fill of idle pairs.
- Credit per output and class on 16-bit wrapping counts, repaired by the cumulative delivered counts in every downlink header.
- A slot controller with a fixed loop latency of 2 to 64 slots that routes the crossbar by grant and flags empty and mismatched slots.
- A 512-bit crossbar built from one module per output, each with a pipelined multiplexer, selects registered one slot ahead, and header restamping with error marks.
- Per-port fencing (DOWN, RESYNC, UP, DEGRADED) on error-window ends, with reclaim of in-flight grants and credits. A reclaimed grant whose cell the card served stays charged.
- APB4 registers with shadowed configuration, 32-bit saturating counters and interrupts. The read-only `VERSION` register (0x004C) reads 1.0, the version of this register map and RTL. The C register header is `sw/chx_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/chx.f` is the design, `rtl/chx_checkers.f` the bound assertions) |
| `dv/` | cocotb testbench and functional coverage (`dv/tb`), reference models (`dv/model`), unit tests (`dv/unit`), top-level tests (`dv/tests`), proofs (`dv/formal`), Murphi models (`dv/murphi`), planted-fault table (`dv/mutants`), coverage flow (`dv/coverage`), gate-level runs (`dv/gate`) |
| `doc/` | `interface.rst` (ports, cell format, timing, scheduling rules), `registers.rst`, `design_review.rst` |
| `syn/` | elaboration, unit timing and full-build synthesis scripts, and the unit layout flow (`syn/pnr`: config template, SDC, run script, corner checks, report reader, ASAP7 register-file wrapper and macro models) |
| `sw/` | C register header |

## Test command

```
make lint elab test formal mutants coverage
```

`bash .ci/run` installs the Python packages (cocotb 2.1, cocotb-coverage, NumPy, SciPy, pytest, pytest-xdist) and runs that command. Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Yices, OpenSTA, OpenROAD and Verible must be on the PATH. The test plan's functional cover points are sampled at the top's ports with cocotb-coverage (`dv/tb/funcov.py`): cell fate by reason, a report and a grant of one VOQ as its grant count wraps, every fence transition under traffic, credit at zero and back at its limit per class, both epsilon modes, converged and unconverged matchings, and each reset case. The SystemVerilog cover properties of `rtl/coverage` stay beside them.

In the last runs on a clean clone, on a machine shared with other builds, `make test` took 46 minutes with 6 jobs (157 passed, 1 known failure), and `make coverage` took 32 minutes with 4 jobs, so `.ci/run` takes over an hour. That is well past the half hour that CI aims at, and within its 120-minute limit.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible lint and format on every RTL file |
| `make elab` | Yosys elaboration of both builds: no latch, no combinational loop, no undriven or multiply driven net, no inferred memory over 4,096 bits outside the register-file wrapper |
| `make test` | unit tests and top-level tests on both builds, assertions on, random initial state, fixed seeds |
| `make formal` | SymbiYosys proofs of commit, slot_ctl (answers, and in-flight counters), credit, fence and auction, and a counterexample for each planted fault of `dv/formal/faults.txt` |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each on a copy of the RTL against its unit test, after that test passes on the unmodified RTL |
| `make coverage` | unit and 8-port top-level tests on a fresh copy of the tree: line and branch coverage per unit against 90% with the exclusions of `dv/coverage/exclusions.txt`, the cover properties and the functional cover points; fails on any short figure, unhit point or missing report |
| `make test-full` | every test, the long acceptance runs included |
| `make test-sched-long` | use case 1 at loads 0.90, 0.95 and 0.98; fails when a load carries under 99% |
| `make occupancy` | the max-weight reference and loop-model study (`dv/model/BUDGET.txt` holds its figures) |
| `make model` | the two Murphi models of the loop protocol and their counterexample runs, with rumur (installed with apt if missing), outside CI |
| `make timing` | every unit alone at the slow ASAP7 corner: link_rx and link_tx per port, the 8-port crossbar and one 32-port crossbar output, slot_ctl, commit, credit, csr and fence at 32 ports, and req_track, weight and auction at 8 and 32 ports. Every row runs and the target fails at the end on any miss; `make timing-<row>` runs one row (for example `timing-req_track32`) |
| `make timing-auction-stages` | each auction stage alone at 32 ports in a stage wrapper that gives every stage input its own flop; every stage runs and the target fails at the end on any miss |
| `make synth` | both builds synthesized by Yosys unit by unit with the hierarchy kept (the crossbar as one netlist per output and the auction as one netlist per stage), each unit netlist and the paths between units timed through unit timing models by OpenSTA at the slow ASAP7 corner, unplaced, data pins only. A unit whose elaborated RTL and synthesis script match an earlier run is taken from that run |
| `make pnr` | each unit through the OpenROAD flow on ASAP7 at the WC and BC corners, then `syn/pnr/report.py`, which fails on an unrouted net, a router DRC violation, negative setup or hold slack at either corner, or a missing or unreadable report (not in CI) |
| `make gate-reset` | the synthesized 8-port netlist in Icarus with the ASAP7 cell models, from unknown state: valid and start-of-cell on every port, the APB ready and error, the interrupt and the trace valid must be known in the last 8 of 16 reset cycles and in each of 400 cycles after release, and a run without reset must show unknown outputs first (not in CI) |
| `make gate-test` | `test_top_datapath` bring-up and traffic on every port on the synthesized 8-port netlist in Verilator with the ASAP7 combinational cell models and `dv/gate/chx_asap7_flops.v` for the flops, each unit netlist built as its own Verilator library (not in CI) |
| `make gate-test-port` | every link_rx and link_tx unit test on that unit's synthesized netlist in Verilator, with the same cell and flop models (not in CI) |

## Measured results

Sustained figures are from the 8-port top, loop latency 3, seed 1, 2,000 warm-up and 20,000 measured slots, with `EPSILON` at 0x00010080 (fraction mode, eps_shift 8), which is its reset value. They were measured again after the latest timing changes and equal the earlier figures to the cell. `make test-sched-long` took 27 minutes with three workers: 5 minutes to build the 8-port simulator and about 21 minutes of simulation for each load.

| figure | requirement | measured | target that measured it |
|---|---|---|---|
| Report to grant-out at zero load, 8 ports | at most 40 cycles | 17 to 20 cycles over 128 cells | `make test` (`test_top_latency`) |
| Report to grant-out at zero load, 32 ports | at most 40 cycles | 17 to 20 cycles over 512 cells | `make test` (`test_top_latency`) |
| Carried throughput at loads 0.90, 0.95 and 0.98 | at least 99% of offered | 100.00% (143,926 carried against 143,924 offered), 99.97% (151,970 of 152,017) and 99.33% (155,680 of 156,731) | `make test-sched-long` |
| Mean VOQ occupancy against max-weight every slot, loads 0.90, 0.95 and 0.98 | at most 1.5 times | 3.23, 2.72 and 5.04 times (107.2, 188.6 and 864.3 cells against 33.2, 69.3 and 171.5), missed | `make test-sched-long` |
| Diagnostic, not the target: occupancy against a max-weight matcher that sees the same loop delays | none | 0.98, 1.24 and 3.42 times (109.3, 152.7 and 252.8 cells) | `make test-sched-long` |
| Lemma 2 bound on converged slots | W* - n epsilon | held on every converged matching (13,756, 14,305 and 14,696 of 20,000 a run, smallest margin 6) | `make test-sched-long` |
| Snapshot weights against the tracker and weight models | equal | about 1,280,000 pair weights a sustained run and 640,000 in `all_weights_equal`, no mismatch | `make test-sched-long`, `make test` |
| All weights equal for 10,000 slots | converged matchings, Lemma 2 on each, even service | 10,000 of 10,000 converged and checked, each pair granted exactly 4 times in every 32-slot window | `make test` (`test_top_sched[all_weights_equal]`) |
| Bad links, load 0.8 | within 2% of error-free | 8 ports: 25,358 against 25,417 cells carried (0.23% less, 63 headers corrupted, 603 reports dropped); 32 ports: 20,201 against 20,271 (0.35% less, 52 headers corrupted, 478 reports dropped) | `make test-full` (`test_top_errors[8-bad_links]`, `test_top_errors[32-bad_links]`) |
| Credit counters wrapping with credit returns lost | credit recovers after the wrap | passed: every input sent 67,000 cells to its output through the 16-bit wrap with 1 uplink and 1 downlink header in 200 corrupted, all 536,000 cells accounted for, Lemma 2 held on all 68,177 converged of 68,504 matchings, and with the egress held each output then took exactly its limit of 16 | `make test-full` (`test_top_sched[credit_wrap_lost_returns]`) |
| Port failure, other ports' throughput | under 1% loss | 8 ports: 7,983 against 7,983 cells (no loss); 32 ports: 9,777 against 9,772 (link down) and 9,725 against 9,772 (bad headers, 0.48% less) | `make test-full` (`test_top_fence[8-port_failure_link_down]`, `[32-port_failure_link_down]`, `[32-port_failure_bad_headers]`) |
| Port readmission under load, 32 ports, L = 40 | no stale grants after readmission | passed: no grant to or from the readmitted port finds its VOQ empty, with reclaimed grants whose cells the card served kept charged | `make test-full` (`test_top_fence[32-readmission_waits_for_grants]`) |
| Credit with every egress held, 32 ports | each output takes exactly its limit per class | passed: every output took 5 class-0 and 3 class-1 cells, and every cell was delivered once after the drain | `make test-full` (`test_top_datapath[32-credit_with_egress_held]`) |
| Report and grant of one VOQ in one slot across the grant count wrap | no lost slot, counts equal the tracker model | passed on both builds: every input granted in each of 160 tx slots while its count wrapped from 4095 to 0, no empty slot, RECONCILES and PROTOCOL_ERRORS equal to the tracker model | `make test` (`test_top_wrap`) |
| Served cell lost to a header error | excess grants answered idle, none after the report's slot plus 2 | passed on both builds, with two grants charged after the report that removed their excess | `make test` (`test_top_errors[served_cell_header_lost]`) |
| No grant answered idle under uniform load 0.5 without faults | a grant needs a cell | passed: 6,082 grants at 8 ports and 6,457 at 32 ports, none idle | `make test` (`test_top_grant_bounds`) |
| Register fields, byte strobes, APPLY, IRQ_STATUS strobes, PORT_STATE, pprot and one wait state through APB | as the register map | passed on both builds | `make test` (`test_top_register_access[register_fields]`) |
| Every counter cleared by a write with any data and strobes | as the register map | passed on both builds | `make test` (`test_top_register_access[counters_clear_each]`) |
| MATCHINGS, CONVERGED and DROPPED_EDGES against the trace | as the register map | passed on both builds, within 12 cycles at each end of the read window | `make test` (`test_top_register_access`) |
| Reset pulse with no clock edge, receive ports ignored in reset, APB write in cycle 0 after a reset under traffic | as the specification | passed on both builds | `make test` (`test_top_reset_edges`) |
| Reports above VOQ_LIMIT clamped and used, freed count ahead refused, report naming a port outside the build, three protocol errors in one cell | each protocol error counted, state unharmed | passed on both builds (port range and three in one cell on 8 ports only) | `make test` (`test_top_protocol_errors`, `test_top_protocol_errors_small_build`) |
| Fate of a granted slot that meets two rules | the first fate of the specification's list that applies | passed on the 8-port build: ten answers, each meeting two rules, changed the input's fate counters as the first fate that applies; with the input fenced, and then with the granted output fenced, each of 16 reclaimed slots (no cell, bad CRC-16, idle, wrong stamp, matching data and reserved type among them) counted once as fenced and nothing else; a data cell without a grant counted as fenced from the fenced input and as unexpected from a scheduled input to the fenced output | `make test` (`test_top_precedence[8-fate_precedence]`) |
| Two fence conditions at one slot boundary | a DOWN condition first, then DEGRADED to DOWN by fence-on-degrade | passed on the 8-port build: an admin clear at the boundary at which a port would go RESYNC to UP, DEGRADED to UP or UP to DEGRADED gave DOWN there, and a DEGRADED port whose window met both the degrade threshold (2) and the clear threshold (3) went DOWN with fence-on-degrade set | `make test` (`test_top_precedence[8-fence_priority]`) |
| VOQ limit changed between report A and report B of one slot | A on the old limit, B on the new one | passed on the 8-port build: from 4095 to 2, two VOQs reported at 6 cells got exactly 6 (A) and 2 (B) grants and one protocol error, and from 2 to 4095 exactly 2 and 6 with one protocol error; every cell was delivered once and no grant was answered idle | `make test` (`test_top_precedence[8-voq_limit_between_reports]`) |
| A good header whose freed count moves back while its output has no credit | taken, grants within the credit formula, every cell delivered once | passed on the 8-port build: with output 2's card holding exactly its limit of 8 cells, a class-0 freed count moved from 16 to 10 was taken without a protocol error, no grant reached output 2 while its card held the cells, and afterwards every grant was within the formula and every cell was delivered once | `make test` (`test_top_precedence[8-freed_count_moves_back_held]`) |
| A good header whose freed count moves back while grants flow | taken, every grant within the credit commit read, every cell delivered once | passed on the 8-port build: in 12 slots card 2 sent a class-0 freed count 6 below its own with a good CRC, each was taken, and the run went on with every cell delivered once | `make test` (`test_top_precedence[8-freed_count_moves_back]`) |
| Epsilon in fraction mode (eps_shift 0 to 15) and constant mode | max(1, Q* >> eps_shift), max(1, eps_const) | passed on both builds | `make test` (`test_top_epsilon`) |
| Starvation boost of a low-class cell behind a high-class backlog | granted 40 to 40 + two report rounds + 16 slots after arrival | passed on both builds | `make test` (`test_top_boost`) |
| Boost at AGE_THRESHOLD 0, diagonal load 0.9 with half the cells in the low class, 400 measured slots | every VOQ with a nonzero estimate boosted | passed on the 8-port build: no snapshot weight between 1 and boost_add (1,024), 4,556 nonzero snapshot weights checked against the tracker and weight models, 400 of 400 matchings equal to the auction model | `make test` (`test_top_age[threshold_zero_boosts_every_voq]`) |
| Boost across the 4,096-slot age wrap, AGE_THRESHOLD 200, VOQs held without low-class credit | boosted from age 200, not boosted from the wrap until the age reaches 200 again | passed on the 8-port build: snapshot weight 1,027 (3 cells plus boost_add) at ages 260, 4,070 and 4,386, and 3 at age 4,156 | `make test` (`test_top_age[age_wrap_drops_boost]`) |
| Degraded mark at UP to DEGRADED and DEGRADED to UP | set exactly when the input was DEGRADED in cycle 4s + 4 of the cell's entry slot s | passed on the 8-port build: 17,168 forwarded cells checked, every port's cells from the two slots on either side of both transitions among them; a clean window lasted 1,024 slots | `make test` (`test_top_window[degraded_mark_at_boundaries]`) |
| Error window with stray start-of-cell faults on idle cells, eight a window | 16 errored places a window (two framing errors a fault), window of 1,016 to 1,024 slots | passed on the 8-port build: every port went DEGRADED to UP at clear threshold 16 and UP to DEGRADED at degrade threshold 16, FRAMING_ERRORS 32 a port; windows of 1,016 slots on the ports whose cards put word 0 in cycle 4s - 2 (ports 0 and 4), where both errors of a fault end in one slot, and 1,024 on the others; a clean window lasted 1,024 slots | `make test` (`test_top_window[window_places_with_framing_errors]`) |
| Auction against the bit-exact model | equal | every matching of every top-level scheduling run on both builds and of the 8-port auction unit test | `make test` |
| Every matching against the auction model, diagonal load 0.9 then a permutation (input i to output i + 3) at load 0.98, 600 measured slots | equal to the model, Lemma 2 on converged matchings | 8 ports: 600 of 600 matchings equal to the model, 461 converged (263 in the permutation half), Lemma 2 held on all 461 with smallest margin 6. 32 ports (RTL before the latest commit, req_track, weight and link_tx changes): 600 of 600 matchings equal to the model, 220 converged (213 in the permutation half), Lemma 2 held on all 220 with smallest margin 32 | `make test` (`test_top_sched_model[8]`), `make test-full` (`test_top_sched_model[32]`) |
| Price renormalization, constant epsilon 8191, diagonal load 0.9 for 400 slots | carried prices and PRICE_SATURATIONS equal to the model | 8 ports: 562 matchings, every carried price equal to the model, PRICE_SATURATIONS 0 against the model's 0, renormalization took off 1,000,286 to 1,122,955 per context, highest price after an iteration 24,581. 32 ports (same RTL, run before the monitor's dating fix): 925 matchings, every carried price equal to the model, PRICE_SATURATIONS 0 against the model's 0, renormalization took off 967,186 to 1,098,268 per context, highest price after an iteration 16,436 | `make test` (`test_top_sched_renormalization[8]`), `make test-full` (`test_top_sched_renormalization[32]`) |
| Register map agreement | addresses, fields, reset values and VERSION 1.0 agree in `doc/registers.rst`, `sw/chx_regs.h`, `rtl/csr` and the csr model, and a planted disagreement in each is found | passed | `make test` (`dv/unit/csr/test_regs_header.py`) |
| Loop messages model, one VOQ, L = 2, count modulus 4 | no error, under 5 minutes | 69,056 states, no error, every cover point reached, 36 to 69 s depending on the machine's load | `make model` |
| Tracker event pipeline model, one port, two VOQs | no error, under 5 minutes | 447,552 states (depth 3) and 122,368 states (depth 2), no error, every cover point reached | `make model` |
| Planted faults (deliberate test bugs, each on a copy of the RTL) | every row caught, at most two survivors waived on an equivalence proof | 50 rows, 24 in control logic and 26 in data, all run on the current RTL: 49 caught and row 48 waived. Five rows whose lines the latest commit and req_track changes removed left the table, and five were drawn from the changed lines. Row 48 survives its test and is waived: eqy proves the mutated stage-2 module equal to the RTL at 8 ports, because the bit it sets is masked by a zero diagonal | `make mutants` |
| Line and branch coverage, cover points | 90% per unit, every point hit | on the current RTL: 99.8% of source lines, 99.9% of line points and 99.2% of branch points in total, every unit at 92.5% or more (lowest weight branches, 37 of 40); 26 of 26 cover properties and 30 of 30 functional bins hit; 1,916 s with 4 jobs on a machine shared with other builds | `make coverage` |

Proofs (`make formal`, SymbiYosys with smtbmc and Yices, run by `dv/formal/run.sh`, which prints each proof's method, depth and time). Every proof is unbounded, by k-induction at the depth given, and each one's properties also run as concurrent SVA in a bound checker during the unit's Verilator test. All 13 planted faults of `dv/formal/faults.txt` give a counterexample.

| proof | property | size | method |
|---|---|---|---|
| commit | every grant set is a partial permutation, no grant goes to or from an unscheduled port, and a VOQ holding one cell is granted once | NPORTS = 4 | k-induction, depth 24 |
| slot_ctl | each slot's answer carries exactly the grant strobed L + 1 slots before it, valid or not | NPORTS = 2, every L from 2 to 64, fixed from reset | k-induction, depth 8 |
| slot_ctl_count | the in-flight counters equal the grants in flight, never underflow, and are zero 4L + 3 cycles after the last grant | NPORTS = 2, L = 2 to 8, fixed from reset | k-induction, depth 52 |
| credit | outstanding cells stay below the limit at every grant while no card moves its freed count back, and a refused freed count never moves freed | NPORTS = 2, constant limits | k-induction, depth 16 |
| fence | only the fence table's transitions, scheduled exactly in UP and DEGRADED, and out of the scheduled set one slot after link_up falls | NPORTS = 2 | k-induction, depth 8 |
| auction | in every context no output is held by two inputs and an assigned input holds exactly one port of the build, and every delivered matching is a partial permutation | NPORTS = 8 (the small build), free weights, pair counts, epsilon and fence mask | k-induction, depth 20 |

The slot_ctl proof keeps a reference table with one row per answer slot, written by each strobe and cleared by each answer, and ties every history row of the unit to it: a row the unit has already read is marked empty, any other row marked valid holds its reference row, and any other row has no reference grant. These invariants use no arithmetic on the row index, so the induction depth does not grow with L. Planted fault 13 (the top bit of L dropped from the history write address) is caught only at L = 64. `run.sh` gives the slot_ctl proof 1,800 s and every other proof 600 s before it fails it.

Timing, each unit alone, synthesized by Yosys, placed globally and buffered by OpenROAD, slow ASAP7 corner, ideal clock, 2,083 ps (`syn/unit_timing.sh`). Each row names the `make timing` row (`make timing-<row>`) or the `make timing-auction-stages` stage that measured it. No figure includes clock skew or routed wires.

| unit | build | worst slack | cells | row | note |
|---|---|---|---|---|---|
| link_rx | per port | +533.2 ps | 18,115 | `link_rx` | |
| link_tx | per port | +1,340.8 ps | 10,492 | `link_tx` | |
| xbar | 8 ports | +1,162.5 ps | 27,479 | `xbar8` | placed at 10% utilization so that its 8,364 pins fit |
| xbar | 32 ports, one output | +1,087.6 ps | 13,095 | `xbar_output32` | `chx_xbar_output`, the 32:1 mux, select registers and restamp of one output; the whole 32-port crossbar was not placed |
| slot_ctl | 32 ports | +513.0 ps | 145,536 | `slot_ctl32` | grant history read in two registered steps, through eight row groups of 16 rows per bank and a registered group select; -57.2 ps with one read step |
| commit | 8 ports | +827.1 ps | 6,381 | `commit8` | +896.4 ps (6,870 cells) before the edge flags were selected at capture |
| commit | 32 ports | -612.2 ps, missed | 85,249 | `commit32` with `CHX_KEEP_NAMES=1` | edge flags selected at capture, fence and taken outputs applied per row and column outside the first pick, second-iteration match mask applied in its own cycle; -1,732.1 ps (102,689 cells) before, in the same setup |
| credit | 32 ports | +473.8 ps | 48,167 | `credit32` | |
| csr | 32 ports | +420.1 ps | 92,225 | `csr32` | measured earlier on the same csr RTL |
| fence | 32 ports | +1,628.6 ps | 1,536 | `fence32` | |
| req_track | 8 ports | +472.4 ps | 40,035 | `req_track8` with `CHX_KEEP_NAMES=1` | one copy of the age threshold and the VOQ limit per group of four ports, taken into each event at issue, G - C kept in the record, one-hot bypass select, records in flops (16 by 56 bits a port); +388.2 ps (39,225 cells) with the compute stage reading the group copy |
| req_track | 32 ports | +477.8 ps | 50,191 | `req_track32` with `CHX_KEEP_NAMES=1` | as at 8 ports, each port's records (64 by 56 bits) in one `fakeregfile_64x64` macro; worst path from the event kind through the count update, the estimate compare and the age-stamp select. -384.7 ps (469,697 cells) with the records in flops and the compute stage reading the group copy across about 1 ns of wire |
| weight | 8 ports | +661.6 ps | 29,220 | `weight8` | one copy of the shift and boost configuration per row, reset asynchronously; epsilon held until the Q* tree has filled |
| weight | 32 ports | +202.6 ps | 443,878 | `weight32` | one copy of the shift and boost configuration per row, measured before those copies were reset asynchronously and epsilon was held; -534.7 ps while synthesis merged the copies |
| auction | 8 ports | +278.2 ps | 57,246 | `auction8` | a flop of fanout 21, 9 wire buffers, the pair compare and the select fanout |
| auction | 32 ports, stage 1 alone | +81.8 ps | 372,363 | stage 1 | stage wrapper, pair ranks by the sign carry alone; -331.7 ps (380,594 cells) before |
| auction | 32 ports, stage 2 alone | -1,161.3 ps, missed | 478,084 | stage 2 | stage wrapper, parallel runner-up and per-group lone case; the one lone-candidate flag is buffered through about 2.3 ns to every row's selects |
| auction | 32 ports, stage 3 alone | +202.8 ps | 52,348 | stage 3 | a separate registered weight select; -12.4 ps while the winner flag also selected the matching-weight terms |
| auction | 32 ports, stage 4 alone | +212.2 ps | 30,857 | stage 4 | weight terms selected in stage 4 and summed by a carry-save tree; -423.2 ps before the change |
| auction | 32 ports, whole unit | not measured | | `auction32` | a run takes more than 95 minutes and 4 GB and was not made |

`make synth` synthesizes each unit flat on its own", the 8-port table under it and the paragraph after the table ("The assembled worst path lies inside req_track ..."). In the targets table, the `make synth` row changes "(the crossbar as one netlist per output)" to "(the crossbar as one netlist per output and the auction as one netlist per stage)" and "the assembled netlist timed" to "the paths between units timed through unit timing models".

`make synth` synthesizes each unit flat on its own and keeps one netlist per unit, which every instance of the unit shares. The crossbar is one netlist per output (`chx_xbar_output`), and the auction is one netlist per stage (`chx_auction_value`, `chx_auction_min_tree`, `chx_auction_reduce`, `chx_auction_increment` and `chx_auction_assign`) inside a netlist of its own logic. No synthesis or timing process holds more than one unit netlist.

Each unit netlist is first timed alone with ideal ports. OpenROAD then places a buffer on every port of the unit (`buffer_ports`) and repairs the nets on its ports with buffers only (`repair_design -pre_placement`, maximum fanout 16, the slew and capacitance limits of the library), as a chip flow does when it closes a block. Every other net of the unit is held. OpenSTA times the buffered unit again and writes its timing model (`write_timing_model`). A unit that contains other units is timed with their models in place of their netlists. The glue of the top is then read with the models of the units it instances, its nets are buffered the same way, and OpenSTA times the paths between units. The assembled figure is the worst of every unit with its port buffers and of the paths between units. All of it is unplaced and without wires at the slow ASAP7 corner against 2,083 ps, with an ideal clock and data pins only. Hold, reset and recovery paths are not timed. The target fails on negative slack, on a missing report, count or model, and on a unit that did not synthesize. `syn/synth.sh --units "UNIT..."` builds and times only the units you name, without the assembly.

At 8 ports (`make synth`), on the RTL before the latest commit, req_track, weight and link_tx changes:

| unit | instances | cells each | port buffers each | worst slack alone | worst slack with port buffers |
|---|---|---|---|---|---|
| link_rx | 8 | 19,418 | 1,183 | +963.8 ps | +963.8 ps |
| link_tx | 8 | 11,211 | 1,126 | +1,536.6 ps | +1,536.6 ps |
| xbar_output | 8 | 3,880 | 4,652 | +1,550.9 ps | +1,550.9 ps |
| xbar, around its outputs | 1 | 0 | 8,362 | +1,756.8 ps | +1,730.7 ps |
| slot_ctl | 1 | 33,731 | 509 | +1,281.0 ps | +1,248.4 ps |
| fence | 1 | 401 | 147 | +1,684.8 ps | +1,670.2 ps |
| csr | 1 | 25,812 | 953 | +1,128.4 ps | +1,128.4 ps |
| req_track | 1 | 44,573 | 868 | +736.6 ps | +736.6 ps |
| weight | 1 | 30,562 | 4,190 | +986.7 ps | +986.7 ps |
| auction_value | 1 | 22,259 | 2,381 | +1,060.9 ps | +1,060.9 ps |
| auction_min_tree | 1 | 851 | 171 | +1,135.9 ps | +1,110.3 ps |
| auction_reduce | 1 | 8,233 | 1,373 | +1,322.8 ps | +1,295.0 ps |
| auction_increment | 1 | 5,111 | 1,440 | +966.5 ps | +966.5 ps |
| auction_assign | 1 | 1,690 | 1,002 | +1,241.4 ps | +1,183.9 ps |
| auction, around its stages | 1 | 26,797 | 1,222 | +843.3 ps | +843.3 ps |
| commit | 1 | 7,101 | 2,013 | +1,316.5 ps | +1,316.5 ps |
| credit | 1 | 10,847 | 1,378 | +1,110.0 ps | +1,070.8 ps |
| paths between units (13 glue cells, 31 buffers) | | | | | +861.9 ps |
| chx_top_8p, assembled | | 575,781 in all | | | +736.6 ps |

The assembled worst path lies inside req_track, from flop `_78375_` to flop `_78512_`, and is the path that limits req_track alone. The earlier method buffered the nets between units in the flat assembled netlist in one OpenROAD process (3.7 GB at 8 ports and about 20 GB at 32) and gave the same +736.6 ps on the same path, with the auction as one netlist. The worst path between units runs from a commit grant output to a credit flop. There are more cells than the 498,953 of the flat method because every port bit of every unit instance now has its own buffer. The 8-port run took 11 minutes and at most 0.5 GB with three units timed at once (`CHX_SYNTH_JOBS=3`), every netlist reused.

Every slack after a repair is read by a fresh OpenSTA from the netlist that OpenROAD wrote. On the 8-port req_track, OpenROAD's own report after `buffer_ports` and `repair_design` gave +850.6 ps for a netlist that OpenSTA times at +736.6 ps, with the cells of the worst path unchanged.

Layout, each unit alone through the OpenROAD flow on ASAP7, WC and BC corners, 2,083 ps, after routing and RC extraction with a propagated clock (`make pnr`; slack in ps):

| unit | build | cells | area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | unrouted nets |
|---|---|---|---|---|---|---|---|---|---|
| credit | 8 ports | 14,896 | 1,754.2 | +572.1 | +31.7 | +1,085.7 | +31.9 | 0 | 0 |
| fence | 8 ports | 637 | 72.0 | +1,199.4 | +46.3 | +1,367.0 | +27.5 | 0 | 0 |

credit took 87 minutes and 5.0 GB with four cores. Its detailed router ended four passes with 3,569, 432, 229 and 6 violations, and a last short pass left none. The fence row was taken on the fence RTL as it stands, before five lines of the package changed.

The fast-corner SIMPLE library is a newer release than the slow-corner one, and OpenSTA drops one arc per input of its XOR2, XNOR2 and half-adder cells (warning STA-1111). The dropped arc is the unconditioned one, and at every point of its delay and transition tables it lies between the two conditioned arcs that are timed, so the BC figures are not affected.

Gate-level checks. The flops of the netlist are simulated with `dv/gate/chx_asap7_flops.v`, nonblocking models of the two flop types the netlist uses, because Verilator 5.052 lets the platform's table-based flop models take the new output of the flop before them on the same clock edge. The combinational cells are the platform's own models.

| check | result | target |
|---|---|---|
| 8-port netlist of the current RTL (the netlist of the `make gate-test` row below) leaves reset with every control output known, Icarus | passed, no unknown sample in 16 reset and 400 later cycles; the run without reset showed unknown outputs first | `make gate-reset` |
| bring-up and traffic on every port of the 8-port netlist of the current RTL (492,832 cells in the unit netlists, the auction as five stage netlists inside its own, without the assembly buffers, which change no logic), Verilator | passed: every port UP in slot 21, 4,745 data cells at load 0.3 over 2,150 slots, each delivered once to its own output with the accounting held. 87 s of simulation, 16 minutes in all with four unit netlists synthesized again and every unit library rebuilt | `make gate-test` |
| link_rx unit tests on the synthesized link_rx netlist, Verilator | 11 of 11 passed | `make gate-test-port` |
| link_tx unit tests on the synthesized link_tx netlist, Verilator | 4 of 4 passed | `make gate-test-port` |

## Known issues

Each line is a failing test, a missed target, a check not yet run or a weakness found by review. Release 1.0 is not marked: `make pnr` has finished two units (credit and fence), auction stage 2 and commit miss 2,083 ps at 32 ports, and `make synth` has not completed at 32 ports.

- Occupancy misses the 1.5x target at every load: 3.23, 2.72 and 5.04 times at 0.90, 0.95 and 0.98 (`make test-sched-long`). An exact max-weight matcher on the same loop holds 109.3, 152.7 and 252.8 cells, so the loop's delay alone misses the target at 0.90 and 0.95. A forecast of arrivals raised occupancy at every load in the loop model and is not built. `test_top_sched_occupancy` is marked as a known failure.
- Load 0.98 is marginal: the 8-port top carries 99.33% and its queues still rise at the end of the 20,000-slot run.
- Tracker events still wait for their phase. Moving every event one cycle earlier needs commit's scoreboard depth (GRANT_EST_MAX) cut from 6 to 4 in the same change and was not made.
- The staggered tie order converges on equal weights only when a context's prices are equal. Prices left apart by earlier unequal weights stay apart (loop model, constant epsilon 1: 651 of 1,302 equal-weight matchings converged). `all_weights_equal` loads its cells before the ports come up.
- The 32-port auction unit case `dominant_row` (`make test-full`) finds no converged matching in 60 slots under the staggered tie order (55 matchings, none converged), so its floor of one converged matching fails. Every matching equals the bit-exact model, and the other eight 32-port cases pass.
- A data cell lost after the card served it stays in the estimate until the VOQ's next report, and each write-off of a grant on it restores it, so it is granted again once a loop. On the 32-port build one late cell at L = 3 cost five extra empty slots (`test_top_loop[32-late_answer_reconciled_once]`). The specification allows this.
- The top-level tracker model does not apply the RESYNC rule of VOQ tracking (every event takes the estimate as zero until the VOQ's next accepted report), so after a port re-enters RESYNC the scheduling monitor's estimates and ages can differ from the fabric's.
- The top-level weight check compares a snapshot weight exactly only where the pair held still over the latch slot and the four slots before it.
- The 32-port runs that compare every matching with the auction model (`test_top_sched_model[32]`, 217 s) and check renormalization (`test_top_sched_renormalization[32]`, 155 s) are marked long (`make test-full`) because the 32-port simulator must be built first. Both passed on the RTL before the latest commit, req_track, weight and link_tx changes and were not rerun after them, and the renormalization run predates the fix of the monitor's slot for report B and the grant. At 32 ports few diagonal matchings converge in four iterations (7 of 300 in the diagonal half), so the run adds a permutation half in which most do (213 of 300). The five 32-port cases of `test_top_precedence` have not been run.
- PRICE_SATURATIONS is never nonzero at the top level. While the scheduled set holds still, renormalization keeps every price far below 2^18 - 1, and a price saturates only when the scheduled set changes between two matchings of a context. The model saturates at 32 ports when the set moves every matching (`test_auction_saturates_when_scheduled_set_moves`), and no top-level test moves the fence that fast. The top level checks the counter against the model's count (zero) under renormalization.
- The fence priority test does not meet DOWN to RESYNC with a DOWN condition at one boundary, because every DOWN condition but the admin enable also ends the good headers that RESYNC needs (the testbench PCS sends no words while link_up is low). The 32-port cases of `test_top_precedence` are marked long (`make test-full`). The counter test still allows 12 cycles at each end of its window.
- The credit proof assumes that a card never moves its freed count back, so a lower count is checked in simulation only, by the credit unit test `freed_moves_back` and by `test_top_precedence[8-freed_count_moves_back]`. As the specification says, such a count is taken, and a grant that commit chose from the earlier credit can then leave the output's outstanding count above its limit until the card's count moves forward again.
- The 32-port auction misses 2,083 ps. Timed alone in the stage wrapper (`make timing-auction-stages`), stages 1, 3 and 4 meet (+81.8, +202.8 and +212.2 ps) and stage 2 (`chx_auction_reduce`) misses by 1,161.3 ps (478,084 cells) after two redesigns, the runner-up formed in parallel for every group that may win and the lone-candidate case settled per group. Its worst path starts at the stage's one lone-candidate flag, which is buffered through about 2.3 ns to the selects of every row and group, so the flag needs a copy per row before the group compares matter. A third design, which selects the runner-up value and the increment in one one-hot level decided from the group compares, was proved equal to this stage by Yosys SAT at 8 ports and on one row of 4 groups, but it has no timing figure and the 32-port auction unit test did not run on it, so it is not in the RTL. A variant that passes the bid values to stage 3 and ranks each input pair there met on the 8-row stand-in (+273.2 ps) but took stage 3 at 32 ports from +202.8 to -666.8 ps, and was not kept. The whole 32-port unit (`make timing-auction32`) has never been timed, because a run takes more than 95 minutes and 4 GB.
- `make timing` puts each 32-port req_track record file (64 records of 56 bits) into a `fakeregfile_64x64` macro, but `make synth` (`syn/synth.sh`) still reads the generic register-file wrapper and builds those records in flops. The 8-port records (16 by 56 bits) stay in flops in every flow.
- In `make pnr` at 8 ports the slot_ctl history is built as 7,168 bits of flops, because each of its row groups (16 rows of 56 bits) is below the 4,096-bit register-file macro size. The RTL before the two-step read used one 128x64 macro.
- The slot_ctl in-flight counter proof maps the history register files to flops (`memory_map`) before the solver sees them. With the eight row groups kept as SMT arrays its last induction step did not finish in 1,500 s, and mapped it passes in 96 to 268 s against its 600 s limit.
- commit misses 2,083 ps at 32 ports by 612.2 ps (`make timing-commit32` with `CHX_KEEP_NAMES=1`, 85,249 cells) after its third attempt, against 1,732.1 ps (102,689 cells) before it in the same setup; the run without the naming passes gave -1,463.3 ps before the attempt. The worst path before ran from `voq_open_q` through the pair eligibility, the row OR of the kept edge and the first output pick into `first_offer_q`. The third attempt selects each edge's open and boost flags at capture, applies the fence and the taken outputs per row and per column outside the first pick, and masks the second output grants with the first-iteration matches in the first-accept cycle. The worst path now starts at `match_present_q`, which reaches every one of the 1,024 first-pick requests through the row masks, and crosses 13 gates and 49 wire buffers into `first_offer_q`; the next failing endpoints are `second_grant_q` (-486.2 ps) and `fill_request_q` (-439.2 ps). Folding the matching's valid bit into the captured pair flags would take `match_present_q` off that path and is not built. The 32-port figure was taken on a text of `chx_commit.sv` that differs from the committed one only in how the edge flags are written, proved equal to it by Yosys at 8 ports; the 32-port equivalence check did not finish in 20 minutes.
- Yosys merges flops with equal inputs even when the RTL copies a register to cut its fanout, and a `keep` attribute does not stop it. Each copy needs an enable of its own (as in req_track and weight) to survive synthesis.
- Synthesis reduces the load-when-different enable of the configuration copies in req_track and weight to a plain load of the live field, because the two are equal. The copies still stay separate registers, because they are kept apart before that step.
- weight at 32 ports (+202.6 ps, `make timing-weight32`) was timed before its row copies were reset asynchronously and epsilon was held until the Q* tree has filled, and was not timed again after that change. weight at 8 ports was timed after it (+661.6 ps).
- `make synth` at 32 ports has not completed. The auction is now synthesized per stage and the assembly is timed through unit timing models, so no process holds the whole auction or the flat netlist, but the 32-port units were built one at a time on a shared machine and the run stopped short of the weight unit, the auction and the assembly. On the RTL before the latest commit, req_track, weight and link_tx changes these 32-port unit netlists were built, in cells: link_rx 19,438 (32 instances), link_tx 11,224 (32), xbar_output 15,500 (32), slot_ctl 162,971, fence 1,588, csr 98,030, commit 107,949, credit 50,863 and req_track 529,393 (15 minutes, 1.8 GB). Timed alone and with their ports buffered (`syn/synth.sh chx_top_32p DIR --units "UNIT..."`): link_rx +834.5 and +834.5 ps, link_tx +1,559.8 and +1,559.8 ps, fence +1,663.3 and +1,662.0 ps, csr +1,051.0 and +1,051.0 ps, xbar_output +1,482.3 and +1,482.3 ps. The crossbar around its 32 outputs (+1,835.2 ps alone) and commit (+558.8 ps alone, worst path from its `fence_scheduled` input) had not finished buffering their ports when these figures were taken, and slot_ctl, credit and req_track were not timed. The weight unit was not synthesized. Of the auction, `chx_auction_value` (349,816 cells, 32 minutes, 2.3 GB) and `chx_auction_min_tree` (3,399 cells) were built and `chx_auction_reduce` was being synthesized. commit and auction stage 2 miss alone at 32 ports in `make timing`, which places them. `make synth` is unplaced and without wires, so it can pass a unit that `make timing` fails, as commit shows, and its failure on those units has not been shown.
- The unit timing models that the assembly uses give each input pin a setup time that does not depend on the slew at that pin, so a path between units that arrives on a slow slew can be timed optimistically by the slew effect on the first port buffer. At 8 ports the worst path between units has 125.3 ps more slack than the assembled worst path.
- `make pnr` has finished credit and fence. link_tx was stopped at 80% of its second detailed-routing pass, with 588 violations after 2,064 at the end of the first. csr, link_rx, slot_ctl, xbar and weight were not started, because each of them (19,400 to 32,800 cells) takes longer than credit's 87 minutes and the machine held one other layout at a time. commit, req_track and auction were not laid out while their RTL was changing. The slot_ctl fast-corner hold fix therefore still has no layout figure.
- The router's first pass leaves about 0.2 violations per instance (3,569 on credit), mostly conflicts between the access wires of two pins of one multi-input cell (32 of 41 on fence, sorted by `syn/pnr/first_pass_drc.tcl`), with M2 end-of-line keep-outs the largest group. Later passes repair them, and cell padding or a higher M2 layer adjustment did not remove them on fence, so the config template is unchanged. What limits a unit is run time and memory: a first pass of 10,000 to 15,000 instances takes 23 to 35 minutes at 4 to 5 GB.
- The unit SDC times every port against one clock leaf of the unit's own tree (520 ps maximum, 40 ps minimum input and -10 ps minimum output delay), which assumes a balanced chip-level clock tree.
- `make gate-test` runs one test case, not the whole `test_top_datapath`.
- Review findings not yet acted on: link_tx drives `pcs_tx_valid` from the synchronized reset, so the reset tree is a timed path to every `pcs_tx_valid` pin, and `apb_pready` in the top ANDs a reset flop's output with the reset it already follows; csr holds 633 lines of logic in one module, past the 600-line split guide; the csr counters and credit's outstanding and available registers load every cycle through their adders, without an explicit enable; the pair cell count width and cap are defined in both weight and the auction package, and the APB protection width is a literal; the auction keeps `public_flat` pragmas that the Verilator builds, which all use `--public-flat-rw`, do not need.
- On the 32-port build bank 1 of the slot_ctl history reads through its own copy of the read address, loaded a cycle after bank 0's, and no assertion ties the copy to the read address at the fetch. A fault that only bank 1 sees would be found only by a 32-port top-level run.
- The Murphi models are cut to one VOQ (messages) and one port with two VOQs (tracker pipeline), with L = 2 and a count modulus of 4. They leave out credit, fences, the auction and commit, and the readers of the tracker's table.
- The slot_ctl in-flight counter proof (`slot_ctl_count`) covers L = 2 to 8 only, while the answer proof covers every L from 2 to 64. An L-independent counter invariant left the induction step undecided after more than 10 minutes with Yices, Boolector and Bitwuzla, and ABC PDR ran out of memory.
- The auction ownership proof covers NPORTS = 8. The 32-port build is checked for the same property in simulation by `chx_auction_formal_checker` only.
- The counter-saturation interrupt is tested at the unit level only; the top-level tests cannot reach 2^32 events.
- Verilator 5.052 line coverage gives no count to a `return` inside an `if` of a function, so the saturating returns of the weight, commit and csr helper functions read as uncovered although their unit tests check the saturated results. They are counted as missed, not excluded.
- Building the 32-port simulator took 47 minutes with 4 compile jobs on the loaded machine, and its four C++ compile jobs together held about 5 GB for ten minutes. The long 32-port runs of `make test-full` need that time and memory on top of their own.
