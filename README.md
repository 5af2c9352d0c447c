# Churu-XBAR

Churu-XBAR is an input-queued cell crossbar with a pipelined auction scheduler, written in SystemVerilog. The large build has 32 ports and the small build 8. Each port is a full-duplex fabric link that a PCS presents as one 512-bit word a cycle. At 480 MHz a 256-byte cell takes one four-cycle slot, which gives 245.76 Gb/s per port raw and 230.4 Gb/s of payload. This is release 1.0 with commit rebuilt for two matchings in flight and the first part of multicast: its specification, protocol model, reference model and the multicast tracker as a unit of its own. Missed targets and the multicast work not yet built are listed under Known issues.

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
- VOQ tracking from absolute occupancy reports with cumulative grant counts, so a lost report, a lost grant or a misread slot is repaired at the VOQ's next report. Reports above `VOQ_LIMIT` are clamped and counted as protocol errors, and every VOQ keeps an age. On the 32-port build each port's VOQ records sit in an ASAP7 64x64 register file behind the register-file wrapper, and the 8-port build keeps them in flops.
- Weights of 13 bits with the high class shifted above the low, a starvation boost once a VOQ has waited `AGE_THRESHOLD` slots, the Q* maximum tree, and epsilon as Q* shifted right by `eps_shift` (at least 1) or a constant. High-class terms are held and refreshed when the tracker changes a VOQ and by a sweep of one output per row each cycle.
- An epsilon-auction scheduler after the reference paper on iterative scheduling algorithms (Sections II-B, II-D and II-E): four interleaved contexts share one four-stage bid/assign datapath and deliver one matching a slot, with 18-bit prices carried between matchings and renormalized. Each input starts its tie order at its own offset, so equal weights give a perfect matching.
- Commit as an eight-cycle pipeline with two matchings in flight: per-edge occupancy and credit checks, a two-iteration round-robin fill of idle pairs, and every round-robin pick in a cycle of its own. Each edge and pair flag is formed as if the matching before granted nothing there and as if it took one cell there, and the matching before's grants select the form, so apart from the boost flags the grants are those of a commit that finishes each matching before the next one starts. They reach the card one slot later than in the first release.
- Multicast with fanout splitting, in progress. The MC header fields, loop rules, copy fates and registers are specified (`doc/interface.rst`, Multicast), the MC message protocol is model-checked in Murphi (`make model`), `dv/model` holds the MC tracker model and the card's MC queues, and the MC tracker (`rtl/mc_track`: group table, known cells, active windows with residues and ages, eligibility with the order rule, release, and the fence rules) is built and tested against that model as a unit of its own. The other units do not carry multicast yet, so it is not in the top.
- Credit per output and class on 16-bit wrapping counts, repaired by the cumulative delivered counts in every downlink header.
- A slot controller with a fixed loop latency of 2 to 64 slots that routes the crossbar by grant and flags empty and mismatched slots.
- A 512-bit crossbar built from one module per output, each with a pipelined multiplexer, selects registered one slot ahead, and header restamping with error marks.
- Per-port fencing (DOWN, RESYNC, UP, DEGRADED) on error-window ends, with reclaim of in-flight grants and credits. A reclaimed grant whose cell the card served stays charged.
- APB4 registers with shadowed configuration, 32-bit saturating counters and interrupts. An APPLY takes effect at the second slot boundary after its access, at one clock edge in every unit. The read-only `VERSION` register (0x004C) reads 1.0, the version of this register map and RTL. The C register header is `sw/chx_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/chx.f` is the design, `rtl/chx_checkers.f` the bound assertions) |
| `dv/` | cocotb testbench and functional coverage (`dv/tb`), reference models (`dv/model`), unit tests (`dv/unit`), top-level tests (`dv/tests`), proofs (`dv/formal`), Murphi models (`dv/murphi`), planted-fault table (`dv/mutants`), coverage flow (`dv/coverage`), gate-level runs (`dv/gate`) |
| `doc/` | `interface.rst` (ports, cell format, timing, scheduling rules), `registers.rst`, `design_review.rst`, `results.rst` (timing, synthesis, layout and gate-level figures, and the longer accounts behind the known issues) |
| `syn/` | elaboration and unit timing scripts, the full-build synthesis steps (one Tcl file each, run by make), and the unit layout flow (`syn/pnr`: config template, SDC, run script, corner checks, report reader, ASAP7 register-file wrapper and macro models) |
| `sw/` | C register header |

## Test command

```
make lint elab test formal mutants coverage
```

`bash .ci/run` installs the Python packages (cocotb 2.1, cocotb-coverage, NumPy, SciPy, pytest, pytest-xdist) and runs that command. Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Yices, OpenSTA, OpenROAD and Verible must be on the PATH. The test plan's functional cover points are sampled at the top's ports with cocotb-coverage (`dv/tb/funcov.py`): cell fate by reason, a report and a grant of one VOQ as its grant count wraps, every fence transition under traffic, credit at zero and back at its limit per class, both epsilon modes, converged and unconverged matchings, and each reset case. The SystemVerilog cover properties of `rtl/coverage` stay beside them.

On a clean clone of this RTL with an empty HOME, on the 8-core machine with other simulations and gate-level runs beside it, `bash .ci/run` passed in 73.7 minutes: `make lint` in 425 s, `make elab` in 251 s, `make test` in 1,421 s (361 passed, 1 known failure: `occupancy[0.95]`), `make formal` in 122 s, `make mutants` in 849 s (57 of 57 rows pass, one waived on an equivalence proof) and `make coverage` in 1,348 s. This misses the half-hour aim. The 32-port simulator build took 224 s in Verilator and 854 s of C++ with four jobs on that machine (161 s and 400 s on an idle one). `dv/tb/runner.py` caps GCC's alias queries per load, which keeps the 32-port top's largest C++ file from binding that build, and commit's unit test builds at 8 and 32 ports in each of its planted-fault runs.

