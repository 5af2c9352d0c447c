# Planted faults

The rows of `mutants.tsv` are deliberate test bugs: one-line faults that `draw.py` planted on RTL lines drawn with `shuf` from a fixed random source, each with an operator from a fixed list. They are never applied to the product. `run.py` copies the RTL, applies one row to the copy and runs that row's test against it, and the row passes only when the test fails. A build error is no kill. Rows leave the table only when they no longer build or their line is gone, and later draws only add rows (`draw.py --add`).

`make mutants` runs every row. `waivers.tsv`, when present, names at most two surviving rows with the reason each is equivalent.
