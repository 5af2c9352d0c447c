# Planted faults

The rows of `mutants.tsv` are deliberate test bugs: one-line faults that `draw.py` planted on RTL lines drawn with `shuf` from a fixed random source, each with an operator from a fixed list. They are never applied to the product. `run.py` copies the RTL, applies one row to the copy and runs that row's test against it, and the row passes only when the test fails. A build error is no kill. Rows leave the table only when they no longer build or their line is gone, and later draws only add rows (`draw.py --add`). When the RTL moves, `draw.py --repoint` moves each row to the line where its text now stands and removes the rows whose text is gone, and `draw.py --add --since REV --count N` draws N rows from the RTL lines added or changed since a git revision.

`make mutants` runs every row, and a row passes only when it is killed.

## Surviving rows

A row that survives must be answered in one of two ways:

- You add a test that fails on the planted fault and passes on the RTL. The row stays in the table and is killed from then on.
- You prove the mutated copy equivalent to the RTL with eqy, the Yosys equivalence checker, and waive the row.

At most two rows may be waived. Each waived row is listed in `waivers.tsv` with the module, the parameter sets and the files that eqy reads, the nets the mutated line drives (left unmatched, so that only the module's outputs and registers are compared) and the reason that it is equivalent. `run.py` runs the eqy proof for a waived row that survives and fails the row when the proof does not pass, and it refuses a table with more than two waivers or a waiver without a reason.