The simulators make public only the top module and the signals listed in `dv/tb/public.vlt`, so a test that reaches a signal below the top must add it there. `make test` ends by printing each build's Verilator and C++ times. `dv/formal/run.sh` runs the proofs and the planted faults of the proofs at the same time, up to half the core count, each with its own time limit.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on the 32-port build as synthesized (ASAP7 register-file wrapper and macro models), Verible lint and format on every RTL file and on the ASAP7 wrapper and models |
| `make elab` | Yosys elaboration of both builds: no latch, no combinational loop, no undriven or multiply driven net, no inferred memory over 4,096 bits outside the register-file wrapper |
| `make test` | unit tests and top-level tests on both builds, assertions on, random initial state, fixed seeds, and every req_track unit case at 32 ports on the ASAP7 register-file wrapper and macro models too |
| `make formal` | SymbiYosys proofs of commit, slot_ctl (answers, and in-flight counters), credit, fence and auction, and a counterexample for each planted fault of `dv/formal/faults.txt`, run side by side |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each on a copy of the RTL against its unit test, after that test passes on the unmodified RTL |
| `make coverage` | unit and 8-port top-level tests on a fresh copy of the tree: line and branch coverage per unit against 90% with the exclusions of `dv/coverage/exclusions.txt`, the cover properties and the functional cover points; fails on any short figure, unhit point or missing report |
| `make test-full` | every test, the long acceptance runs included |
| `make test-sched-long` | use case 1 at loads 0.90, 0.95 and 0.98; fails when a load carries under 99% |
| `make occupancy` | the max-weight reference and loop-model study (`dv/model/BUDGET.txt` holds its figures) |
| `make model` | the two Murphi models of the loop protocol and their counterexample runs, with rumur (installed with apt if missing), outside CI |
| `make timing` | every unit alone at the slow ASAP7 corner: link_rx and link_tx per port, the 8-port crossbar and one 32-port crossbar output, slot_ctl, commit, credit, csr and fence at 32 ports, and req_track, weight and auction at 8 and 32 ports. Every row runs and the target fails at the end on any miss; `make timing-<row>` runs one row (for example `timing-req_track32`) |
| `make timing-auction-stages` | each auction stage alone at 32 ports in a stage wrapper that gives every stage input its own flop; every stage runs and the target fails at the end on any miss |
| `make synth` | both builds (`SYNTH_TOPS`) synthesized by Yosys unit by unit with the hierarchy kept (the crossbar as one netlist per output and the auction as one netlist per stage). Each unit netlist is timed alone and, after its ports are buffered, through its timing model, and the paths between units are timed against those models by OpenSTA at the slow ASAP7 corner, unplaced, data pins only. Make rebuilds a unit only when its RTL files or the synthesis steps change, and `SYNTH_UNITS="UNIT..."` builds and times the named units alone. The 32-port build uses the ASAP7 register-file macros |
| `make pnr` | each unit through the OpenROAD flow on ASAP7 at the WC and BC corners, then `syn/pnr/report.py`, which fails on an unrouted net, a router DRC violation, negative setup or hold slack at either corner, or a missing or unreadable report (not in CI) |
| `make gate-reset` | the synthesized 8-port netlist in Icarus with the ASAP7 cell models, from unknown state: valid and start-of-cell on every port, the APB ready and error, the interrupt and the trace valid must be known in the last 8 of 16 reset cycles and in each of 400 cycles after release, and a run without reset must show unknown outputs first (not in CI) |
| `make gate-test` | every `test_top_datapath` case, each in its own simulation, on the synthesized 8-port netlist in Verilator with the ASAP7 combinational cell models and `dv/gate/chx_asap7_flops.v` for the flops, each unit netlist built as its own Verilator library (not in CI) |
| `make gate-test-port` | every link_rx and link_tx unit test on that unit's synthesized netlist in Verilator, with the same cell and flop models (not in CI) |

## Measured results

Sustained figures are from the 8-port top on the diagonal pattern, in which each input i receives a cell in a slot with probability equal to the load, two thirds of them for output i and one third for output i + 1 (mod NPORTS), all in the high class. They were taken with loop latency 3, seed 1, 2,000 warm-up and 20,000 measured slots, and `EPSILON` at 0x00010080 (fraction mode, eps_shift 8), which is its reset value.

