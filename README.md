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

- Cut-through delineation and alignment of every port to the fabric slot, CRC-16 on every header and CRC-32 on data payloads, 1,024-cell error windows.
- VOQ tracking from absolute occupancy reports with cumulative grant counts, so a lost report, a lost grant or a misread slot is repaired at the VOQ's next report.
- An epsilon-auction scheduler after the reference paper on iterative scheduling algorithms (Sections II-B, II-D and II-E): four interleaved contexts share one four-stage bid/assign datapath and deliver one matching a slot, with prices carried between matchings and renormalized.
- Commit with per-edge occupancy and credit checks and a two-iteration round-robin fill of idle pairs.
- Credit per output and class on wrapping counts, repaired by the cumulative delivered counts in every downlink header.
- Per-port fencing (DOWN, RESYNC, UP, DEGRADED) with reclaim of in-flight grants.
- APB4 registers with shadowed configuration, 32-bit saturating counters and interrupts. The C register header is `sw/chx_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/chx.f` is the design, `rtl/chx_checkers.f` the bound assertions) |
| `dv/` | cocotb testbench (`dv/tb`), reference models (`dv/model`), unit tests (`dv/unit`), top-level tests (`dv/tests`), mutant table (`dv/mutants`) |
| `doc/` | `interface.rst` (ports, cell format, timing, scheduling rules), `registers.rst`, `design_review.rst` |
| `syn/` | elaboration and unit timing scripts |
| `sw/` | C register header |

## Test command

```
make lint elab test formal mutants
```

`bash .ci/run` installs the Python packages (cocotb 2.1, cocotb-coverage, NumPy, SciPy, pytest, pytest-xdist) and runs that command. Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Yices, OpenSTA, OpenROAD and Verible must be on the PATH. cocotb-coverage is installed as the requirements name it; the functional cover points are written as SystemVerilog `cover property` instead.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible lint and format on every RTL file |
| `make elab` | Yosys elaboration of both builds: no latch, no combinational loop, no undriven or multiply driven net, no inferred memory over 4,096 bits outside the register-file wrapper |
| `make test` | unit tests and top-level tests on both builds, assertions on, random initial state, fixed seeds |
| `make formal` | SymbiYosys proofs of commit, slot_ctl, credit and fence, and a counterexample for each planted fault of `dv/formal/faults.txt` |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its unit test |
| `make coverage` | line and branch coverage per unit against 90%, and the cover points |
| `make test-full` | every test, the long acceptance runs included |
| `make test-sched-long` | use case 1 at loads 0.90, 0.95 and 0.98 |
| `make occupancy` | the max-weight reference and loop-model study |
| `make timing` | auction, weight and commit at 32 ports and link_rx, each alone at the slow ASAP7 corner |

## Measured results

| figure | requirement | measured | target that measured it |
|---|---|---|---|
| Report to grant-out at zero load, 8 ports | at most 40 cycles | 17 to 20 cycles | `make test` (`test_top_latency`) |
| Report to grant-out at zero load, 32 ports | at most 40 cycles | 17 to 20 cycles | `make test` (`test_top_latency`) |
| Carried throughput, 8 ports, load 0.95 | at least 99% of offered | 99.97% (151,973 of 152,017) | `make test` (`test_top_sched_sustained[0.95]`) |
| Mean VOQ occupancy against max-weight, load 0.95 | at most 1.5 times | 3.05 times (211.5 against 69.3 cells), missed | `make test` (`test_top_sched_occupancy[0.95]`) |
| Mean VOQ occupancy against max-weight, load 0.90 | at most 1.5 times | 3.26 times (108.0 against 33.2 cells), missed | `make test-sched-long` |
| Load 0.98 | 99% carried, 1.5 times occupancy | 95.07% carried, queues growing, missed | `make test-sched-long` |
| Lemma 2 bound on converged slots | W* - n epsilon | held on every converged slot of the runs above | `make test` |
| Bad links, load 0.8, 8 ports | within 2% of error-free | 25,367 against 25,421 cells carried (0.2% less) | `make test-full` (`test_top_errors[8-bad_links]`) |
| Port failure, other ports' throughput | under 1% loss | 7,985 against 7,978 cells (no loss) | `make test-full` (`test_top_fence[8-port_failure_link_down]`) |
| Auction against the bit-exact model | equal | every matching of every scheduling run, about 170,000 over the runs of `make test-full`, no mismatch | `make test-full` |
| Planted faults | 30 caught | 30 of 30 caught | `make mutants` |
| Line and branch coverage | 90% per unit | 99.2% of lines and 98.2% of branches in total, every unit at 90% or more but the package (77.8%, an unused function since removed), 25 of 25 cover points; the run mixed two RTL versions of csr and auction | `make coverage` |

