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
make lint elab test
```

`bash .ci/run` installs the Python packages (cocotb 2.1, cocotb-coverage, NumPy, SciPy, pytest) and runs that command. Verilator 5.052, slang, Yosys with read_slang, OpenSTA and Verible must be on the PATH.

Other targets: `make test-full` (long acceptance runs), `make timing` (long-path units alone at the slow ASAP7 corner), `make mutants` (the planted-fault table).

## Measured results

Results are filled in below from the runs named with them.