Not every figure is of the present RTL. The present RTL differs from the one before it only in link_rx, which now counts every slot without a cell in the run of lost headers. The rows that name `make test` were taken in `bash .ci/run` on a clean clone of this RTL. The long cases `test_top_errors[8-bad_links]`, `test_top_fence[8-port_failure_link_down]` and `[8-port_failure_bad_headers]`, and at 32 ports every case of `test_top_discard`, `test_top_down_rule`, `test_top_framing`, `test_top_errors`, `test_top_loop` and `test_top_reset`, the six older cases of `test_top_fence` and `test_top_sched_readmission[32]` ran on this RTL too, with the link_rx bound checker before it judged each header from the pins, and the 32-port cases of `test_top_framing` with that test's expected fence entries before they counted a slot without a cell. The 32-port cases of `test_top_voq_limit` are of link_rx's RTL of two changes before. The `make test-sched-long` rows, the credit wrap row and the other 32-port figures of `make test-full`, other than the MC tracker's, are of release 1.0's RTL, with its one-slot commit. `test_top_sched_sustained[0.95]` (`make test`) gave 151,976 of 152,017 cells carried (99.97%) and a mean occupancy of 186.8 cells against the max-weight reference's 69.3 (2.69 times), on commit's RTL before its last restructure of the first-grant requests, which leaves every grant as it was (commit's unit test compares every grant with the model).

| figure | requirement | measured | target that measured it |
|---|---|---|---|
| Report to grant-out at zero load, 8 ports | at most 40 cycles | 21 to 24 cycles over 128 cells | `make test` (`test_top_latency`) |
| Report to grant-out at zero load, 32 ports | at most 40 cycles | 21 to 24 cycles over 512 cells | `make test` (`test_top_latency`) |
| Carried throughput at loads 0.90, 0.95 and 0.98 | at least 99% of offered | 99.99% (143,910 carried against 143,924 offered), 99.97% (151,977 of 152,017) and 99.27% (155,582 of 156,731) | `make test-sched-long` |
| Mean VOQ occupancy against max-weight every slot, loads 0.90, 0.95 and 0.98 | at most 1.5 times | 3.21, 2.92 and 5.54 times (106.4, 202.1 and 950.7 cells against 33.2, 69.3 and 171.5), missed | `make test-sched-long` |
| Diagnostic, not the target: occupancy against a max-weight matcher that sees the same loop delays | none | 0.97, 1.32 and 3.76 times (109.3, 152.7 and 252.8 cells) | `make test-sched-long` |
| Lemma 2 bound on converged slots | W* - n epsilon | held on every converged matching (14,013, 14,238 and 14,537 of 20,000 a run, smallest margin 6) | `make test-sched-long` |
| Snapshot weights against the tracker and weight models | equal | about 1,280,000 pair weights a sustained run and 640,000 in `all_weights_equal`, no mismatch | `make test-sched-long`, `make test` |
| All weights equal for 10,000 slots | converged matchings, Lemma 2 on each, even service | 10,000 of 10,000 converged and checked, each pair granted exactly 4 times in every 32-slot window | `make test` (`test_top_sched[all_weights_equal]`) |
| Bad links, load 0.8 | within 2% of error-free | 8 ports: 25,361 against 25,417 cells carried (0.22% less, 68 headers corrupted, 614 reports dropped); 32 ports: 20,218 against 20,287 (0.34% less, 52 headers corrupted, 478 reports dropped); every port UP throughout on both | `make test-full` (`test_top_errors[8-bad_links]`, `test_top_errors[32-bad_links]`) |
| Credit counters wrapping with credit returns lost | credit recovers after the wrap | passed: every input sent 67,000 cells to its output through the 16-bit wrap with 1 uplink and 1 downlink header in 200 corrupted, all 536,000 cells accounted for, Lemma 2 held on all 68,177 converged of 68,504 matchings, and with the egress held each output then took exactly its limit of 16 | `make test-full` (`test_top_sched[credit_wrap_lost_returns]`) |
| Port failure, other ports' throughput | under 1% loss | 8 ports: 7,980 against 7,973 cells (link down, no loss), 7,969 (bad headers, 0.05% less), 7,974 (silent link) and 7,980 (bad headers or link cuts between slots without a cell); 32 ports: 9,796 against 9,789 (link down), 9,738 against 9,789 (bad headers, 0.52% less) and 9,746 against 9,789 (silent link, 0.44% less) | `make test-full` (`test_top_fence[8-port_failure_link_down]`, `[8-port_failure_bad_headers]`, `[32-port_failure_link_down]`, `[32-port_failure_bad_headers]`, `[32-port_failure_silent_link]`), `make test` (`[8-port_failure_silent_link]`, `[8-port_failure_headers_between_silence]`, `[8-port_failure_cuts_between_silence]`) |
| Port readmission under load, 32 ports, L = 40 | no stale grants after readmission | passed: no grant to or from the readmitted port finds its VOQ empty, with reclaimed grants whose cells the card served kept charged | `make test-full` (`test_top_fence[32-readmission_waits_for_grants]`) |
| Port whose every cell is discarded (cut after word 0, by a stray start-of-cell ahead of its slot, or by `pcs_rx_link_up` low on word 1 at card phases 1, 2 and 3), load 0.8, L = 8 | leaves every matching within 8 slots, readmitted after one report round with no stale grants | 8 ports: DOWN from the third cut slot (f + 2), RESYNC one slot after whole cells return and UP one 16-slot report round later, no grant answered idle after readmission, the other ports carried 440 cells against 432 in a run without the fault (framing cuts) and 438, 447 and 438 against 437, 447 and 438 (link cuts at phases 1, 2 and 3, `FRAMING_ERRORS` unchanged); 32 ports passed, UP one report round and one slot after RESYNC where the round ends on report B | `make test` (`test_top_discard[8-*]`), `make test-full` (`[32-*]`) |
| Port that delivers no good header and puts a slot without a cell between its lost ones (`pcs_rx_link_up` low on word 0 of one cell and on word 1 of the next at card phases 1 and 2, either first, or a header failing CRC-16 every other slot with no cell between at every card phase, either first), load 0.8, L = 8 and 40 | leaves every matching within 8 slots, no cell to or from it afterwards, readmitted after one report round with no stale grants, other ports under 1% loss | 8 ports: DOWN at f + 2 in every case, in no matching after f + 7 and no cell after tx slot f + 3, UP 12 to 16 slots after RESYNC, no grant answered empty; the other ports carried 312 to 580 cells against 312 to 578 without the fault (link drops) and at least their cells without the fault (bad headers). 32 ports: DOWN at f + 2, in no matching after f + 6, UP 33 slots after RESYNC. On the RTL before a slot without a cell counted, the same stimulus gave DOWN at f + 4 or f + 5 and matchings up to f + 10 | `make test` (`test_top_discard[8-link_drops_*]`, `test_top_down_rule[8-bad_headers_between_empty_slots_take_port_down]`, `test_top_fence[8-port_failure_headers_between_silence]`, `[8-port_failure_cuts_between_silence]`), `make test-full` (`test_top_discard[32-link_drops_*]`, `test_top_down_rule[32-bad_headers_between_empty_slots_take_port_down]`) |
| Three lost headers (header errors, discarded cells and slots without a cell in any order, every card phase) against two | three in a row take the port DOWN in the header of the third one's slot and out of every matching, and two before a good header never do | passed on both builds, 12 patterns of three (four with a slot without a cell) and seven of two; with use case 2's error rates plus a stray start-of-cell and a cut cell at one in 1,000 slots on every port, no port left UP over 10,000 slots at 8 ports (87 header, 82 stray and 83 cut faults, 1,523 reports dropped) and 2,500 at 32 ports | `make test` (`test_top_down_rule[8-*]`), `make test-full` (`[32-*]`) |
| Runs of lost headers with link drops (`pcs_rx_link_up` low on word 1 of a cell before its slot, mixed with framing cuts and header errors in every order, low in cycle 4s - 1, or low on a cell after its slot began, at every card phase) | three in a row take the port DOWN in the header of the third one's slot and a drop in cycle 4s - 1 in that slot's, and fewer than three before a good header never do; the port leaves every matching within 8 slots and is readmitted after one report round with no stale grants | passed on both builds with the DOWN and RESYNC slots that the receive model gives for the pins recorded at the top: 26 runs of three (19 orders, 3 with slots without a cell, 4 cleared by a good header cut late), 4 runs after a good header cut late and a slot without a cell, 19 drops in cycle 4s - 1, and 160 runs of two or broken runs at 8 ports (320 at 32); a port of each phase whose every cell was cut for 60 to 120 slots went DOWN at f + 2 (at f by the link rule at phase 0) and UP one report round after RESYNC (16 slots at 8 ports, 33 at 32); `FRAMING_ERRORS` counted the framing cuts alone | `make test` (`test_top_down_rule[8-link_*]`, `[8-late_cut_then_no_cell]`), `make test-full` (`[32-link_*]`, `[32-late_cut_then_no_cell]`) |
| A PCS flag on word 1 or 2 of a cell cut late | counted in `PCS_ERRORS` | passed at 8 ports for card phases 0 and 1, and in the link_rx unit test at every flagged word | `make test` (`test_top_discard[8-pcs_flag_before_late_cut]`, `dv/unit/link_rx`) |
| `VOQ_LIMIT` lowered below held estimates with grants in flight, around reports A and B, with write-offs, under load and raised and lowered again | no assertion, held Q kept until the next report, clamped reports counted in `PROTOCOL_ERRORS`, grants within the clamped occupancy | passed, 5 cases on both builds | `make test` (`test_top_voq_limit[8-*]`), `make test-full` (`[32-*]`) |
| Credit with every egress held, 32 ports | each output takes exactly its limit per class | passed: every output took 5 class-0 and 3 class-1 cells, and every cell was delivered once after the drain | `make test-full` (`test_top_datapath[32-credit_with_egress_held]`) |
| Report and grant of one VOQ in one slot across the grant count wrap | no lost slot, counts equal the tracker model | passed on both builds: every input granted in each of 160 tx slots while its count wrapped from 4095 to 0, no empty slot, RECONCILES and PROTOCOL_ERRORS equal to the tracker model | `make test` (`test_top_wrap`) |
| Served cell lost to a header error | excess grants answered idle, none after the report's slot plus 2 | passed on both builds, with two grants charged after the report that removed their excess | `make test` (`test_top_errors[served_cell_header_lost]`) |
| No grant answered idle under uniform load 0.5 without faults | a grant needs a cell | passed: 6,082 grants at 8 ports and 6,457 at 32 ports, none idle | `make test` (`test_top_grant_bounds`) |
| Register fields, byte strobes, APPLY, IRQ_STATUS strobes, PORT_STATE, pprot and one wait state through APB | as the register map | passed on both builds | `make test` (`test_top_register_access[register_fields]`) |
| Every counter cleared by a write with any data and strobes | as the register map | passed on both builds | `make test` (`test_top_register_access[counters_clear_each]`) |
| MATCHINGS, CONVERGED and DROPPED_EDGES against the trace | each matching counted at the end of its trace cycle | exact on both builds, with clears and reads at every phase of the slot | `make test` (`test_top_register_access`) |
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
| Error window with cells cut by `pcs_rx_link_up` low before their slot (card phases 1 to 3) and late (phase 0), thresholds 1 and 0 | a discarded cell takes no window place and no link cut is an errored place | passed on the 8-port build: a DEGRADED port returned to UP after 1,032 slots at phases 1 to 3 and 1,024 at phase 0, a second window of cuts left every port UP, and `FRAMING_ERRORS`, `PAYLOAD_ERRORS` and `PCS_ERRORS` stayed 0 | `make test` (`test_top_window[window_places_with_link_cuts]`) |
| Framing errors and cut cells: a stray start-of-cell and a gap on words 1 to 3 at every card phase, the phase 2 fragment cut late, two and four cuts in one cell, cuts in consecutive slots, late cuts of idle, ungranted, mismatched and bad-header cells, late cuts on both sides of a DEGRADED to DOWN window end, and cells cut by `pcs_rx_link_up` low on words 1 to 3 at every card phase, alone, three in a row, with bad headers, on a stray start-of-cell's fragment and with PCS flags on either side of the drop | early cuts discarded, late cuts forwarded with zeroed words and both marks, one fate a granted slot, every counter as the specification, link cuts outside `FRAMING_ERRORS`, DOWN at the third slot in a row without a good header | passed on both builds: every counter of every port exact, the fate and the output's next tx slot of every granted slot, every cell sent, and each port's DOWN and RESYNC slots as the fence rules give them | `make test` (`test_top_framing`), `make test-full` (`[32-link_cut*]`) |
| Auction against the bit-exact model | equal | every matching of every top-level scheduling run on both builds and of the 8-port auction unit test | `make test` |
| Every matching against the auction model, diagonal load 0.9 then a permutation (input i to output i + 3) at load 0.98, 600 measured slots | equal to the model, Lemma 2 on converged matchings | 8 ports: 600 of 600 matchings equal to the model, 461 converged (263 in the permutation half), Lemma 2 held on all 461 with smallest margin 6. 32 ports: 600 of 600 matchings equal to the model, 234 converged (222 in the permutation half), Lemma 2 held on all 234 with smallest margin 32, on the release before; on this release's RTL the case passed again, and its figures were not kept | `make test` (`test_top_sched_model[8]`), `make test-full` (`test_top_sched_model[32]`) |
| Price renormalization, constant epsilon 8191, diagonal load 0.9 for 400 slots | carried prices and PRICE_SATURATIONS equal to the model | 8 ports: 562 matchings, every carried price equal to the model, PRICE_SATURATIONS 0 against the model's 0, renormalization took off 1,000,286 to 1,122,955 per context, highest price after an iteration 24,581. 32 ports: 886 matchings, PRICE_SATURATIONS 0 against the model's 0, renormalization took off 901,788 to 959,047 per context, highest price after an iteration 16,430 | `make test` (`test_top_sched_renormalization[8]`), `make test-full` (`test_top_sched_renormalization[32]`) |
| Readmission with the snapshot weight check, uniform load 0.6, L = 8, port 5 held DOWN for 150 slots, then a second outage with 14 reclaimed answers in RESYNC | snapshot weights equal to the tracker and weight models, with the RESYNC rule of VOQ tracking | 8 ports: passed, 550 matchings, 19,172 exact weight checks, no mismatch, 15 of port 5's VOQs restarted their age; 32 ports: passed, 550 matchings, none converged, so Lemma 2 was not checked there | `make test` (`test_top_sched_readmission[8]`), `make test-full` (`[32]`) |
| An APPLY against the cycle it takes effect | every field of one apply changes at the second slot boundary after the access, in every unit at one edge | passed on the 8-port build: a shadow write at the staging edge is not taken, applies in consecutive slots take effect a slot apart, a reset before and after staging cuts a pending apply, and the epsilon of every matching around an apply is the old or new value as that cycle says | `make test` (`test_top_precedence[8-applies_back_to_back]`, `test_top_reset_edges`, `test_top_csr`, `dv/unit/csr`) |
| The auction model on the 32-port `dominant_row` case | converged matchings while weights hold still | 0 of 60 converge in the model as in the RTL; the prices neither cycle nor grow, and a matching needs 5 to 2,958 iterations from its carried prices (doc/results.rst, Scheduler findings) | `make test` (`test_model`) |
| PRICE_SATURATIONS with ports joining the scheduled set one a matching, constant epsilon 8191 | equal to the auction model | 32 ports: 130 against the model's 130; 8 ports: 0 against 0, because the model cannot saturate a price there | `make test-full` (`test_top_sched_price_saturation[32]`), `make test` (`[8]`) |
| Snapshot weights, scheduled mask and epsilon against the cycle of a report, grant, write-off, credit running out, a fence transition and a WEIGHT apply | the cycles of the interface specification | exact at every latch offset checked on both builds; at 32 ports the write-off meets every latch offset of the frame, and 110,592 high-class terms around `hi_shift` changes were exact, 5,572 of them taken from an event's recompute before the sweep | `make test` (`test_top_precedence[8-*_against_latch]`, `test_top_sched_hi_shift[8-*]`), `make test-full` (`[32-grant_against_latch]`, `[32-hi_shift_change_sweep]`) |
| Random admin-enable toggles under load, with and without header faults | every matching, weight, grant and PRICE_SATURATIONS equal to the models, every cell delivered once or counted | passed on the 8-port build | `make test` (`test_top_sched_random_toggles`) |
| CREDIT_LIMIT raised and lowered at an APPLY boundary | the new limit read by commit from the first cycle it is live, no grant past it | passed on the 8-port build | `make test` (`test_top_precedence[8-credit_limit_at_boundary]`, `[8-credit_limit_lowered_at_boundary]`) |
| Register map agreement | addresses, fields, reset values and VERSION 1.0 agree in `doc/registers.rst`, `sw/chx_regs.h`, `rtl/csr` and the csr model, and a planted disagreement in each is found | passed | `make test` (`dv/unit/csr/test_regs_header.py`) |
| MC message model: one input and class, two outputs, an active window and a known range of two, sequence numbers mod 4, with lost and corrupted reports, grants and answers, output and input fences and a card reset | no copy delivered twice or outside its group, order per output, every copy delivered or counted, card and fabric agree on the released count, no deadlock, under 5 minutes | 254,276 states, no error, every cover point reached, 105 to 149 s on a loaded machine; each of 9 counterexample runs (a dropped rule or a planted fault) finds its error | `make model` |
| MC loop in the reference model: the fabric's MC tracker model, credit and one card per port, with lost reports, header errors, mismatched answers, fences, card resets and a block reset | no copy with two fates, the granted cell forwarded, order per output, copies only to the group's outputs, every cell's copies accounted for after a drain, card and fabric agree on the released count | passed; each loop rule that the specification dropped (acting on the first DOWN header, learning in DOWN, passing only granted cells at an input fence) is caught by these checks | `make test` (`test_mc_model`) |
| MC tracker against the reference model, every output in every cycle | equal | passed at 8 ports (release in order, learning rules, output and input fences, DOWN, two ports fenced at once, random traffic, reset in mid-traffic); three cases at 32 ports passed in a separate run | `make test` (`dv/unit/mc_track`), 32 ports `make test-full` |
| Consecutive matchings on the last credit of an output class and on the last cell of a VOQ | the second matching's edge dropped, no grant past the credit limit, no second grant, no empty slot | 8 ports: passed, 16 and 14 cases of each kind; a copy of commit whose flags always take the form for no grant of the matching before fails both (its credit and commit checkers fire). 32 ports not run | `make test` (`test_top_commit_overlap[8-*]`) |
| Loop messages model, one VOQ, L = 2, count modulus 4 | no error, under 5 minutes | 69,056 states, no error, every cover point reached, 36 to 69 s depending on the machine's load | `make model` |
| Tracker event pipeline model, one port, two VOQs | no error, under 5 minutes | 447,552 states (depth 3) and 122,368 states (depth 2), no error, every cover point reached | `make model` |
| Planted faults (deliberate test bugs, each on a copy of the RTL) | every row caught, at most two survivors waived on an equivalence proof | 57 rows on this RTL: 56 caught and one waived (an MC tracker slice widened past a narrower target, proved equal by eqy at 8 and 32 ports). The row of link_rx's old flag of discarded cells left the table with its line, and a row drawn on the new run of lost headers took its number, 81, because the draw numbers a row one above the highest in the table | `make mutants` |
| Line and branch coverage, cover points | 90% per unit, every point hit | 99.8% of source lines, 99.9% of line points and 99.3% of branch points in total, every unit at 92.5% or more (lowest weight branches, 37 of 40; link_rx, commit and the MC tracker 100%); every cover property and functional bin hit; 1,348 s with 8 jobs beside other runs | `make coverage` |

Proofs (`make formal`, SymbiYosys with smtbmc and Yices, run by `dv/formal/run.sh`, which prints each proof's method, depth and time). Every proof is unbounded, by k-induction at the depth given, and each one's properties also run as concurrent SVA in a bound checker during the unit's Verilator test. All 16 planted faults of `dv/formal/faults.txt` give a counterexample.

| proof | property | size | method |
|---|---|---|---|
| commit | every grant set is a partial permutation, no grant goes to or from an unscheduled port, and a VOQ holding one cell is granted once, with two matchings in flight | NPORTS = 4 | k-induction, depth 28 |
| slot_ctl | each slot's answer carries exactly the grant strobed L + 1 slots before it, valid or not | NPORTS = 2, every L from 2 to 64, fixed from reset | k-induction, depth 8 |
| slot_ctl_count | the in-flight counters equal the grants in flight, never underflow, and are zero 4L + 3 cycles after the last grant | NPORTS = 2, L = 2 to 8, fixed from reset | k-induction, depth 52 |
| credit | outstanding cells stay below the limit at every grant while no card moves its freed count back, and a refused freed count never moves freed | NPORTS = 2, any limit applied at the end of any slot | k-induction, depth 16 |
| fence | only the fence table's transitions, scheduled exactly in UP and DEGRADED, and out of the scheduled set one slot after link_up falls | NPORTS = 2 | k-induction, depth 8 |
| auction | in every context no output is held by two inputs and an assigned input holds exactly one port of the build, and every delivered matching is a partial permutation | NPORTS = 8 (the small build), free weights, pair counts, epsilon and fence mask | k-induction, depth 20 |

The slot_ctl proof keeps a reference table with one row per answer slot, written by each strobe and cleared by each answer, and ties every history row of the unit to it: a row the unit has already read is marked empty, any other row marked valid holds its reference row, and any other row has no reference grant. These invariants use no arithmetic on the row index, so the induction depth does not grow with L. Planted fault 13 (the top bit of L dropped from the history write address) is caught only at L = 64. `run.sh` gives the slot_ctl proof 1,800 s and every other proof 600 s before it fails it.

## Timing, synthesis and layout

Every unit meets 2,083 ps at the slow ASAP7 corner at 8 ports. At 32 ports every unit meets but commit, the MC tracker and the auction as a whole unit. `doc/results.rst` gives each unit's figure, the synthesis of both builds, the layouts and the gate-level checks.

| unit | 32 ports, `make timing` | layout, `make pnr` |
|---|---|---|
| link_rx, link_tx (per port) | +526.2 ps, +1,247.8 ps | both clean at both corners |
| xbar (one output) | +1,087.6 ps | clean at both corners (4 ports, hold repaired to 20 ps) |
| slot_ctl | +513.0 ps | clean at both corners (8 ports) |
| req_track | +477.8 ps, records in register-file macros | clean at both corners (4 ports) |
| weight | +448.7 ps | clean at both corners (4 ports) |
| auction | -2,740.9 ps, missed (`make timing-auction32`); stages 1 to 4 alone +40.9, +48.8, +188.1 and +212.2 ps (`make timing-auction-stages`) | clean at both corners (4 ports) |
| commit | -1,068.1 ps, missed (+925.7 ps at 8 ports) | clean at both corners (8 ports) |
| mc_track | -1,643.3 ps, missed, on the RTL before its last change (+271.7 ps at 8 ports) | not laid out |
| credit | +440.5 ps | clean at both corners (8 ports) |
| fence | +1,628.6 ps | clean at both corners (8 ports) |
| csr | +458.2 ps | clean at both corners (8 ports) |

`make pnr` lays out link_rx and link_tx per port, and the other units at 8 ports except xbar, req_track, weight and the auction, which pass 40,000 cells at 8 ports in the layout flow's own synthesis and are laid out at 4 ports (doc/results.rst, Layout sizes). A layout is clean when every net is routed, the router leaves no DRC violation and no setup or hold slack is negative at WC or BC. The unit SDC takes 20 ps as the minimum input delay, the earliest change that the output budget of a neighbouring unit allows, so the hold budgets of two units meet (doc/results.rst, Layout). Every unit in the table but the MC tracker is laid out on this SDC and on this RTL, and every layout is clean. The MC tracker has no layout. xbar, csr and the auction repair hold past zero by a margin in the unit table (20 ps for xbar, whose one output path moved by more than 5 ps between global and detailed routing, and 5 ps for the other two).

On this RTL `make synth SYNTH_TOPS=chx_top_8p`, run from an empty build folder, passes with +533.1 ps assembled over 592,387 cells, with the worst path between units from slot_ctl into credit and the worst unit alone credit (+717.5 ps). The whole 32-port build passed `make synth` on release 1.0's RTL with +510.3 ps assembled over 4,123,839 cells, with the worst path inside the auction, and was not synthesized whole on a later RTL. Its units csr and the auction stages were synthesized and timed alone on the RTL before the link-drop change, unplaced, and each meets.

## Known issues

Each line is a feature not yet built, a missed target, a failing test, a check not yet run or a weakness found by review, with its reason.

- Multicast is not in the top, because link_rx, link_tx, weight, commit, slot_ctl, credit, xbar, fence and csr do not carry MC yet; only the MC tracker is built, and the MC registers and headers are specified but not in the RTL.
- commit misses 2,083 ps at 32 ports by 1,068.1 ps (`make timing-commit32`), because the second accept of one matching selects the forms of the next matching's first-grant requests in the next cycle (doc/results.rst, commit).
- The MC tracker has no layout, because it is not yet in the top.
- The MC tracker misses 2,083 ps at 32 ports by 1,643.3 ps (`make timing-mc_track32`, on its RTL before the last change), because the activation choice, the 64-way group select, the class choice and the group-table read select share one cycle.
- The whole 32-port build was last synthesized (`make synth SYNTH_TOPS=chx_top_32p`) on release 1.0's RTL, because a run takes over two hours beside other runs and has not been run to its end on a later RTL.
- The 32-port auction misses 2,083 ps as a whole unit by 2,740.9 ps over 707,254 cells (`make timing-auction32`), where each of its four stages meets alone in a wrapper that gives every stage input its own flop (`make timing-auction-stages`). The path was not named, because the run did not keep flop names, and the auction has not been changed for it yet (doc/results.rst, auction).
- The auction stage figures time the take-own and bidder flags as plain flops in the stage wrapper, where the unit now has reset flops, so their cost shows only in the whole-unit run, whose worst path was not named.
- Occupancy misses 1.5 times the max-weight reference at loads 0.90 and 0.95 (`make test-sched-long`), because the loop's delay alone costs more than that. `test_top_sched_occupancy` is a known failure.
- Occupancy at load 0.98 is 950.7 cells (`make test-sched-long`), 5.54 times the max-weight reference, because of the auction. A max-weight matcher with the same loop delays holds 252.8 cells there, 1.47 times the reference and inside the target. In the occupancy study (`dv/model/BUDGET.txt`) the 0.98 occupancy was still rising at the end of the run, so the figure is that of a 20,000-slot run and not a steady state.
- The sustained figures are not checked on the requirements' workload, the non-uniform pattern of the reference paper's simulations, because the paper does not give its arrival matrix. They are taken on the diagonal pattern instead.
- Load 0.98 carried 99.27% on release 1.0's RTL, close to the 99% floor, and was not taken again on this RTL.
- The 32-port cases of `test_top_commit_overlap` have not run (marked long), because their build did not finish beside the other builds.
- A credit limit lowered at the start of slot m + 2 is live after the edge check of matching m, so m's grants are counted against the old limit (doc/interface.rst, Credit).
- The credit unit bench compares both credit flags with the model in the first cycle of each slot only, and its counter-wrap case wraps about 600 slots before its end, so a change of seed or rates could lose the wrap.
- The MC age counts slots from activation, not from when the cell became known, because the known range keeps no time stamps.
- The 32-port MC tracker holds about 45 kbit of queue state and 4 kbit of group table (65,060 flops), above the plan's 42 kbit, because its outputs are registered.
- Cells that a card drops in a block reset are counted nowhere (doc/interface.rst, Multicast).
- A port that shows DOWN in one header only gives its card no DOWN pair, so the fabric learns that queue's forgotten cells again only through the oldest-cell report, about one cell in 8 slots a class (found by reasoning, not tested).
- The 32-port MC tracker cases run only in `make test-full`, because the 32-port unit build takes several minutes.
- `VERSION` reads 1.0 although the register map gained `HEADER_LOSSES`, because the release number moves only with the multicast release.
- The 32-port auction case `dominant_row` (`make test-full`) converges in none of its 60 slots, because a matching from carried prices needs more than four iterations there, and the model agrees.
- The staggered tie order converges on equal weights only when a context's prices are equal, because prices left apart by earlier unequal weights stay apart.
- Tracker events still wait for their phase, because moving every event one cycle earlier needs `GRANT_EST_MAX` cut from 6 to 4 in the same change.
- A data cell lost after the card served it is granted again once a loop until its VOQ's next report, because only a report repairs the estimate (`test_top_loop[32-late_answer_reconciled_once]`).
- At 32 ports `test_top_sched_readmission` converges no matching and `test_top_sched_renormalization` 14, so Lemma 2 is checked there on few or no matchings.
- The top-level weight check compares a snapshot weight exactly only where the pair held still over the latch slot and the four slots before it, because the monitor cannot date every update inside that window.
- PRICE_SATURATIONS is checked against the model at 32 ports only, because the 8-port auction model cannot drive a price past 245,730.
- At 32 ports a port taken DOWN by three lost headers is in its last matching about 7.75 slots after the first of them, inside use case 3's 8 slots by a quarter slot (`test_top_down_rule[32-three_lost_in_a_row_take_port_down]`), because matchings that the auction started before the DOWN decision still name the port when they are delivered (commit grants the port nothing after it leaves the scheduled set).
- The loop model of the occupancy study (`dv/model/loop_model.py`) hands commit the boost flags that the grant of the slot before has already cleared, where commit reads them a cycle earlier, so its diagnostic figures can differ from the block wherever a VOQ is boosted (found by reading, not measured).
- The top-level tests cannot show that `pcs_rx_link_up` low in cycle 4s - 1 clears the run of lost headers, because that drop takes the port DOWN by itself and the two good headers that RESYNC needs clear the run as well, so the clear is left to the link_rx unit test (found by reasoning).
- A cell with a bad header that `pcs_rx_link_up` low cuts after its slot began counts in no receive error counter, because a late cut is never a header error and a link cut is no framing error. In a granted slot it counts in `HEADER_LOSSES`, but without a grant it is dropped without a count (found by a link_rx unit probe).
- The readmission check of the fence tests (`check_readmission`) leaves `LINK_CUT` and `FRAMING_CUT` out of the faults that destroy a report, so a case that cut cells after RESYNC would wait for reports its card could not deliver and fail falsely (found by reading).
- A card that leaves out word 0 of every other cell and sends the rest whole stays UP and is never marked DEGRADED, although half its cells are lost, because a slot without a cell takes no place in the error window and one such slot between good headers never makes a run of three lost headers (found by a link_rx unit probe at card phase 1 over 2,400 slots, not tested at the top). A granted slot of such a card counts in `EMPTY_SLOTS`.
- The 32-port port failures `test_top_fence[32-port_failure_headers_between_silence]` and `[32-port_failure_cuts_between_silence]` have not been run, and the 32-port cases of drops on word 0 and word 1 in turn and of bad headers between empty slots ran with the link_rx bound checker before it judged each header from the pins.
- `test_top_down_rule[*-bad_headers_between_empty_slots_take_port_down]` checks the other ports' loss against a run without the fault, but the faulted run carries up to 15% more there, because no cell waits for the DOWN port, so only a large loss would fail it.
- The framing checks count a slot whose cell the link or a silent card lost as a slot without a cell, but no framing case sends such a slot, so that path of the check has not run.
- The fence priority test does not meet DOWN to RESYNC with a DOWN condition at one boundary, because every DOWN condition but the admin enable also ends the good headers that RESYNC needs.
- The credit proof assumes that no card moves its freed count back, so a lower count is checked in simulation only (`test_top_precedence[8-freed_count_moves_back]`).
- The slot_ctl in-flight counter proof covers L = 2 to 8 only, because an L-independent invariant left the induction undecided.
- The auction ownership proof covers the 8-port build only, so the 32-port build is checked for it in simulation only.
- The commit proof leaves the fence free, so it does not show that the fill may read the scheduled set of the capture cycle, which the specification makes equal to that of the edge-check cycle.
- The Murphi models are cut to their smallest colliding sizes and leave out credit, the auction, commit, the second class, other inputs, unicast beside MC, stamps, late answers and the block reset (doc/design_review.rst, Protocol models).
- The saturating returns of the weight, commit and csr helper functions read as uncovered, because Verilator 5.052 line coverage gives no count to a `return` inside an `if`.
- At 8 ports the slot_ctl history is built from flops in `make pnr`, because each of its row groups is below the register-file macro depth.
- The 32-port req_track figure places its register-file macros by global placement only, because `syn/unit_timing.sh` does no macro legalization.
- The unit timing models of `make synth` give each input pin a setup time that does not depend on its slew, so a path between units on a slow slew can be timed optimistically.
- The unit SDC times every port against one clock leaf of the unit's own tree, which assumes a balanced chip-level clock tree.
- Yosys merges flops with equal inputs even where the RTL copies a register to cut its fanout, so each copy needs an enable of its own.
- `test_top_epsilon_largest[32]` loads other VOQs above the one meant to be the largest, so the largest VOQ does not move through every row and column there.
- The scheduling, age and fence tests have no gate-level run, because they read the auction's context flops by name and synthesis does not keep those names.