Timing, each unit alone, synthesized by Yosys, placed globally and buffered by OpenROAD, slow ASAP7 corner, ideal clock, 2,083 ps (`syn/unit_timing.sh`, the command `make timing` runs):

| unit | build | worst slack | cells | note |
|---|---|---|---|---|
| link_rx | per port | +612.3 ps | 18,062 | |
| link_tx | per port | +1,332.7 ps | 10,492 | |
| xbar | 8 ports | +1,103.2 ps | 27,330 | placed at 10% utilization so that its 8,364 pins fit |
| xbar | 32 ports | not measured | 445,834 | global placement did not converge |
| slot_ctl | 32 ports | +57.1 ps | 133,863 | grant history built as flops |
| csr | 32 ports | +313.1 ps | 92,483 | |
| fence | 32 ports | met | 1,515 | synthesized with ABC buffering |
| credit | 32 ports | +1,048 ps | 50,786 | synthesized with ABC buffering |
| commit | 32 ports | +230 ps | 102,947 | synthesized with ABC buffering |
| req_track | 8 ports | +59.2 ps | 38,911 | register file built as flops; 32 ports not measured |
| weight | 8 ports | +791.4 ps | 31,159 | |
| weight | 32 ports | -63.6 ps, missed | 492,604 | measured before the per-row configuration copies; not re-timed |
| auction | 8 ports | -407.7 ps, missed | 57,049 | third attempt; from -2,072 ps and -1,235 ps |
| auction | 32 ports | not measured | | |

"Synthesized with ABC buffering" marks figures taken with a variant of the script that lets ABC buffer and size before placement; the other figures come from the script as committed or an earlier form of it with pin placement. No figure includes clock skew or routed wires.

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a weakness found by review.

- Occupancy misses the 1.5x target at every load (3.05 times at 0.95). The loop from a report to the answer takes about 11 slots and every slot costs 7.6 cells at 0.95; the loop model (`make occupancy`) shows the miss with an exact max-weight matcher in every context too. A forecast of arrivals in the effective occupancy cut the loop model's occupancy from 196 to 157 cells at 0.95, which is still short of 104, and is not built. `test_top_sched_occupancy` is marked as a known failure.
- At load 0.98 the scheduler does not carry the load with the reset epsilon (fraction mode, shift 3): 95.07% carried. The loop model carries 99.5% with constant epsilon 1.
- With all weights equal no matching converges in four iterations (0 of 10,000), so the Lemma 2 check never applies there; commit's fill carries the load.
- link_rx counts one framing error where a stray start-of-cell opens a fragment that the next start-of-cell cuts, which should count a second. `test_top_errors[*-start_of_cell_inside_cell]` is marked as a known failure.
- A framing error found after the cell's slot has begun cannot stop a cut-through cell; the cell is forwarded with zeroed words and both marks, as the interface specification states.
- The auction misses 2,083 ps at 8 ports by 407.7 ps after three attempts, and the 32-port weight unit missed by 63.6 ps before a fix that has not been re-timed (see the timing table). The 32-port auction, crossbar and req_track have no timing figure.
- The slot_ctl proof covers L = 2 to 8, not 2 to 64.
- The coverage target is not in CI: its last run mixed two RTL versions of csr and auction, so its figures are not yet a measurement of one design.
- The loop protocol between the fabric and the line cards (grants, answers, reports) has no Murphi model yet.
- `make synth` of the full 32-port design, `make pnr` and the gate-level check are not built.
- The counter-saturation interrupt is tested at the unit level only; the top-level tests cannot reach 2^32 events.
- The top-level run of credit counters wrapping with lost returns (`test_top_sched[credit_wrap_lost_returns]`, long) failed its own check that the counts had wrapped at its earlier length; its length was raised and it has not been rerun. The unit test covers the wrap over 68,000 slots.
